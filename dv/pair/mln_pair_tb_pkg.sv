// ============================================================================
// mln_pair_tb_pkg.sv : instructions and records of the pair testbench
// ============================================================================

package mln_pair_tb_pkg;
  import mln_pkg::*;

  // ==========================================================================
  // Program
  // ==========================================================================

  localparam logic [XLEN-1:0] RESET_PC = 64'h0000_0000_8000_0000;
  localparam logic [ADDR_W-1:0] FETCH_BASE = 40'h00_1000_0000;
  localparam int unsigned FETCH_WORDS = 1024;

  typedef enum int {
    INSTR_ALU,
    INSTR_STORE,
    INSTR_LOAD
  } mln_instr_kind_e;

  typedef struct {
    mln_instr_kind_e   kind;
    int unsigned       records;
    int unsigned       delay;
    logic [XLEN-1:0]   pc;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   wdata;
    logic [XLEN-1:0]   value[4];
  } mln_instr_t;

  // Both core models run these instructions and see the same switches
  mln_instr_t instructions[$];
  bit fetch_enabled;

  // A device load may go out beside the final record of the instruction before it
  bit load_beside_record;

  // ==========================================================================
  // Observed traffic
  // ==========================================================================

  typedef struct {
    longint unsigned cycle;
    int unsigned     pass;
    mln_retire_t     record;
  } mln_seen_record_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned     pass;
    mln_wr_req_t     store;
  } mln_seen_store_t;

  // ==========================================================================
  // Device data
  // ==========================================================================

  function automatic logic [AXI_DATA_W-1:0] device_beat(input logic [ADDR_W-1:0] addr);
    logic [63:0] low;
    logic [63:0] high;
    low  = {24'h5A5A5A, addr[39:4], 4'h0} * 64'h9E3779B97F4A7C15;
    high = {24'hC3C3C3, addr[39:4], 4'h8} * 64'hBF58476D1CE4E5B9;
    return {high, low};
  endfunction

  function automatic logic [XLEN-1:0] memory_word(input logic [ADDR_W-1:0] addr);
    return {24'h0, addr[39:3], 3'b000} ^ 64'h0123_4567_89AB_CDEF;
  endfunction

endpackage
