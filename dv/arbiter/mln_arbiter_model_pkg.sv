// ============================================================================
// mln_arbiter_model_pkg.sv : reference model of the fill arbiter
// ============================================================================

package mln_arbiter_model_pkg;

  import mln_pkg::*;

  localparam int PAIRS = NUM_PAIRS;
  localparam int SOURCES = RD_SRC_N;

  class arbiter_model;

    // ========================================================================
    // Configuration
    // ========================================================================

    int weight        [PAIRS];
    int depth;
    int period;
    bit deadline_on;

    // ========================================================================
    // Inputs of the current cycle
    // ========================================================================

    bit run           [PAIRS];
    bit clear         [PAIRS];
    bit valid         [PAIRS] [SOURCES];
    int cls           [PAIRS] [SOURCES];
    bit free;
    bit done          [PAIRS];
    bit clean         [PAIRS];
    bit error         [PAIRS];
    int take          [PAIRS];

    // ========================================================================
    // State
    // ========================================================================

    int pointer;
    int burst;
    int waits         [PAIRS];
    int flight        [PAIRS];
    bit proven        [PAIRS];
    bit failed        [PAIRS];
    int tokens        [PAIRS];
    int timer         [PAIRS];
    bit overdraw      [PAIRS];
    bit frozen        [PAIRS];

    // ========================================================================
    // Results of the current cycle
    // ========================================================================

    bit grant_valid;
    int grant_pair;
    int grant_source;
    bit overridden;
    bit demoted_grant;

    function new();
      foreach (weight[p]) weight[p] = 1;
      depth       = 8;
      period      = 256;
      deadline_on = 1;
      reset();
    endfunction

    function void reset();
      pointer = PAIRS - 1;
      burst   = 7;
      foreach (waits[p]) begin
        waits[p]    = 0;
        flight[p]   = 0;
        proven[p]   = 0;
        failed[p]   = 0;
        tokens[p]   = depth;
        timer[p]    = 0;
        overdraw[p] = 0;
        frozen[p]   = 0;
        run[p]      = 0;
        clear[p]    = 0;
        done[p]     = 0;
        clean[p]    = 0;
        error[p]    = 0;
        take[p]     = 0;
        for (int s = 0; s < SOURCES; s++) begin
          valid[p][s] = 0;
          cls[p][s]   = 0;
        end
      end
      free = 0;
    endfunction

    // ========================================================================
    // Per-pair views
    // ========================================================================

    function bit demoted(int p);
      return (tokens[p] < depth) || (take[p] != 0);
    endfunction

    function bit requesting(int p);
      return run[p] && (valid[p][0] || valid[p][1] || valid[p][2]);
    endfunction

    // While any pair is proven, an unproven pair with a failed fill keeps
    // one read in flight
    function bit held(int p);
      bit any_proven;
      any_proven = 0;
      foreach (proven[q]) any_proven |= proven[q];
      return any_proven && !proven[p] && failed[p] && flight[p] != 0;
    endfunction

    function bit waiting(int p);
      return requesting(p) && !demoted(p) && !held(p);
    endfunction

    function int source_of(int p);
      if (valid[p][RD_KIND_DEV]) return RD_KIND_DEV;
      if (valid[p][RD_KIND_FILL0] && valid[p][RD_KIND_FILL1]) begin
        return (cls[p][RD_KIND_FILL1] < cls[p][RD_KIND_FILL0]) ? RD_KIND_FILL1 : RD_KIND_FILL0;
      end
      return valid[p][RD_KIND_FILL1] ? RD_KIND_FILL1 : RD_KIND_FILL0;
    endfunction

    // ========================================================================
    // Choice
    // ========================================================================

    // Granting candidate leaves the other waiting pairs served in slack
    // order; the i-th of them (from 0) is reached after i + 1 more grants.
    function bit feasible(int candidate);
      int slacks[$];
      for (int p = 0; p < PAIRS; p++) begin
        if (p != candidate && waiting(p)) slacks.push_back(3 - waits[p]);
      end
      slacks.sort();
      foreach (slacks[i]) begin
        if (slacks[i] < i + 1) return 0;
      end
      return 1;
    endfunction

    // Held and demoted pairs are not waiting, so the turn passes over them
    function int weighted_choice();
      if (waiting(pointer) && burst < weight[pointer]) return pointer;
      for (int step = 1; step <= PAIRS; step++) begin
        if (waiting((pointer + step) % PAIRS)) return (pointer + step) % PAIRS;
      end
      return -1;
    endfunction

    function int least_slack();
      int best = -1;
      for (int step = 1; step <= PAIRS; step++) begin
        int p = (pointer + step) % PAIRS;
        if (waiting(p) && (best < 0 || waits[p] > waits[best])) best = p;
      end
      return best;
    endfunction

    function void evaluate();
      int choice;
      overridden    = 0;
      demoted_grant = 0;
      choice        = weighted_choice();
      if (choice >= 0 && deadline_on && !feasible(choice)) begin
        choice     = least_slack();
        overridden = 1;
      end
      if (choice < 0) begin
        for (int step = 1; step <= PAIRS && choice < 0; step++) begin
          int p = (pointer + step) % PAIRS;
          if (requesting(p) && demoted(p) && flight[p] == 0) choice = p;
        end
        demoted_grant = choice >= 0;
      end
      grant_valid  = free && choice >= 0;
      grant_pair   = (choice >= 0) ? choice : 0;
      grant_source = (choice >= 0) ? source_of(choice) : 0;
      if (!grant_valid) begin
        overridden    = 0;
        demoted_grant = 0;
      end
    endfunction

    // ========================================================================
    // Clock edge
    // ========================================================================

    function void commit();
      for (int p = 0; p < PAIRS; p++) begin
        bit granted;
        bit refill;
        int available;
        granted = grant_valid && grant_pair == p;

        // Wait counts
        if (!waiting(p) || granted) waits[p] = 0;
        else if (grant_valid && waits[p] < 3) waits[p]++;

        // Reads in flight and proof of health
        flight[p] += int'(granted) - int'(done[p]);
        if (clear[p]) proven[p] = 0;
        else if (clean[p]) proven[p] = 1;
        if (clear[p]) failed[p] = 0;
        else if (error[p]) failed[p] = 1;

        // Bucket, not refilled from an overdraw to the next clear
        refill = (tokens[p] < depth) && (timer[p] >= period - 1) && !frozen[p];
        if (tokens[p] < depth && !refill && !frozen[p]) timer[p]++;
        else timer[p] = 0;
        available   = tokens[p] + int'(refill);
        overdraw[p] = take[p] > available;
        tokens[p]   = overdraw[p] ? 0 : available - take[p];
        frozen[p]   = frozen[p] || overdraw[p];
        if (clear[p]) begin
          tokens[p]   = depth;
          timer[p]    = 0;
          overdraw[p] = 0;
          frozen[p]   = 0;
        end
      end

      // Pointer
      if (grant_valid) begin
        if (grant_pair == pointer) burst = (burst < 7) ? burst + 1 : 7;
        else begin
          pointer = grant_pair;
          burst   = 1;
        end
      end
    endfunction

  endclass

endpackage
