// ============================================================================
// mln_golden_count.sv : golden retire count, coded base and delta
// ============================================================================

module mln_golden_count
  import mln_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Golden file control
  input  logic file_count_init_i,
  input  logic file_count_increment_i,
  input  logic file_count_fold_block_i,
  input  logic file_count_fix_i,
  input  logic file_count_reported_i,
  output logic count_file_busy_o,
  output logic count_file_written_o,

  // Base and delta as read in the cycle before
  output logic [ECC_CHECK_W-1:0] count_file_check_syndrome_o,
  output logic                   count_file_check_single_o,
  output logic                   count_file_check_double_o,

  // Full count, two cycles after the read
  output logic [       XLEN-1:0] count_file_sum_o,
  output logic [ECC_CHECK_W-1:0] count_file_sum_syndrome_o,
  output logic                   count_file_sum_single_o,
  output logic                   count_file_sum_double_o
);

  // ==========================================================================
  // Sizes and codes
  // ==========================================================================

  localparam int unsigned DELTA_W       = 4;
  localparam int unsigned DELTA_CHECK_W = 4;
  localparam int unsigned DELTA_CODE_W  = DELTA_W + DELTA_CHECK_W;

  localparam logic [DELTA_W-1:0] FOLD_THRESHOLD = 4'd4;

  // Hsiao (8,4) code: data columns are the weight-3 nibbles and check
  // columns the unit nibbles, bit 0 of the codeword first
  localparam logic [DELTA_CODE_W-1:0][DELTA_CHECK_W-1:0] DELTA_COLUMN = {
    4'b1000, 4'b0100, 4'b0010, 4'b0001, 4'b1110, 4'b1101, 4'b1011, 4'b0111
  };

  // A word rebuilt from a double error keeps check bits 0 and 1 inverted, so
  // it still decodes as a double error instead of passing as a clean word.
  localparam logic [ ECC_CODE_W-1:0] BASE_POISON  = ECC_CODE_W'(2'b11) << ECC_DATA_W;
  localparam logic [DELTA_CODE_W-1:0] DELTA_POISON = DELTA_CODE_W'(2'b11) << DELTA_W;

  function automatic logic [DELTA_CHECK_W-1:0] delta_check(input logic [DELTA_W-1:0] value);
    logic [DELTA_CHECK_W-1:0] check;
    check = '0;
    for (int unsigned i = 0; i < DELTA_W; i++) begin
      if (value[i]) begin
        check ^= DELTA_COLUMN[i];
      end
    end
    return check;
  endfunction

  function automatic logic [DELTA_CODE_W-1:0] delta_encode(input logic [DELTA_W-1:0] value);
    return {delta_check(value), value};
  endfunction

  // ==========================================================================
  // Stored words
  // ==========================================================================

  logic [  ECC_CODE_W-1:0] base_code_q;
  logic [DELTA_CODE_W-1:0] delta_code_q;

  // ==========================================================================
  // Delta decode
  // ==========================================================================

  logic [DELTA_CHECK_W-1:0] delta_syndrome;
  logic [      DELTA_W-1:0] delta_value;
  logic                     delta_single;
  logic                     delta_double;

  // Every odd-weight syndrome is a column of the code
  assign delta_syndrome = delta_code_q[DELTA_CODE_W-1:DELTA_W] ^ delta_check(delta_code_q[DELTA_W-1:0]);
  assign delta_single   = ^delta_syndrome;
  assign delta_double   = |delta_syndrome && !delta_single;

  for (genvar i = 0; i < DELTA_W; i++) begin : g_delta_correct
    assign delta_value[i] = delta_code_q[i] ^ (delta_syndrome == DELTA_COLUMN[i]);
  end


  // ==========================================================================
  // Base decode
  // ==========================================================================

  logic [   ECC_DATA_W-1:0] base_value;
  logic [  ECC_CHECK_W-1:0] base_syndrome;
  logic                     base_single;
  logic                     base_double;

  mln_secded_dec u_base_dec (
    .code_i        (base_code_q),
    .data_o        (base_value),
    .syndrome_o    (base_syndrome),
    .single_error_o(base_single),
    .double_error_o(base_double)
  );

  // ==========================================================================
  // Read stage
  // ==========================================================================

  logic fold_a_q;
  logic fold_b_q;
  logic fold_start;

  // The initialisation stops a fold at its flops, and it has priority over
  // the fold at every word, so the start term need not see it
  assign fold_start = (delta_value >= FOLD_THRESHOLD) && !delta_double && !fold_a_q && !fold_b_q
                    && !file_count_fold_block_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fold_a_q <= 1'b0;
      fold_b_q <= 1'b0;
    end else begin
      fold_a_q <= fold_start && !file_count_init_i;
      fold_b_q <= fold_a_q && !file_count_init_i;
    end
  end

  logic [   ECC_DATA_W-1:0] read_base_q;
  logic [  ECC_CHECK_W-1:0] read_base_syndrome_q;
  logic                     read_base_single_q;
  logic                     read_base_double_q;
  logic [      DELTA_W-1:0] read_delta_q;
  logic [DELTA_CHECK_W-1:0] read_delta_syndrome_q;
  logic                     read_delta_single_q;
  logic                     read_delta_double_q;

  // The read and sum stages load in every cycle, which keeps the restore
  // level off their enables. A scrub write-back still finds its own word here
  // two cycles after the read, because any write in between cancels it.
  always_ff @(posedge clk_i) begin
    read_base_q           <= base_value;
    read_base_syndrome_q  <= base_syndrome;
    read_base_single_q    <= base_single;
    read_base_double_q    <= base_double;
    read_delta_q          <= delta_value;
    read_delta_syndrome_q <= delta_syndrome;
    read_delta_single_q   <= delta_single;
    read_delta_double_q   <= delta_double;
  end

  // Merged findings, the base syndrome first
  logic [ECC_CHECK_W-1:0] read_syndrome;
  logic                   read_single;
  logic                   read_double;

  assign read_syndrome = |read_base_syndrome_q ? read_base_syndrome_q
                                               : ECC_CHECK_W'(read_delta_syndrome_q);
  assign read_double   = read_base_double_q || read_delta_double_q;
  assign read_single   = !read_double && (read_base_single_q || read_delta_single_q);

  // ==========================================================================
  // Sum stage
  // ==========================================================================

  // Only the lowest chunk is added here. Its carry ripples through the other
  // chunks in the next cycle by their all-ones flags, because a 64-bit add
  // behind the flops misses the clock.
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS  = XLEN / CHUNK_W;

  logic [     CHUNKS-1:0][CHUNK_W-1:0] sum_chunk_q;
  logic [     CHUNKS-2:1]              sum_ones_q;
  logic                                sum_carry_q;
  logic [ECC_CHECK_W-1:0]              sum_syndrome_q;
  logic                                sum_single_q;
  logic                                sum_double_q;

  always_ff @(posedge clk_i) begin
    {sum_carry_q, sum_chunk_q[0]} <= {1'b0, read_base_q[CHUNK_W-1:0]} + (CHUNK_W + 1)'(read_delta_q);
    for (int unsigned k = 1; k < CHUNKS; k++) begin
      sum_chunk_q[k] <= read_base_q[k*CHUNK_W+:CHUNK_W];
    end
    for (int unsigned k = 1; k + 1 < CHUNKS; k++) begin
      sum_ones_q[k] <= &read_base_q[k*CHUNK_W+:CHUNK_W];
    end
    sum_syndrome_q <= read_syndrome;
    sum_single_q   <= read_single;
    sum_double_q   <= read_double;
  end

  logic [CHUNKS-1:0][CHUNK_W-1:0] sum_chunk;
  logic [CHUNKS-1:1]              sum_carry;
  logic [      XLEN-1:0]          sum;

  assign sum_carry[1] = sum_carry_q;

  for (genvar k = 2; k < CHUNKS; k++) begin : g_carry
    assign sum_carry[k] = sum_carry[k-1] && sum_ones_q[k-1];
  end

  assign sum_chunk[0] = sum_chunk_q[0];

  for (genvar k = 1; k < CHUNKS; k++) begin : g_chunk
    assign sum_chunk[k] = sum_chunk_q[k] + CHUNK_W'(sum_carry[k]);
  end

  assign sum = XLEN'(sum_chunk);

  // ==========================================================================
  // Base write
  // ==========================================================================

  logic [ECC_CODE_W-1:0] sum_encoded;
  logic [ECC_CODE_W-1:0] base_encoded;
  logic                  base_fix;

  assign base_fix = file_count_fix_i && read_base_single_q;

  // The fold and the fix have an encoder each, so the fold flag selects
  // between finished code words
  mln_secded_enc u_sum_enc (
    .data_i(sum),
    .code_o(sum_encoded)
  );

  mln_secded_enc u_base_enc (
    .data_i(read_base_q),
    .code_o(base_encoded)
  );

  always_ff @(posedge clk_i) begin
    if (file_count_init_i) begin
      base_code_q <= '0;
    end else if (fold_b_q) begin
      base_code_q <= sum_encoded ^ (sum_double_q ? BASE_POISON : '0);
    end else if (base_fix) begin
      base_code_q <= base_encoded;
    end
  end

  // ==========================================================================
  // Delta write
  // ==========================================================================

  logic delta_fix;

  assign delta_fix = file_count_fix_i && read_delta_single_q;

  // A fold takes the whole delta, and the delta restarts at this cycle's
  // increment. The delta then stays below the threshold until the fold ends.
  always_ff @(posedge clk_i) begin
    if (file_count_init_i) begin
      delta_code_q <= '0;
    end else if (fold_start) begin
      delta_code_q <= delta_encode(DELTA_W'(file_count_increment_i));
    end else if (file_count_increment_i) begin
      delta_code_q <= delta_encode(delta_value + 1'b1) ^ (delta_double ? DELTA_POISON : '0);
    end else if (delta_fix) begin
      delta_code_q <= delta_encode(read_delta_q);
    end
  end

  // ==========================================================================
  // Corrected errors
  // ==========================================================================

  // A count or a fold corrects a single error in the word it rewrites. Its
  // syndrome is held until the next read of target 80 reports it, so that
  // the correction is reported once. The base is judged at the write, which
  // also catches a bit that flipped while the fold was under way. An error
  // that a read has already reported in its word is not held again.
  logic                   base_corrected;
  logic                   delta_corrected;
  logic                   base_reported_q;
  logic                   delta_reported_q;
  logic                   pending_q;
  logic [ECC_CHECK_W-1:0] pending_syndrome_q;

  // A fold that read no double error writes the base from a value read before
  // any later upset, so any nonzero syndrome at the write is an error it
  // corrects. This spares the column match on the path into the held
  // syndrome.
  assign base_corrected  = fold_b_q && !sum_double_q && (base_syndrome != '0);
  assign delta_corrected = (fold_start || file_count_increment_i) && delta_single;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_reported_q  <= 1'b0;
      delta_reported_q <= 1'b0;
    end else if (file_count_init_i) begin
      base_reported_q  <= 1'b0;
      delta_reported_q <= 1'b0;
    end else begin
      if (base_corrected || base_fix) begin
        base_reported_q <= 1'b0;
      end else if (file_count_reported_i && base_single) begin
        base_reported_q <= 1'b1;
      end
      if (delta_corrected || delta_fix) begin
        delta_reported_q <= 1'b0;
      end else if (file_count_reported_i && delta_single) begin
        delta_reported_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q          <= 1'b0;
      pending_syndrome_q <= '0;
    end else if (file_count_init_i) begin
      pending_q          <= 1'b0;
      pending_syndrome_q <= '0;
    end else if (base_corrected && !base_reported_q) begin
      pending_q          <= 1'b1;
      pending_syndrome_q <= base_syndrome;
    end else if (delta_corrected && !delta_reported_q) begin
      pending_q          <= 1'b1;
      pending_syndrome_q <= ECC_CHECK_W'(delta_syndrome);
    end else if (file_count_reported_i) begin
      pending_q          <= 1'b0;
      pending_syndrome_q <= '0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign count_file_busy_o    = fold_a_q || fold_b_q;
  assign count_file_written_o = fold_start || file_count_increment_i || fold_b_q;

  assign count_file_check_syndrome_o = |read_syndrome ? read_syndrome : pending_syndrome_q;
  assign count_file_check_single_o   = !read_double && (read_single || pending_q);
  assign count_file_check_double_o   = read_double;

  assign count_file_sum_o          = sum;
  assign count_file_sum_syndrome_o = |sum_syndrome_q ? sum_syndrome_q : pending_syndrome_q;
  assign count_file_sum_single_o   = !sum_double_q && (sum_single_q || pending_q);
  assign count_file_sum_double_o   = sum_double_q;

endmodule
