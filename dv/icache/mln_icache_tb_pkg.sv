// ============================================================================
// mln_icache_tb_pkg.sv : cache reference model types and memory image
// ============================================================================

package mln_icache_tb_pkg;
  import mln_pkg::*;
  import mln_secded_pkg::*;

  // ==========================================================================
  // Limits
  // ==========================================================================

  // verilog_format: off
  typedef logic [ADDR_W-1:0] addr_t;
  typedef longint unsigned   cycle_t;
  typedef longint unsigned   line_t;

  localparam int unsigned HIT_LATENCY       = 3;
  localparam int unsigned CORRECTED_TARGET  = 32;
  localparam int unsigned L2_LATENCY        = 20;
  localparam cycle_t      FETCH_TIMEOUT     = 3000;
  localparam cycle_t      FILL_EVENT_WINDOW = 8;
  localparam int unsigned ERROR_LIMIT       = 25;
  localparam cycle_t      SCRUB_WINDOW      = 16;
  localparam cycle_t      PROBE_WINDOW      = 8;
  localparam cycle_t      TOKEN_CUT_WINDOW  = 2;
  localparam cycle_t      SETTLE_CYCLES     = 8;
  localparam addr_t       LINE_BYTES        = 64;
  localparam int unsigned WORDS_PER_LINE    = 8;
  localparam int          REFETCH_ANY_WAY   = -1;
  localparam int          REFETCH_OPTIONAL  = -2;
  // verilog_format: on

  // ==========================================================================
  // Model records
  // ==========================================================================

  // A line absent from the model map has not been filled since the last clear
  typedef enum int {
    LINE_FILLING,
    LINE_VALID,
    LINE_MAYBE,
    LINE_INVALID
  } mln_line_state_e;

  typedef struct {
    mln_line_state_e state;
    cycle_t          done_cycle;
    cycle_t          invalid_cycle;
  } mln_line_rec_t;

  typedef struct {
    longint unsigned id;
    addr_t           addr;
    cycle_t          accept_cycle;
    bit              device;
    bit              strict;
    bit              error_required;
    bit              expect_event;
    bit              event_seen;
    int              device_events;
  } mln_fetch_rec_t;

  typedef struct {
    bit              active;
    addr_t           addr;
    mln_rd_class_e   cls;
    longint unsigned critical_id;
    bit              has_critical;
    cycle_t          grant_cycle;
    int              beat;
    cycle_t          next_cycle;
    int              gap[FILL_BEATS];
    int              error_beat;
    logic [1:0]      error_resp;
    bit              failed;
    bit              flushed;
    int              refetch_way;
    cycle_t          row_cycle[2];
  } mln_burst_t;

  typedef struct {
    int         latency;
    int         gap[FILL_BEATS];
    int         error_beat;
    logic [1:0] error_resp;
  } mln_fill_plan_t;

  typedef struct {
    int                     flips;
    logic [ECC_CHECK_W-1:0] syndrome;
    logic [CACHE_WAYS-1:0]  ways;
    cycle_t                 flip_cycle;
  } mln_corruption_t;

  typedef struct {
    line_t  line;
    cycle_t end_cycle;
    bit     event_seen;
  } mln_failed_fill_t;

  typedef struct {
    line_t  line;
    cycle_t due_cycle;
    int     way;
  } mln_fill_check_t;

  // One error present in a row when the scrubber read it
  typedef struct {
    cycle_t                           ack_cycle;
    int                               set;
    int                               row;
    bit                               is_tag;
    longint unsigned                  word;
    logic [CACHE_WAYS-1:0]            ways;
    logic [CACHE_WAYS-1:0][TAG_W-1:0] tags;
    logic [ECC_CHECK_W-1:0]           syndrome;
    bit                               must_report;
    bit                               reported;
    bit                               wiped;
  } mln_scrub_finding_t;

  // A fault already reported, kept to name the first report of a second one
  typedef struct {
    cycle_t report_cycle;
    bit     by_scrubber;
  } mln_report_t;

  // One cycle of scripted R beats, scrubber requests and fetches
  typedef struct {
    int             slot;
    mln_scrub_req_t scrub;
    bit             fetch;
    addr_t          fetch_addr;
  } mln_script_step_t;

  // ==========================================================================
  // Memory image
  // ==========================================================================

  // Every word is a hash of its address and a per-seed key, so the image
  // needs no storage and changes with the seed.
  function automatic logic [XLEN-1:0] mem_word(input logic [63:0] key, input addr_t addr);
    logic [63:0] mix;
    mix = key ^ (64'(addr) >> 3) * 64'h9E3779B97F4A7C15;
    mix = (mix ^ (mix >> 30)) * 64'hBF58476D1CE4E5B9;
    mix = (mix ^ (mix >> 27)) * 64'h94D049BB133111EB;
    return mix ^ (mix >> 31);
  endfunction

  // ==========================================================================
  // Address helpers
  // ==========================================================================

  function automatic line_t line_of(input addr_t addr);
    return line_t'(addr) >> LINE_OFFSET_W;
  endfunction

  function automatic addr_t line_addr(input line_t line);
    return addr_t'(line << LINE_OFFSET_W);
  endfunction

  function automatic int set_of_line(input line_t line);
    return int'(line % line_t'(CACHE_SETS));
  endfunction

  function automatic longint unsigned word_of(input addr_t addr);
    return line_t'(addr) >> 3;
  endfunction

  // Beat of the burst that carries a word of the critical half line
  function automatic int critical_beat(input addr_t addr);
    return int'(addr[4]);
  endfunction

  function automatic string class_name(input mln_rd_class_e cls);
    case (cls)
      RD_CLASS_DEVICE:   return "device";
      RD_CLASS_REFETCH:  return "refetch";
      RD_CLASS_DEMAND:   return "demand";
      RD_CLASS_PREFETCH: return "prefetch";
      default:           return "?";
    endcase
  endfunction

  // ==========================================================================
  // SECDED code
  // ==========================================================================

  // Syndrome of one flipped codeword bit, taken from the check equations
  function automatic logic [ECC_CHECK_W-1:0] code_column(input int position);
    logic [ECC_CHECK_W-1:0] column;
    if (position >= ECC_DATA_W) begin
      return ECC_CHECK_W'(1) << (position - ECC_DATA_W);
    end
    for (int i = 0; i < ECC_CHECK_W; i++) begin
      column[i] = SECDED_CHECK_MASK[i][position];
    end
    return column;
  endfunction

  function automatic logic [ECC_CHECK_W-1:0] code_check(input logic [ECC_DATA_W-1:0] data);
    logic [ECC_CHECK_W-1:0] check;
    for (int i = 0; i < ECC_CHECK_W; i++) begin
      check[i] = ^(data & SECDED_CHECK_MASK[i]);
    end
    return check;
  endfunction

endpackage
