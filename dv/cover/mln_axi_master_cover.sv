// ============================================================================
// mln_axi_master_cover.sv : AXI channel and block reset cover points
// ============================================================================

// The cover module reads only the fields that each point needs
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module mln_axi_master_cover
  import mln_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input mln_axi_ax_t axi_aw_o,
    input logic        axi_aw_ready_i,
    input mln_axi_w_t  axi_w_o,
    input logic        axi_w_ready_i,
    input mln_axi_b_t  axi_b_i,
    input logic        axi_b_ready_o,
    input mln_axi_ax_t axi_ar_o,
    input logic        axi_ar_ready_i,
    input mln_axi_r_t  axi_r_i,
    input logic        axi_r_ready_o
);

  // verilog_format: off
  localparam int unsigned ID_COUNT = 1 << AXI_ID_W;
  localparam int unsigned COUNT_W  = 8;
  // verilog_format: on

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic r_fire;
  logic b_fire;

  assign aw_fire = axi_aw_o.valid && axi_aw_ready_i;
  assign w_fire  = axi_w_o.valid && axi_w_ready_i;
  assign ar_fire = axi_ar_o.valid && axi_ar_ready_i;
  assign r_fire  = axi_r_i.valid && axi_r_ready_o;
  assign b_fire  = axi_b_i.valid && axi_b_ready_o;

  // ==========================================================================
  // Bursts and transactions in progress
  // ==========================================================================

  logic [ID_COUNT-1:0] burst_open_q;
  logic [ COUNT_W-1:0] reads_open_q;
  logic [ COUNT_W-1:0] writes_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q  <= '0;
      reads_open_q  <= '0;
      writes_open_q <= '0;
    end else begin
      if (r_fire) burst_open_q[axi_r_i.id] <= !axi_r_i.last;
      reads_open_q  <= reads_open_q + COUNT_W'(ar_fire) - COUNT_W'(r_fire && axi_r_i.last);
      writes_open_q <= writes_open_q + COUNT_W'(aw_fire) - COUNT_W'(b_fire);
    end
  end

  logic [ID_COUNT-1:0] other_bursts;

  assign other_bursts = burst_open_q & ~(ID_COUNT'(1) << axi_r_i.id);

  // ==========================================================================
  // C15 interleaved R beats, split AW and W handshakes
  // ==========================================================================

  // verilog_format: off
  c15_r_beats_interleaved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) r_fire && (other_bursts != '0));

  c15_aw_before_w :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_fire && axi_w_o.valid && !axi_w_ready_i);

  c15_w_before_aw :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && axi_aw_o.valid && !axi_aw_ready_i);

  // ==========================================================================
  // C16 block reset with transactions in progress
  // ==========================================================================

  // The counts are read from the edge before the reset took effect
  c16_block_reset_in_traffic :
  cover property (@(posedge clk_i)
    !rst_ni && $past(rst_ni) && (($past(reads_open_q) != '0) || ($past(writes_open_q) != '0)));
  // verilog_format: on

endmodule
