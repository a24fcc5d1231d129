// ============================================================================
// mln_pkg.sv : shared widths, structs and enums
// ============================================================================

package mln_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned NUM_PAIRS = 4;
  localparam int unsigned PAIR_W    = 2;
  localparam int unsigned NUM_ROLES = 2;
  localparam int unsigned ROLE_MAIN   = 0;
  localparam int unsigned ROLE_SHADOW = 1;
  localparam int unsigned SKEW_CYCLES = 2;

  localparam int unsigned ADDR_W = 40;
  localparam int unsigned XLEN   = 64;

  // SECDED (72,64) and tag parity
  localparam int unsigned ECC_DATA_W  = 64;
  localparam int unsigned ECC_CHECK_W = 8;
  localparam int unsigned ECC_CODE_W  = 72;

  // Instruction cache geometry
  localparam int unsigned CACHE_WAYS    = 4;
  localparam int unsigned WAY_W         = 2;
  localparam int unsigned CACHE_SETS    = 128;
  localparam int unsigned SET_W         = 7;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned TAG_W         = ADDR_W - SET_W - LINE_OFFSET_W;
  localparam int unsigned TAG_ENTRY_W   = TAG_W + 1;
  localparam int unsigned ROW_WORDS     = 4;
  localparam int unsigned WORD_SEL_W    = 2;
  localparam int unsigned CACHE_ROWS    = 256;
  localparam int unsigned ROW_IDX_W     = 8;
  localparam int unsigned ROW_BITS      = ROW_WORDS * ECC_CODE_W;
  localparam int unsigned PLRU_W        = CACHE_WAYS - 1;
  localparam int unsigned FILL_SLOTS    = 2;

  // AXI4 master
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W   = 4;
  localparam int unsigned AXI_KIND_W = 2;
  localparam int unsigned AXI_LEN_W  = 8;
  localparam int unsigned FILL_BEATS = 4;

  // Read source index inside a pair, equal to the ID kind
  localparam int unsigned RD_SRC_N      = 3;
  localparam int unsigned RD_KIND_FILL0 = 0;
  localparam int unsigned RD_KIND_FILL1 = 1;
  localparam int unsigned RD_KIND_DEV   = 2;
  localparam int unsigned WR_KIND_STORE = 0;

  // AXI response codes
  localparam logic [1:0] AXI_RESP_OKAY   = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  // AxCACHE: normal write-back read/write-allocate, and device non-bufferable
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b1111;
  localparam logic [3:0] AXI_CACHE_DEVICE = 4'b0000;

  // Verified store buffer
  localparam int unsigned SB_DEPTH = 8;
  localparam int unsigned SB_IDX_W = 3;

  // Golden state and restore stream
  localparam int unsigned CSR_SLOTS        = 16;
  localparam int unsigned CSR_SLOT_W       = 4;
  localparam int unsigned GOLDEN_WORDS     = 81;
  localparam int unsigned RESTORE_TARGET_W = 7;
  localparam logic [RESTORE_TARGET_W-1:0] RESTORE_PC       = 7'd0;
  localparam logic [RESTORE_TARGET_W-1:0] RESTORE_X_BASE   = 7'd0;
  localparam logic [RESTORE_TARGET_W-1:0] RESTORE_F_BASE   = 7'd32;
  localparam logic [RESTORE_TARGET_W-1:0] RESTORE_CSR_BASE = 7'd64;
  localparam logic [RESTORE_TARGET_W-1:0] RESTORE_COUNT    = 7'd80;

  // CSR address held in each slot
  localparam logic [11:0] CSR_SLOT_ADDR [CSR_SLOTS] = '{
    12'h003,  // fcsr
    12'h300,  // mstatus
    12'h341,  // mepc
    12'h342,  // mcause
    12'h343,  // mtval
    12'h305,  // mtvec
    12'h304,  // mie
    12'h340,  // mscratch
    12'h306,  // mcounteren
    12'h320,  // mcountinhibit
    12'h30A,  // menvcfg
    12'h3A0,  // pmpcfg0
    12'h3B0,  // pmpaddr0
    12'h3B1,  // pmpaddr1
    12'h3B2,  // pmpaddr2
    12'h3B3   // pmpaddr3
  };

  // Golden register file: x1 to x31 and f0 to f31 sit in the register file
  // at their restore target, row 0 is unused
  localparam int unsigned GOLDEN_RF_ROWS  = 64;
  localparam int unsigned GOLDEN_RF_IDX_W = 6;

  // Pair control timing
  localparam int unsigned PAIR_RESET_CYCLES = 16;
  localparam int unsigned RETRY_LIMIT       = 3;
  localparam int unsigned RETRY_COUNT_W     = 2;

  // Fault collection
  localparam int unsigned EVT_SRC_N     = 5;
  localparam int unsigned EVT_SRC_FETCH = 0;
  localparam int unsigned EVT_SRC_FILL  = 1;
  localparam int unsigned EVT_SRC_STORE = 2;
  localparam int unsigned EVT_SRC_CTRL  = 3;
  localparam int unsigned EVT_SRC_SCRUB = 4;
  localparam int unsigned RECORD_DEPTH  = 4;
  localparam int unsigned COUNTER_W     = 16;
  localparam int unsigned EVT_TYPES     = 16;

  // APB4
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Register reset values
  localparam logic [ADDR_W-1:0] DEVICE_BASE_RESET   = 40'h00_4000_0000;
  localparam logic [ADDR_W-1:0] DEVICE_MASK_RESET   = 40'hFF_C000_0000;
  localparam logic [2:0]        WEIGHT_RESET        = 3'd1;
  localparam logic [3:0]        BUCKET_DEPTH_RESET  = 4'd8;
  localparam logic [15:0]       REFILL_PERIOD_RESET = 16'd256;
  localparam logic [15:0]       RETRY_WINDOW_RESET  = 16'd64;
  localparam logic [15:0]       SCRUB_INTERVAL_RESET = 16'd64;

  // ==========================================================================
  // Enums
  // ==========================================================================

  typedef enum logic [1:0] {
    SIZE_1 = 2'd0,
    SIZE_2 = 2'd1,
    SIZE_4 = 2'd2,
    SIZE_8 = 2'd3
  } mln_size_e;

  typedef enum logic {
    REG_FILE_X = 1'b0,
    REG_FILE_F = 1'b1
  } mln_reg_file_e;

  typedef enum logic [2:0] {
    PAIR_RESET   = 3'd0,
    PAIR_RUN     = 3'd1,
    PAIR_DRAIN   = 3'd2,
    PAIR_RESTORE = 3'd3,
    PAIR_HELD    = 3'd4,
    PAIR_FENCED  = 3'd5
  } mln_pair_state_e;

  typedef enum logic [1:0] {
    RD_CLASS_DEVICE   = 2'd0,
    RD_CLASS_REFETCH  = 2'd1,
    RD_CLASS_DEMAND   = 2'd2,
    RD_CLASS_PREFETCH = 2'd3
  } mln_rd_class_e;

  typedef enum logic [1:0] {
    SB_FREE       = 2'd0,
    SB_UNCOMPARED = 2'd1,
    SB_VERIFIED   = 2'd2,
    SB_ISSUED     = 2'd3
  } mln_sb_state_e;

  typedef enum logic [3:0] {
    EVT_NONE           = 4'd0,
    EVT_TAG_PARITY     = 4'd1,
    EVT_DATA_SINGLE    = 4'd2,
    EVT_DATA_DOUBLE    = 4'd3,
    EVT_FILL_ERROR     = 4'd4,
    EVT_DEVICE_FETCH   = 4'd5,
    EVT_MISMATCH       = 4'd6,
    EVT_STORE_ERROR    = 4'd7,
    EVT_LOAD_ERROR     = 4'd8,
    EVT_REPLAY_DIVERGE = 4'd9,
    EVT_TOKEN_FENCE    = 4'd10,
    EVT_HELD           = 4'd11,
    EVT_SCRUB_TAG      = 4'd12,
    EVT_SCRUB_DATA     = 4'd13,
    EVT_GOLDEN_SINGLE  = 4'd14,
    EVT_GOLDEN_DOUBLE  = 4'd15
  } mln_event_e;

  // ==========================================================================
  // Core port set
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } mln_fetch_req_t;

  typedef struct packed {
    logic            valid;
    logic            error;
    logic [XLEN-1:0] data;
  } mln_fetch_rsp_t;

  typedef struct packed {
    logic              valid;
    logic              load;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   wdata;
  } mln_data_req_t;

  typedef struct packed {
    logic            valid;
    logic            error;
    logic [XLEN-1:0] data;
  } mln_load_rsp_t;

  typedef struct packed {
    logic                  valid;
    logic                  last;
    logic [XLEN-1:0]       pc;
    logic [XLEN-1:0]       next_pc;
    logic                  rd_valid;
    mln_reg_file_e         rd_file;
    logic [4:0]            rd_index;
    logic [XLEN-1:0]       rd_value;
    logic                  csr_valid;
    logic [CSR_SLOT_W-1:0] csr_slot;
    logic [XLEN-1:0]       csr_value;
  } mln_retire_t;

  typedef struct packed {
    logic                        valid;
    logic                        last;
    logic [RESTORE_TARGET_W-1:0] target;
    logic [XLEN-1:0]             value;
  } mln_restore_t;

  // Everything a core drives into the block
  typedef struct packed {
    mln_fetch_req_t fetch_req;
    mln_data_req_t  data_req;
    mln_retire_t    retire;
  } mln_core_out_t;

  // Everything the block drives into a core; the shadow gets it two cycles late
  typedef struct packed {
    logic           rst_n;
    logic           fetch_ready;
    mln_fetch_rsp_t fetch_rsp;
    logic           data_ready;
    mln_load_rsp_t  load_rsp;
    mln_restore_t   restore;
    logic           irq_defer;
  } mln_core_in_t;

  // ==========================================================================
  // AXI4 channels
  // ==========================================================================

  typedef struct packed {
    logic                 valid;
    logic [AXI_ID_W-1:0]  id;
    logic [ADDR_W-1:0]    addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } mln_axi_ax_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } mln_axi_w_t;

  typedef struct packed {
    logic                  valid;
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } mln_axi_r_t;

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } mln_axi_b_t;

  // ==========================================================================
  // Pair to shared units
  // ==========================================================================

  // Read request of one source (fill slot or device load)
  typedef struct packed {
    logic              valid;
    mln_rd_class_e     cls;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
  } mln_rd_req_t;

  // Read offered by one pair, from the source chosen inside the pair
  typedef struct packed {
    logic [AXI_KIND_W-1:0] kind;
    mln_size_e             size;
    logic [ADDR_W-1:0]     addr;
  } mln_rd_offer_t;

  // Reads for the AR register. The choice among the pairs is known late in
  // the cycle, so the register takes the offer of every pair beside the
  // one-hot choice, and the chosen read is selected after it. The pair and
  // the offers are defined only while valid is high.
  typedef struct packed {
    logic                          valid;
    logic          [NUM_PAIRS-1:0] pair;
    mln_rd_offer_t [NUM_PAIRS-1:0] offer;
  } mln_rd_issue_t;

  // R beat routed to its pair
  typedef struct packed {
    logic                  valid;
    logic [AXI_KIND_W-1:0] kind;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } mln_rd_rsp_t;

  typedef struct packed {
    logic              valid;
    logic              device;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
  } mln_wr_req_t;

  typedef struct packed {
    logic       valid;
    logic [1:0] resp;
  } mln_wr_rsp_t;

  // ==========================================================================
  // Store buffer entry
  // ==========================================================================

  typedef struct packed {
    mln_sb_state_e     state;
    logic              load;
    mln_size_e         size;
    logic [ADDR_W-1:0] addr;
    logic [XLEN-1:0]   data;
  } mln_sb_entry_t;

  // ==========================================================================
  // Scrubber to cache array port
  // ==========================================================================

  typedef struct packed {
    logic                 valid;
    logic                 forced;
    logic [ROW_IDX_W-1:0] row;
  } mln_scrub_req_t;

  // Scrubber to golden file
  typedef struct packed {
    logic                        valid;
    logic [RESTORE_TARGET_W-1:0] target;
  } mln_golden_scrub_req_t;

  // Golden word with a nonzero syndrome, found while it was streamed
  typedef struct packed {
    logic                        valid;
    logic                        uncorrectable;
    logic [RESTORE_TARGET_W-1:0] target;
    logic [ECC_CHECK_W-1:0]      syndrome;
  } mln_golden_error_t;

  // ==========================================================================
  // Events and records
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    mln_event_e        kind;
    logic [7:0]        syndrome;
    logic [WAY_W-1:0]  way;
    logic [SET_W-1:0]  set;
    logic [ADDR_W-1:0] addr;
  } mln_event_t;

  typedef struct packed {
    mln_event_e        kind;
    logic [PAIR_W-1:0] pair;
    logic [7:0]        syndrome;
    logic [WAY_W-1:0]  way;
    logic [SET_W-1:0]  set;
    logic [ADDR_W-1:0] addr;
  } mln_record_t;

  // ==========================================================================
  // Registers to units
  // ==========================================================================

  typedef struct packed {
    logic [ADDR_W-1:0]               device_base;
    logic [ADDR_W-1:0]               device_mask;
    logic [NUM_PAIRS-1:0][2:0]       weight;
    logic [3:0]                      bucket_depth;
    logic [15:0]                     refill_period;
    logic [15:0]                     retry_window;
    logic [15:0]                     scrub_interval;
  } mln_cfg_t;

  typedef struct packed {
    logic reset_req;
    logic hold;
  } mln_pair_ctrl_t;

  // The last three fields are one-cycle pulses for the recovery counters
  typedef struct packed {
    mln_pair_state_e          state;
    logic [RETRY_COUNT_W-1:0] retry_count;
    logic                     golden_unusable;
    logic                     rollback_started;
    logic                     restore_done;
    logic                     sweep_done;
  } mln_pair_status_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic in_device_region(input logic [ADDR_W-1:0] addr,
                                            input logic [ADDR_W-1:0] base,
                                            input logic [ADDR_W-1:0] mask);
    return ((addr ^ base) & mask) == '0;
  endfunction

  function automatic logic [ROW_IDX_W-1:0] row_of(input logic [ADDR_W-1:0] addr);
    return addr[LINE_OFFSET_W+SET_W-1:LINE_OFFSET_W-1];
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [ADDR_W-1:0] addr);
    return addr[LINE_OFFSET_W+SET_W-1:LINE_OFFSET_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:LINE_OFFSET_W+SET_W];
  endfunction

endpackage
