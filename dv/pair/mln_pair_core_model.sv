// ============================================================================
// mln_pair_core_model.sv : scripted core that keeps the port contract
// ============================================================================

module mln_pair_core_model
  import mln_pkg::*;
  import mln_pair_tb_pkg::*;
(
  input  logic          clk_i,
  input  mln_core_in_t  core_i,
  output mln_core_out_t core_o,
  output int unsigned   instr_index_o,
  output int unsigned   record_index_o,
  output int unsigned   local_cycle_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  typedef enum int {
    STEP_DELAY,
    STEP_ISSUE,
    STEP_LOAD_WAIT,
    STEP_LOAD_RETIRE,
    STEP_DONE
  } mln_step_e;

  mln_step_e              step;
  int unsigned            index;
  int unsigned            record;
  int unsigned            delay_left;
  int unsigned            fetch_count;
  int unsigned            local_cycle;
  logic        [XLEN-1:0] load_value;

  assign instr_index_o  = index;
  assign record_index_o = record;
  assign local_cycle_o  = local_cycle;

  function automatic mln_retire_t make_record(input mln_instr_t instr, input int unsigned number,
                                              input logic [XLEN-1:0] value);
    mln_retire_t result;
    result           = '0;
    result.valid     = 1'b1;
    result.last      = number == instr.records - 1;
    result.pc        = instr.pc;
    result.next_pc   = result.last ? instr.pc + 4 : '0;
    result.rd_valid  = result.last;
    result.rd_file   = mln_reg_file_e'(instr.pc[2]);
    result.rd_index  = 5'(instr.pc[8:4]);
    result.rd_value  = value;
    result.csr_valid = !result.last;
    result.csr_slot  = 4'(number);
    result.csr_value = instr.value[number] ^ 64'hFFFF;
    return result;
  endfunction

  function automatic mln_data_req_t make_load(input mln_instr_t instr);
    mln_data_req_t result;
    result       = '0;
    result.valid = 1'b1;
    result.load  = 1'b1;
    result.size  = instr.size;
    result.addr  = instr.addr;
    return result;
  endfunction

  function automatic bit load_follows(input int unsigned position);
    return load_beside_record && (position + 1 < instructions.size())
        && (instructions[position+1].kind == INSTR_LOAD) && (instructions[position+1].delay == 0);
  endfunction

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    mln_instr_t instr;
    core_o = '0;
    if (core_i.rst_n) begin
      core_o.fetch_req.valid = fetch_enabled;
      core_o.fetch_req.addr  = FETCH_BASE + {8'b0, 32'(8 * (fetch_count % FETCH_WORDS))};

      if (index < instructions.size()) begin
        instr = instructions[index];
        unique case (step)
          STEP_ISSUE: begin
            unique case (instr.kind)
              INSTR_ALU: begin
                core_o.retire = make_record(instr, record, instr.value[record]);
                if (core_o.retire.last && load_follows(index)) begin
                  core_o.data_req = make_load(instructions[index+1]);
                end
              end
              INSTR_STORE: begin
                core_o.data_req.valid = 1'b1;
                core_o.data_req.load  = 1'b0;
                core_o.data_req.size  = instr.size;
                core_o.data_req.addr  = instr.addr;
                core_o.data_req.wdata = instr.wdata;
                core_o.retire         = make_record(instr, 0, instr.value[0]);
                core_o.retire.valid   = core_i.data_ready;
              end
              default: begin
                core_o.data_req = make_load(instr);
              end
            endcase
          end
          STEP_LOAD_RETIRE: begin
            core_o.retire = make_record(instr, 0, load_value);
            if (load_follows(index)) core_o.data_req = make_load(instructions[index+1]);
          end
          default: ;
        endcase
      end
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (!core_i.rst_n) begin
      index <= 0;
      record <= 0;
      fetch_count <= 0;
      local_cycle <= 0;
      load_value <= '0;
      step        <= (instructions.size() == 0) ? STEP_DONE
                   : (instructions[0].delay == 0) ? STEP_ISSUE : STEP_DELAY;
      delay_left <= (instructions.size() == 0) ? 0 : instructions[0].delay;
    end else begin
      local_cycle <= local_cycle + 1;
      if (core_o.fetch_req.valid && core_i.fetch_ready) fetch_count <= fetch_count + 1;

      unique case (step)
        STEP_DELAY: begin
          if (delay_left <= 1) step <= STEP_ISSUE;
          else delay_left <= delay_left - 1;
        end
        STEP_ISSUE: begin
          unique case (instructions[index].kind)
            INSTR_ALU: begin
              if (record + 1 == instructions[index].records) begin
                next_instruction();
                if (load_follows(index) && core_i.data_ready) step <= STEP_LOAD_WAIT;
              end else begin
                record <= record + 1;
              end
            end
            INSTR_STORE: begin
              if (core_i.data_ready) next_instruction();
            end
            default: begin
              if (core_i.data_ready) step <= STEP_LOAD_WAIT;
            end
          endcase
        end
        STEP_LOAD_WAIT: begin
          if (core_i.load_rsp.valid) begin
            load_value <= core_i.load_rsp.data ^ {63'b0, core_i.load_rsp.error};
            step       <= STEP_LOAD_RETIRE;
          end
        end
        STEP_LOAD_RETIRE: begin
          next_instruction();
          if (load_follows(index) && core_i.data_ready) step <= STEP_LOAD_WAIT;
        end
        default: ;
      endcase
    end
  end

  task automatic next_instruction();
    record <= 0;
    if (index + 1 < instructions.size()) begin
      index      <= index + 1;
      step       <= (instructions[index+1].delay == 0) ? STEP_ISSUE : STEP_DELAY;
      delay_left <= instructions[index+1].delay;
    end else begin
      index <= index + 1;
      step  <= STEP_DONE;
    end
  endtask

endmodule
