// ============================================================================
// mln_apb_regs.sv : APB4 register block
// ============================================================================

module mln_apb_regs
  import mln_pkg::*;
#(
  parameter bit ROLLBACK_EN = 1'b0,
  parameter bit SCRUBBER_EN = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic reset_regs_ready_i,

  // APB4 slave
  input  logic                    apb_psel_i,
  input  logic                    apb_penable_i,
  input  logic                    apb_pwrite_i,
  input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
  input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
  input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [             2:0] apb_pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [  APB_DATA_W-1:0] apb_prdata_o,
  output logic                    apb_pready_o,
  output logic                    apb_pslverr_o,

  // Pair and arbiter status
  input mln_pair_status_t [NUM_PAIRS-1:0]      pair_regs_status_i,
  input logic             [NUM_PAIRS-1:0]      arb_regs_demoted_i,
  input logic             [NUM_PAIRS-1:0][3:0] arb_regs_tokens_i,
  input logic             [NUM_PAIRS-1:0]      fcu_regs_irq_error_i,
  input logic             [NUM_PAIRS-1:0]      fcu_regs_irq_fatal_i,

  // Records and counters
  input mln_record_t [NUM_PAIRS-1:0]                                            fcu_regs_head_i,
  input logic        [NUM_PAIRS-1:0][$clog2(RECORD_DEPTH+1)-1:0]                fcu_regs_count_i,
  input logic        [NUM_PAIRS-1:0][                       7:0]                fcu_regs_lost_i,
  input logic        [NUM_PAIRS-1:0][             EVT_TYPES-1:0][COUNTER_W-1:0] fcu_regs_counter_i,

  // Configuration and commands
  output mln_cfg_t                       regs_cfg_o,
  output mln_pair_ctrl_t [NUM_PAIRS-1:0] regs_pair_ctrl_o,
  output logic           [NUM_PAIRS-1:0] regs_fcu_pop_o,
  output logic           [NUM_PAIRS-1:0] regs_fcu_clear_o
);

  // ==========================================================================
  // Register map
  // ==========================================================================

  // verilog_format: off
  localparam logic [APB_ADDR_W-1:0] REG_ID             = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD          = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_LO    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_BASE_HI    = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_LO    = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_DEV_MASK_HI    = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_ARB_WEIGHT     = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_BUCKET         = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RETRY_WINDOW   = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_INTERVAL = 12'h02C;

  // Pair blocks sit at 0x100 + 0x40 p
  localparam int unsigned PAIR_OFFSET_W = 6;
  localparam int unsigned PAIR_BLOCK_W  = APB_ADDR_W - PAIR_OFFSET_W - PAIR_W;
  localparam logic [PAIR_BLOCK_W-1:0] PAIR_BLOCK = 4'h1;

  localparam logic [PAIR_OFFSET_W-1:0] REG_PAIR_CTRL     = 6'h00;
  localparam logic [PAIR_OFFSET_W-1:0] REG_PAIR_STATUS   = 6'h04;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECORD_STATUS = 6'h08;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECORD_W0     = 6'h0C;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECORD_W1     = 6'h10;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECORD_W2     = 6'h14;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECORD_POP    = 6'h18;
  localparam logic [PAIR_OFFSET_W-1:0] REG_RECOVERY      = 6'h1C;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D4C_4E31;

  localparam int unsigned WEIGHT_W   = 3;
  localparam int unsigned WEIGHT_MAX = 4;
  // verilog_format: on

  // ==========================================================================
  // Register layouts
  // ==========================================================================

  typedef struct packed {
    logic [24:0] reserved_31_7;
    logic [2:0]  num_pairs;
    logic [1:0]  reserved_3_2;
    logic        scrubber_en;
    logic        rollback_en;
  } mln_reg_build_t;

  typedef struct packed {
    logic [15:0] refill_period;
    logic [11:0] reserved_15_4;
    logic [3:0]  depth;
  } mln_reg_bucket_t;

  typedef struct packed {
    logic [28:0] reserved_31_3;
    logic        clr_counters;
    logic        hold;
    logic        reset;
  } mln_reg_pair_ctrl_t;

  typedef struct packed {
    logic [12:0]     reserved_31_19;
    logic            irq_fatal;
    logic            irq_error;
    logic            golden_unusable;
    logic [3:0]      tokens;
    logic [2:0]      reserved_11_9;
    logic            demoted;
    logic [1:0]      reserved_7_6;
    logic [1:0]      retry_count;
    logic            reserved_3;
    mln_pair_state_e state;
  } mln_reg_pair_status_t;

  typedef struct packed {
    logic [15:0] reserved_31_16;
    logic [7:0]  lost;
    logic [4:0]  reserved_7_3;
    logic [2:0]  count;
  } mln_reg_record_status_t;

  typedef struct packed {
    logic [5:0]        reserved_31_26;
    logic [PAIR_W-1:0] pair;
    logic [2:0]        reserved_23_21;
    logic [SET_W-1:0]  set;
    logic [WAY_W-1:0]  way;
    logic [7:0]        syndrome;
    mln_event_e        kind;
  } mln_reg_record_w0_t;

  typedef struct packed {
    logic [15:0] sweeps;
    logic [7:0]  restores;
    logic [7:0]  rollbacks;
  } mln_reg_recovery_t;

  // ==========================================================================
  // Transfer decode
  // ==========================================================================

  logic                     ready;
  logic                     setup;
  logic                     access;
  logic [   APB_ADDR_W-1:0] setup_addr_q;
  logic [   APB_DATA_W-1:0] setup_wdata_q;
  logic                     pair_hit;
  logic [       PAIR_W-1:0] pair_sel;
  logic [PAIR_OFFSET_W-1:0] pair_offset;

  // The decode takes the ready flop that drives PREADY, which is high in the
  // same cycles as the synchronized reset but drives only a few loads
  assign ready = reset_regs_ready_i;

  assign setup  = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i && ready;

  // The address and write data are registered in the setup phase, where the
  // write is also judged, so a requester that breaks the APB4 hold rule can
  // never store a value other than the one judged. The flops take no reset,
  // because a setup phase in the last reset cycle must still serve an access
  // in the first cycle after it.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      setup_addr_q  <= apb_paddr_i;
      setup_wdata_q <= apb_pwdata_i;
    end
  end

  assign pair_hit    = setup_addr_q[APB_ADDR_W-1-:PAIR_BLOCK_W] == PAIR_BLOCK;
  assign pair_sel    = setup_addr_q[PAIR_OFFSET_W+:PAIR_W];
  assign pair_offset = setup_addr_q[PAIR_OFFSET_W-1:0];

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [   ADDR_W-1:0]               device_base_q;
  logic [   ADDR_W-1:0]               device_mask_q;
  logic [NUM_PAIRS-1:0][WEIGHT_W-1:0] weight_q;
  logic [          3:0]               bucket_depth_q;
  logic [         15:0]               refill_period_q;
  logic [         15:0]               retry_window_q;
  logic [         15:0]               scrub_interval_q;
  logic [NUM_PAIRS-1:0]               hold_q;
  logic [NUM_PAIRS-1:0]               reset_req_q;
  logic [NUM_PAIRS-1:0]               pop_q;
  logic [NUM_PAIRS-1:0]               clear_q;

  mln_reg_recovery_t [NUM_PAIRS-1:0] recovery_q;

  // ==========================================================================
  // Read words and access checks
  // ==========================================================================

  // Every word of the map sits in a table indexed by PADDR[8:2], so the read
  // path is one mux on the address over values taken from flops
  localparam int unsigned WORD_INDEX_W = 7;
  localparam int unsigned WORDS        = 2 ** WORD_INDEX_W;
  localparam int unsigned GLOBAL_WORDS = WORDS / 2;
  localparam int unsigned PAIR_WORDS   = 2 ** (PAIR_OFFSET_W - 2);

  logic [APB_DATA_W-1:0] read_data;
  logic                  mapped;
  logic                  writable;
  logic                  legal;
  logic                  strobe_full;
  logic                  write_ok;
  logic                  slave_error;

  logic [       WORDS-1:0][APB_DATA_W-1:0] word_data;
  logic [       WORDS-1:0]                 word_mapped;
  logic [       WORDS-1:0]                 word_writable;
  logic [WORD_INDEX_W-1:0]                 word_index;
  logic                                    word_in_map;

  mln_reg_build_t                                          build_word;
  mln_reg_bucket_t                                         bucket_word;
  /* verilator lint_off UNUSEDSIGNAL */
  mln_reg_bucket_t                                         bucket_field;
  mln_reg_bucket_t                                         bucket_write;
  mln_reg_pair_ctrl_t                                      ctrl_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   [APB_DATA_W-1:0]                 weight_word;
  logic                   [  WEIGHT_W-1:0]                 weight_field;
  logic                                                    weight_legal;
  mln_reg_pair_ctrl_t     [ NUM_PAIRS-1:0]                 ctrl_word;
  mln_reg_pair_status_t   [ NUM_PAIRS-1:0]                 status_word;
  mln_reg_record_status_t [ NUM_PAIRS-1:0]                 record_status_word;
  mln_reg_record_w0_t     [ NUM_PAIRS-1:0]                 record_w0_word;
  mln_record_t            [ NUM_PAIRS-1:0]                 head;

  assign head = fcu_regs_head_i;

  // Register words
  always_comb begin
    build_word             = '0;
    build_word.rollback_en = ROLLBACK_EN;
    build_word.scrubber_en = SCRUBBER_EN;
    build_word.num_pairs   = 3'(NUM_PAIRS);

    bucket_word               = '0;
    bucket_word.depth         = bucket_depth_q;
    bucket_word.refill_period = refill_period_q;
    bucket_field              = mln_reg_bucket_t'(apb_pwdata_i);
    bucket_write              = mln_reg_bucket_t'(setup_wdata_q);

    weight_word  = '0;
    weight_legal = 1'b1;
    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      weight_word[4*p+:WEIGHT_W] = weight_q[p];
      weight_field               = apb_pwdata_i[4*p+:WEIGHT_W];
      if ((weight_field == '0) || (weight_field > WEIGHT_W'(WEIGHT_MAX))) begin
        weight_legal = 1'b0;
      end
    end

    ctrl_write = mln_reg_pair_ctrl_t'(setup_wdata_q);

    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      ctrl_word[p]      = '0;
      ctrl_word[p].hold = hold_q[p];

      status_word[p]                 = '0;
      status_word[p].state           = pair_regs_status_i[p].state;
      status_word[p].retry_count     = pair_regs_status_i[p].retry_count;
      status_word[p].demoted         = arb_regs_demoted_i[p];
      status_word[p].tokens          = arb_regs_tokens_i[p];
      status_word[p].golden_unusable = pair_regs_status_i[p].golden_unusable;
      status_word[p].irq_error       = fcu_regs_irq_error_i[p];
      status_word[p].irq_fatal       = fcu_regs_irq_fatal_i[p];

      record_status_word[p]       = '0;
      record_status_word[p].count = fcu_regs_count_i[p];
      record_status_word[p].lost  = fcu_regs_lost_i[p];

      record_w0_word[p]          = '0;
      record_w0_word[p].kind     = head[p].kind;
      record_w0_word[p].syndrome = head[p].syndrome;
      record_w0_word[p].way      = head[p].way;
      record_w0_word[p].set      = head[p].set;
      record_w0_word[p].pair     = head[p].pair;
    end
  end

  // Word table
  always_comb begin
    word_data     = '0;
    word_mapped   = '0;
    word_writable = '0;

    for (int unsigned i = 0; i < GLOBAL_WORDS; i++) begin
      word_mapped[i] = 1'b1;
      case (APB_ADDR_W'(4 * i))
        REG_ID:    word_data[i] = ID_VALUE;
        REG_BUILD: word_data[i] = build_word;
        REG_DEV_BASE_LO: begin
          word_data[i]     = device_base_q[31:0];
          word_writable[i] = 1'b1;
        end
        REG_DEV_BASE_HI: begin
          word_data[i]     = APB_DATA_W'(device_base_q[ADDR_W-1:32]);
          word_writable[i] = 1'b1;
        end
        REG_DEV_MASK_LO: begin
          word_data[i]     = device_mask_q[31:0];
          word_writable[i] = 1'b1;
        end
        REG_DEV_MASK_HI: begin
          word_data[i]     = APB_DATA_W'(device_mask_q[ADDR_W-1:32]);
          word_writable[i] = 1'b1;
        end
        REG_ARB_WEIGHT: begin
          word_data[i]     = weight_word;
          word_writable[i] = 1'b1;
        end
        REG_BUCKET: begin
          word_data[i]     = bucket_word;
          word_writable[i] = 1'b1;
        end
        REG_RETRY_WINDOW: begin
          word_data[i]     = APB_DATA_W'(retry_window_q);
          word_writable[i] = 1'b1;
        end
        REG_SCRUB_INTERVAL: begin
          word_data[i]     = APB_DATA_W'(scrub_interval_q);
          word_writable[i] = 1'b1;
        end
        default: word_mapped[i] = 1'b0;
      endcase
    end

    for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
      for (int unsigned w = 0; w < PAIR_WORDS; w++) begin
        int unsigned i;
        i              = GLOBAL_WORDS + PAIR_WORDS * p + w;
        word_mapped[i] = 1'b1;
        if (w >= PAIR_WORDS / 2) begin
          // COUNTER_k at 0x20 + 4k holds types 2k and 2k + 1
          word_data[i] = {
            fcu_regs_counter_i[p][2*(w-PAIR_WORDS/2)+1],
            fcu_regs_counter_i[p][2*(w-PAIR_WORDS/2)]
          };
        end else begin
          case (PAIR_OFFSET_W'(4 * w))
            REG_PAIR_CTRL: begin
              word_data[i]     = ctrl_word[p];
              word_writable[i] = 1'b1;
            end
            REG_PAIR_STATUS:   word_data[i] = status_word[p];
            REG_RECORD_STATUS: word_data[i] = record_status_word[p];
            REG_RECORD_W0:     word_data[i] = record_w0_word[p];
            REG_RECORD_W1:     word_data[i] = head[p].addr[31:0];
            REG_RECORD_W2:     word_data[i] = APB_DATA_W'(head[p].addr[ADDR_W-1:32]);
            REG_RECORD_POP:    word_writable[i] = 1'b1;
            REG_RECOVERY:      word_data[i] = recovery_q[p];
            default:           word_mapped[i] = 1'b0;
          endcase
        end
      end
    end
  end

  // Address lookup and access checks, decided in the setup phase like the
  // address, so PRDATA, PSLVERR and the write enables start at flops
  logic setup_write_ok_q;
  logic setup_error_q;
  logic setup_read_q;

  assign word_index  = apb_paddr_i[WORD_INDEX_W+1:2];
  assign word_in_map = (apb_paddr_i[APB_ADDR_W-1:WORD_INDEX_W+2] == '0) && (apb_paddr_i[1:0] == 2'b00);
  assign mapped      = word_in_map && word_mapped[word_index];
  assign writable    = word_writable[word_index];

  // Field values
  always_comb begin
    legal = 1'b1;
    if (apb_paddr_i == REG_ARB_WEIGHT) begin
      legal = weight_legal;
    end
    if (apb_paddr_i == REG_BUCKET) begin
      legal = (bucket_field.depth != '0) && (bucket_field.refill_period != '0);
    end
    if (apb_paddr_i == REG_SCRUB_INTERVAL) begin
      legal = apb_pwdata_i[15:0] != '0;
    end
  end

  assign strobe_full = apb_pstrb_i == '1;

  always_ff @(posedge clk_i) begin
    if (setup) begin
      setup_write_ok_q <= apb_pwrite_i && mapped && writable && strobe_full && legal;
      setup_error_q    <= !(mapped && (!apb_pwrite_i || (writable && strobe_full && legal)));
    end
  end

  // A read setup phase is followed by its access phase, so the read is known
  // a cycle ahead. The flag holds while PREADY is low in reset and the
  // access waits.
  always_ff @(posedge clk_i) begin
    if (setup) begin
      setup_read_q <= !apb_pwrite_i && word_in_map;
    end else if (reset_regs_ready_i || !apb_psel_i) begin
      setup_read_q <= 1'b0;
    end
  end

  assign read_data   = word_data[setup_addr_q[WORD_INDEX_W+1:2]];
  assign write_ok    = access && setup_write_ok_q;
  assign slave_error = access && setup_error_q;

  // ==========================================================================
  // Configuration writes
  // ==========================================================================

  logic global_write;

  assign global_write = write_ok && !pair_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_base_q <= DEVICE_BASE_RESET;
    end else if (global_write && (setup_addr_q == REG_DEV_BASE_LO)) begin
      device_base_q[31:0] <= setup_wdata_q;
    end else if (global_write && (setup_addr_q == REG_DEV_BASE_HI)) begin
      device_base_q[ADDR_W-1:32] <= setup_wdata_q[ADDR_W-33:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      device_mask_q <= DEVICE_MASK_RESET;
    end else if (global_write && (setup_addr_q == REG_DEV_MASK_LO)) begin
      device_mask_q[31:0] <= setup_wdata_q;
    end else if (global_write && (setup_addr_q == REG_DEV_MASK_HI)) begin
      device_mask_q[ADDR_W-1:32] <= setup_wdata_q[ADDR_W-33:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
        weight_q[p] <= WEIGHT_RESET;
      end
    end else if (global_write && (setup_addr_q == REG_ARB_WEIGHT)) begin
      for (int unsigned p = 0; p < NUM_PAIRS; p++) begin
        weight_q[p] <= setup_wdata_q[4*p+:WEIGHT_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_depth_q  <= BUCKET_DEPTH_RESET;
      refill_period_q <= REFILL_PERIOD_RESET;
    end else if (global_write && (setup_addr_q == REG_BUCKET)) begin
      bucket_depth_q  <= bucket_write.depth;
      refill_period_q <= bucket_write.refill_period;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_window_q <= RETRY_WINDOW_RESET;
    end else if (global_write && (setup_addr_q == REG_RETRY_WINDOW)) begin
      retry_window_q <= setup_wdata_q[15:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
    end else if (global_write && (setup_addr_q == REG_SCRUB_INTERVAL)) begin
      scrub_interval_q <= setup_wdata_q[15:0];
    end
  end

  // ==========================================================================
  // Pair commands
  // ==========================================================================

  logic [NUM_PAIRS-1:0] ctrl_write_en;
  logic [NUM_PAIRS-1:0] pop_write_en;

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_pair_cmd
    localparam logic [PAIR_W-1:0] PAIR_INDEX = p;

    assign ctrl_write_en[p] = write_ok && pair_hit && (pair_sel == PAIR_INDEX)
                              && (pair_offset == REG_PAIR_CTRL);
    assign pop_write_en[p]  = write_ok && pair_hit && (pair_sel == PAIR_INDEX)
                              && (pair_offset == REG_RECORD_POP);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q[p] <= 1'b0;
      end else if (ctrl_write_en[p]) begin
        hold_q[p] <= ctrl_write.hold;
      end
    end

    // Command pulses are registered, so they act one cycle after the access
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reset_req_q[p] <= 1'b0;
        clear_q[p]     <= 1'b0;
        pop_q[p]       <= 1'b0;
      end else begin
        reset_req_q[p] <= ctrl_write_en[p] && ctrl_write.reset;
        clear_q[p]     <= ctrl_write_en[p] && ctrl_write.clr_counters;
        pop_q[p]       <= pop_write_en[p];
      end
    end

    assign regs_pair_ctrl_o[p].reset_req = reset_req_q[p];
    assign regs_pair_ctrl_o[p].hold      = hold_q[p];
  end

  // ==========================================================================
  // Recovery counters
  // ==========================================================================

  for (genvar p = 0; p < NUM_PAIRS; p++) begin : g_recovery
    logic              rollback_pulse;
    logic              restore_pulse;
    logic              sweep_pulse;
    mln_reg_recovery_t recovery_d;
    logic              recovery_en;

    assign rollback_pulse = pair_regs_status_i[p].rollback_started;
    assign restore_pulse  = pair_regs_status_i[p].restore_done;
    assign sweep_pulse    = pair_regs_status_i[p].sweep_done;

    // A clear and a pulse in one cycle: the clear goes first
    always_comb begin
      recovery_d = clear_q[p] ? '0 : recovery_q[p];
      if (rollback_pulse && (recovery_d.rollbacks != '1)) begin
        recovery_d.rollbacks = recovery_d.rollbacks + 1'b1;
      end
      if (restore_pulse && (recovery_d.restores != '1)) begin
        recovery_d.restores = recovery_d.restores + 1'b1;
      end
      if (sweep_pulse && (recovery_d.sweeps != '1)) begin
        recovery_d.sweeps = recovery_d.sweeps + 1'b1;
      end
    end

    assign recovery_en = clear_q[p] || rollback_pulse || restore_pulse || sweep_pulse;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        recovery_q[p] <= '0;
      end else if (recovery_en) begin
        recovery_q[p] <= recovery_d;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    regs_cfg_o                = '0;
    regs_cfg_o.device_base    = device_base_q;
    regs_cfg_o.device_mask    = device_mask_q;
    regs_cfg_o.weight         = weight_q;
    regs_cfg_o.bucket_depth   = bucket_depth_q;
    regs_cfg_o.refill_period  = refill_period_q;
    regs_cfg_o.retry_window   = retry_window_q;
    regs_cfg_o.scrub_interval = scrub_interval_q;
  end

  assign regs_fcu_pop_o   = pop_q;
  assign regs_fcu_clear_o = clear_q;

  assign apb_prdata_o  = (setup_read_q && ready) ? read_data : '0;
  assign apb_pready_o  = reset_regs_ready_i;
  assign apb_pslverr_o = slave_error;

endmodule
