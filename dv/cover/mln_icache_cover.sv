// ============================================================================
// mln_icache_cover.sv : fetch, fill and cache error cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_icache_cover
  import mln_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            ctrl_icache_run_i,
    input logic                            ctrl_icache_block_i,
    input logic                            ctrl_icache_flush_i,
    input logic                            ctrl_icache_clear_i,
    input mln_cfg_t                        cfg_i,
    input mln_fetch_req_t                  core_icache_req_i,
    input logic                            icache_core_ready_o,
    input mln_fetch_rsp_t                  icache_core_rsp_o,
    input mln_rd_req_t    [FILL_SLOTS-1:0] icache_arb_rd_req_o,
    input logic           [FILL_SLOTS-1:0] arb_icache_grant_i,
    input mln_rd_rsp_t                     axi_icache_rd_rsp_i,
    input mln_scrub_req_t                  scrub_icache_req_i,
    input logic                            icache_scrub_ack_o,
    input mln_event_t                      icache_fcu_fetch_event_o,
    input mln_event_t                      icache_fcu_scrub_event_o
);

  // verilog_format: off
  localparam int unsigned LINE_W        = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned FETCH_DEPTH   = 16;
  localparam int unsigned FETCH_COUNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned FETCH_INDEX_W = $clog2(FETCH_DEPTH);
  localparam int unsigned BEAT_INDEX_W  = $clog2(FILL_BEATS);
  localparam int unsigned WAIT_CYCLES   = 8;
  // verilog_format: on

  typedef logic [LINE_W-1:0] line_t;

  function automatic line_t line_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  function automatic logic [SET_W-1:0] set_of_line(input line_t line);
    return line[SET_W-1:0];
  endfunction

  logic kill;
  logic active;

  assign kill   = ctrl_icache_flush_i || ctrl_icache_clear_i;
  assign active = ctrl_icache_run_i && !ctrl_icache_block_i;

  // ==========================================================================
  // Fetches accepted and not yet answered
  // ==========================================================================

  logic                      fetch_accept;
  logic                      fetch_answer;
  line_t                     fetch_accept_line;
  line_t [  FETCH_DEPTH-1:0] fetch_line_q;
  line_t [  FETCH_DEPTH-1:0] fetch_line_d;
  logic  [FETCH_COUNT_W-1:0] fetch_count_q;
  logic  [FETCH_COUNT_W-1:0] fetch_count_d;

  assign fetch_accept      = core_icache_req_i.valid && icache_core_ready_o;
  assign fetch_answer      = icache_core_rsp_o.valid && (fetch_count_q != '0);
  assign fetch_accept_line = line_of(core_icache_req_i.addr);

  always_comb begin
    fetch_line_d  = fetch_line_q;
    fetch_count_d = fetch_count_q;
    if (fetch_answer) begin
      for (int unsigned index = 0; index + 1 < FETCH_DEPTH; index++) begin
        fetch_line_d[index] = fetch_line_q[index+1];
      end
      fetch_count_d = fetch_count_q - 1'b1;
    end
    if (fetch_accept && (fetch_count_d != FETCH_COUNT_W'(FETCH_DEPTH))) begin
      fetch_line_d[FETCH_INDEX_W'(fetch_count_d)] = fetch_accept_line;
      fetch_count_d = fetch_count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_line_q  <= '0;
      fetch_count_q <= '0;
    end else if (kill) begin
      fetch_count_q <= '0;
    end else begin
      fetch_line_q  <= fetch_line_d;
      fetch_count_q <= fetch_count_d;
    end
  end

  // Hits, seen as fetches accepted with nothing older waiting and answered
  // three cycles later
  logic  [2:0] idle_accept_q;
  line_t [2:0] idle_line_q;
  logic        hit_answer;
  line_t       hit_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_accept_q <= '0;
      idle_line_q   <= '0;
    end else begin
      idle_accept_q <= {idle_accept_q[1:0], fetch_accept && (fetch_count_q == '0) && !kill};
      idle_line_q   <= {idle_line_q[1:0], fetch_accept_line};
    end
  end

  assign hit_answer = idle_accept_q[2] && icache_core_rsp_o.valid && !icache_core_rsp_o.error;
  assign hit_line   = idle_line_q[2];

  // ==========================================================================
  // Fill slots
  // ==========================================================================

  logic                                             beat;
  logic          [FILL_SLOTS-1:0]                   request_start;
  line_t         [FILL_SLOTS-1:0]                   request_line;
  logic          [FILL_SLOTS-1:0]                   request_valid_q;
  line_t         [FILL_SLOTS-1:0]                   slot_line_q;
  mln_rd_class_e [FILL_SLOTS-1:0]                   slot_class_q;
  logic          [FILL_SLOTS-1:0]                   slot_flight_q;
  logic          [FILL_SLOTS-1:0]                   slot_busy;
  logic          [FILL_SLOTS-1:0][BEAT_INDEX_W-1:0] beat_index_q;
  logic          [FILL_SLOTS-1:0]                   burst_failed_q;
  logic          [FILL_SLOTS-1:0]                   row_done;
  logic          [FILL_SLOTS-1:0]                   first_bad_beat;
  logic                                             row_write_q;

  assign beat = axi_icache_rd_rsp_i.valid && (axi_icache_rd_rsp_i.kind < AXI_KIND_W'(FILL_SLOTS));

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_slot
    logic own_beat;
    logic bad;

    assign own_beat          = beat && (axi_icache_rd_rsp_i.kind == AXI_KIND_W'(k));
    assign bad               = axi_icache_rd_rsp_i.resp[1];
    assign request_start[k]  = icache_arb_rd_req_o[k].valid && !request_valid_q[k];
    assign request_line[k]   = line_of(icache_arb_rd_req_o[k].addr);
    assign slot_busy[k]      = icache_arb_rd_req_o[k].valid || slot_flight_q[k];
    assign row_done[k]       = own_beat && !bad && !burst_failed_q[k] && beat_index_q[k][0];
    assign first_bad_beat[k] = own_beat && bad && !burst_failed_q[k];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_valid_q[k] <= 1'b0;
        slot_line_q[k]     <= '0;
        slot_class_q[k]    <= RD_CLASS_DEMAND;
        slot_flight_q[k]   <= 1'b0;
        beat_index_q[k]    <= '0;
        burst_failed_q[k]  <= 1'b0;
      end else begin
        request_valid_q[k] <= icache_arb_rd_req_o[k].valid;
        if (icache_arb_rd_req_o[k].valid) begin
          slot_line_q[k]  <= request_line[k];
          slot_class_q[k] <= icache_arb_rd_req_o[k].cls;
        end
        if (ctrl_icache_clear_i) begin
          slot_flight_q[k] <= 1'b0;
        end else if (icache_arb_rd_req_o[k].valid && arb_icache_grant_i[k]) begin
          slot_flight_q[k] <= 1'b1;
        end else if (own_beat && axi_icache_rd_rsp_i.last) begin
          slot_flight_q[k] <= 1'b0;
        end
        if (ctrl_icache_clear_i || (own_beat && axi_icache_rd_rsp_i.last)) begin
          beat_index_q[k]   <= '0;
          burst_failed_q[k] <= 1'b0;
        end else if (own_beat) begin
          beat_index_q[k]   <= beat_index_q[k] + 1'b1;
          burst_failed_q[k] <= burst_failed_q[k] || bad;
        end
      end
    end
  end

  // A row is written in the cycle after its second beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_write_q <= 1'b0;
    end else begin
      row_write_q <= row_done != '0;
    end
  end

  // ==========================================================================
  // Misses seen from the ports
  // ==========================================================================

  // Waiting fetches of the line whose demand fill starts
  logic [FILL_SLOTS-1:0] demand_start;
  logic [FILL_SLOTS-1:0] shared_miss;

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_start
    assign demand_start[k] = request_start[k] &&
        (icache_arb_rd_req_o[k].cls inside {RD_CLASS_DEMAND, RD_CLASS_REFETCH});

    always_comb begin
      int unsigned same_line;
      same_line = 0;
      for (int unsigned index = 0; index < FETCH_DEPTH; index++) begin
        if ((index < fetch_count_q) && (fetch_line_q[index] == request_line[k])) same_line++;
      end
      shared_miss[k] = demand_start[k] && (same_line >= 2);
    end
  end

  // Oldest waiting fetch to a line that neither busy slot is filling
  logic                     both_busy;
  logic                     other_found;
  logic [FETCH_INDEX_W-1:0] other_index;

  assign both_busy = slot_busy == '1;

  always_comb begin
    other_found = 1'b0;
    other_index = '0;
    for (int index = FETCH_DEPTH - 1; index >= 0; index--) begin
      if ((index < int'(fetch_count_q)) && (fetch_line_q[index] != slot_line_q[0]) &&
          (fetch_line_q[index] != slot_line_q[1])) begin
        other_found = 1'b1;
        other_index = FETCH_INDEX_W'(index);
      end
    end
  end

  // The third miss is proven by its own demand fill once a slot frees
  logic                      third_valid_q;
  line_t                     third_line_q;
  logic  [FETCH_INDEX_W-1:0] third_index_q;
  logic                      third_ready_low_q;
  logic                      third_fill;

  always_comb begin
    third_fill = 1'b0;
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      if (third_valid_q && demand_start[k] && (request_line[k] == third_line_q)) begin
        third_fill = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      third_valid_q     <= 1'b0;
      third_line_q      <= '0;
      third_index_q     <= '0;
      third_ready_low_q <= 1'b0;
    end else if (kill || third_fill) begin
      third_valid_q <= 1'b0;
    end else if (third_valid_q) begin
      if (fetch_answer) begin
        third_valid_q <= third_index_q != '0;
        third_index_q <= third_index_q - 1'b1;
      end
      if (both_busy && !icache_core_ready_o) third_ready_low_q <= 1'b1;
    end else if (both_busy && other_found && !fetch_answer && ctrl_icache_run_i) begin
      third_valid_q     <= 1'b1;
      third_line_q      <= fetch_line_q[other_index];
      third_index_q     <= other_index;
      third_ready_low_q <= !icache_core_ready_o;
    end
  end

  // ==========================================================================
  // Lines known present or known absent
  // ==========================================================================

  // Per set, the last line seen to hit, kept until anything can touch the
  // set, and the lines requested since the set was last invalidated. A
  // count above SET_LINES means too many to tell.
  // verilog_format: off
  localparam int unsigned SET_LINES   = CACHE_WAYS;
  localparam int unsigned SET_COUNT_W = $clog2(SET_LINES + 2);
  // verilog_format: on

  logic  [CACHE_SETS-1:0]                  hit_valid_q;
  line_t [CACHE_SETS-1:0]                  hit_line_q;
  line_t [CACHE_SETS-1:0][  SET_LINES-1:0] filled_line_q;
  logic  [CACHE_SETS-1:0][SET_COUNT_W-1:0] filled_count_q;
  logic                                    tag_event;
  line_t                                   tag_event_line;
  logic  [     SET_W-1:0]                  tag_event_set;
  logic                                    tag_line_present;
  logic                                    tag_line_absent;
  logic                                    tag_present_q;
  logic                                    tag_absent_q;

  // verilog_format: off
  assign tag_event      = icache_fcu_fetch_event_o.valid &&
      (icache_fcu_fetch_event_o.kind == EVT_TAG_PARITY);
  assign tag_event_line = line_of(icache_fcu_fetch_event_o.addr);
  assign tag_event_set  = set_of_line(tag_event_line);
  // verilog_format: on

  always_comb begin
    tag_line_present = hit_valid_q[tag_event_set] && (hit_line_q[tag_event_set] == tag_event_line);
    tag_line_absent  = filled_count_q[tag_event_set] <= SET_COUNT_W'(SET_LINES);
    for (int unsigned index = 0; index < SET_LINES; index++) begin
      if ((index < filled_count_q[tag_event_set]) &&
          (filled_line_q[tag_event_set][index] == tag_event_line)) begin
        tag_line_absent = 1'b0;
      end
    end
  end

  // Line store, qualified by the counts
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
      if (request_start[k]) begin
        logic [      SET_W-1:0] set;
        logic [SET_COUNT_W-1:0] count;
        set   = icache_arb_rd_req_o[k].addr[LINE_OFFSET_W+:SET_W];
        count = filled_count_q[set];
        if (count < SET_COUNT_W'(SET_LINES)) begin
          filled_line_q[set][count[$clog2(SET_LINES)-1:0]] <= request_line[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_valid_q    <= '0;
      hit_line_q     <= '0;
      filled_count_q <= '0;
      tag_present_q  <= 1'b0;
      tag_absent_q   <= 1'b0;
    end else begin
      tag_present_q <= tag_event && tag_line_present;
      tag_absent_q  <= tag_event && tag_line_absent;

      if (ctrl_icache_clear_i) begin
        hit_valid_q    <= '0;
        filled_count_q <= '0;
      end else begin
        if (hit_answer) begin
          hit_valid_q[set_of_line(hit_line)] <= 1'b1;
          hit_line_q[set_of_line(hit_line)]  <= hit_line;
        end

        for (int unsigned k = 0; k < FILL_SLOTS; k++) begin
          if (request_start[k]) begin
            logic [      SET_W-1:0] set;
            logic [SET_COUNT_W-1:0] count;
            set   = icache_arb_rd_req_o[k].addr[LINE_OFFSET_W+:SET_W];
            count = filled_count_q[set];
            hit_valid_q[set] <= 1'b0;
            if (count <= SET_COUNT_W'(SET_LINES)) filled_count_q[set] <= count + 1'b1;
          end
        end

        if (icache_fcu_fetch_event_o.valid) hit_valid_q[icache_fcu_fetch_event_o.set] <= 1'b0;
        if (tag_event) filled_count_q[tag_event_set] <= '0;
        if (icache_fcu_scrub_event_o.valid) begin
          hit_valid_q[icache_fcu_scrub_event_o.set] <= 1'b0;
          if (icache_fcu_scrub_event_o.kind == EVT_SCRUB_TAG) begin
            filled_count_q[icache_fcu_scrub_event_o.set] <= '0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // C1 fetch hits and fetch_ready low
  // ==========================================================================

  // verilog_format: off
  c1_hits_back_to_back :
  cover property (@(posedge clk_i) disable iff (!rst_ni || kill)
    fetch_accept && (fetch_count_q == '0) ##1 fetch_accept ##2
    icache_core_rsp_o.valid && !icache_core_rsp_o.error ##1
    icache_core_rsp_o.valid && !icache_core_rsp_o.error);

  c1_ready_low_row_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    active && row_write_q && !icache_core_ready_o && $past(icache_core_ready_o) ##1
    icache_core_ready_o);

  c1_ready_low_forced_scrub :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    active && scrub_icache_req_i.valid && scrub_icache_req_i.forced && icache_scrub_ack_o &&
    !icache_core_ready_o);

  c1_ready_low_fill_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (active && !icache_core_ready_o && (fetch_count_q != '0) && (slot_busy != '0))
    [*WAIT_CYCLES]);

  c1_ready_low_slot_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) third_fill && third_ready_low_q);

  c1_ready_low_mismatch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    ctrl_icache_run_i && ctrl_icache_block_i && !icache_core_ready_o);

  // ==========================================================================
  // C2 tag parity errors
  // ==========================================================================

  c2_tag_parity_way0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tag_event && icache_fcu_fetch_event_o.syndrome[0]);

  c2_tag_parity_way1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tag_event && icache_fcu_fetch_event_o.syndrome[1]);

  c2_tag_parity_way2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tag_event && icache_fcu_fetch_event_o.syndrome[2]);

  c2_tag_parity_way3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    tag_event && icache_fcu_fetch_event_o.syndrome[3]);

  c2_tag_parity_line_present :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tag_present_q);

  c2_tag_parity_line_absent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tag_absent_q);

  // ==========================================================================
  // C3 data errors
  // ==========================================================================

  logic             data_single;
  logic             data_double;
  logic [WAY_W-1:0] data_way;

  assign data_single = icache_fcu_fetch_event_o.valid &&
      (icache_fcu_fetch_event_o.kind == EVT_DATA_SINGLE);
  assign data_double = icache_fcu_fetch_event_o.valid &&
      (icache_fcu_fetch_event_o.kind == EVT_DATA_DOUBLE);
  assign data_way    = icache_fcu_fetch_event_o.way;

  c3_data_single_way0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_single && (data_way == 2'd0));

  c3_data_single_way1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_single && (data_way == 2'd1));

  c3_data_single_way2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_single && (data_way == 2'd2));

  c3_data_single_way3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_single && (data_way == 2'd3));

  c3_data_double_way0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_double && (data_way == 2'd0));

  c3_data_double_way1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_double && (data_way == 2'd1));

  c3_data_double_way2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_double && (data_way == 2'd2));

  c3_data_double_way3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) data_double && (data_way == 2'd3));

  // ==========================================================================
  // C4 first failed beat of a fill, by class and position
  // ==========================================================================

  logic [  FILL_SLOTS-1:0] fail_demand;
  logic [  FILL_SLOTS-1:0] fail_refetch;
  logic [  FILL_SLOTS-1:0] fail_prefetch;
  logic [BEAT_INDEX_W-1:0] fail_beat;

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_fail
    assign fail_demand[k]   = first_bad_beat[k] && (slot_class_q[k] == RD_CLASS_DEMAND);
    assign fail_refetch[k]  = first_bad_beat[k] && (slot_class_q[k] == RD_CLASS_REFETCH);
    assign fail_prefetch[k] = first_bad_beat[k] && (slot_class_q[k] == RD_CLASS_PREFETCH);
  end

  assign fail_beat = beat_index_q[axi_icache_rd_rsp_i.kind[0]];

  c4_fill_error_demand_beat0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_demand != '0) && (fail_beat == 2'd0));

  c4_fill_error_demand_beat1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_demand != '0) && (fail_beat == 2'd1));

  c4_fill_error_demand_beat2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_demand != '0) && (fail_beat == 2'd2));

  c4_fill_error_demand_beat3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_demand != '0) && (fail_beat == 2'd3));

  c4_fill_error_refetch_beat0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_refetch != '0) && (fail_beat == 2'd0));

  c4_fill_error_refetch_beat1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_refetch != '0) && (fail_beat == 2'd1));

  c4_fill_error_refetch_beat2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_refetch != '0) && (fail_beat == 2'd2));

  c4_fill_error_refetch_beat3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_refetch != '0) && (fail_beat == 2'd3));

  c4_fill_error_prefetch_beat0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_prefetch != '0) && (fail_beat == 2'd0));

  c4_fill_error_prefetch_beat1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_prefetch != '0) && (fail_beat == 2'd1));

  c4_fill_error_prefetch_beat2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_prefetch != '0) && (fail_beat == 2'd2));

  c4_fill_error_prefetch_beat3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (fail_prefetch != '0) && (fail_beat == 2'd3));

  // ==========================================================================
  // C5 device region
  // ==========================================================================

  // A demand fill that leaves the other slot free probes the next line,
  // which lies in the device region and is dropped
  logic [FILL_SLOTS-1:0] device_next_line;

  for (genvar k = 0; k < FILL_SLOTS; k++) begin : g_device
    line_t next_line;

    assign next_line           = request_line[k] + 1'b1;
    assign device_next_line[k] = request_start[k] &&
        (icache_arb_rd_req_o[k].cls == RD_CLASS_DEMAND) && !slot_busy[1-k] &&
        in_device_region({next_line, LINE_OFFSET_W'(0)}, cfg_i.device_base, cfg_i.device_mask);
  end

  c5_device_demand_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    icache_fcu_fetch_event_o.valid && (icache_fcu_fetch_event_o.kind == EVT_DEVICE_FETCH) &&
    in_device_region(icache_fcu_fetch_event_o.addr, cfg_i.device_base, cfg_i.device_mask));

  c5_device_prefetch_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) device_next_line != '0);

  // ==========================================================================
  // C6 fill slot pressure
  // ==========================================================================

  c6_third_miss_waits :
  cover property (@(posedge clk_i) disable iff (!rst_ni) third_fill);

  c6_two_misses_one_line :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_miss != '0);
  // verilog_format: on

endmodule
