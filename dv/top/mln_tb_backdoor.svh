// ============================================================================
// mln_tb_backdoor.svh : hierarchical access into the design
// ============================================================================

// Every reference into u_dut sits in this file. Data rows are {set, half}
// (256 x 288 bits), tag entries are {parity, tag} (128 x 28 bits).

task automatic backdoor_flip_data(input int pair, input int way, input int row,
                                  input int bit_index);
`ifdef MLN_TB_NO_BACKDOOR
  fail("backdoor_flip_data: testbench built without the backdoor");
`else
  case ({
    pair[1:0], way[1:0]
  })
    4'd0: u_dut.g_pair[0].u_pair.u_icache.g_way[0].u_data_ram.backdoor_flip(row, bit_index);
    4'd1: u_dut.g_pair[0].u_pair.u_icache.g_way[1].u_data_ram.backdoor_flip(row, bit_index);
    4'd2: u_dut.g_pair[0].u_pair.u_icache.g_way[2].u_data_ram.backdoor_flip(row, bit_index);
    4'd3: u_dut.g_pair[0].u_pair.u_icache.g_way[3].u_data_ram.backdoor_flip(row, bit_index);
    4'd4: u_dut.g_pair[1].u_pair.u_icache.g_way[0].u_data_ram.backdoor_flip(row, bit_index);
    4'd5: u_dut.g_pair[1].u_pair.u_icache.g_way[1].u_data_ram.backdoor_flip(row, bit_index);
    4'd6: u_dut.g_pair[1].u_pair.u_icache.g_way[2].u_data_ram.backdoor_flip(row, bit_index);
    4'd7: u_dut.g_pair[1].u_pair.u_icache.g_way[3].u_data_ram.backdoor_flip(row, bit_index);
    4'd8: u_dut.g_pair[2].u_pair.u_icache.g_way[0].u_data_ram.backdoor_flip(row, bit_index);
    4'd9: u_dut.g_pair[2].u_pair.u_icache.g_way[1].u_data_ram.backdoor_flip(row, bit_index);
    4'd10: u_dut.g_pair[2].u_pair.u_icache.g_way[2].u_data_ram.backdoor_flip(row, bit_index);
    4'd11: u_dut.g_pair[2].u_pair.u_icache.g_way[3].u_data_ram.backdoor_flip(row, bit_index);
    4'd12: u_dut.g_pair[3].u_pair.u_icache.g_way[0].u_data_ram.backdoor_flip(row, bit_index);
    4'd13: u_dut.g_pair[3].u_pair.u_icache.g_way[1].u_data_ram.backdoor_flip(row, bit_index);
    4'd14: u_dut.g_pair[3].u_pair.u_icache.g_way[2].u_data_ram.backdoor_flip(row, bit_index);
    4'd15: u_dut.g_pair[3].u_pair.u_icache.g_way[3].u_data_ram.backdoor_flip(row, bit_index);
    default: ;
  endcase
`endif
endtask

task automatic backdoor_flip_tag(input int pair, input int way, input int set, input int bit_index);
`ifdef MLN_TB_NO_BACKDOOR
  fail("backdoor_flip_tag: testbench built without the backdoor");
`else
  case ({
    pair[1:0], way[1:0]
  })
    4'd0: u_dut.g_pair[0].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
    4'd1: u_dut.g_pair[0].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
    4'd2: u_dut.g_pair[0].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
    4'd3: u_dut.g_pair[0].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
    4'd4: u_dut.g_pair[1].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
    4'd5: u_dut.g_pair[1].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
    4'd6: u_dut.g_pair[1].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
    4'd7: u_dut.g_pair[1].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
    4'd8: u_dut.g_pair[2].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
    4'd9: u_dut.g_pair[2].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
    4'd10: u_dut.g_pair[2].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
    4'd11: u_dut.g_pair[2].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
    4'd12: u_dut.g_pair[3].u_pair.u_icache.g_way[0].u_tag_ram.backdoor_flip(set, bit_index);
    4'd13: u_dut.g_pair[3].u_pair.u_icache.g_way[1].u_tag_ram.backdoor_flip(set, bit_index);
    4'd14: u_dut.g_pair[3].u_pair.u_icache.g_way[2].u_tag_ram.backdoor_flip(set, bit_index);
    4'd15: u_dut.g_pair[3].u_pair.u_icache.g_way[3].u_tag_ram.backdoor_flip(set, bit_index);
    default: ;
  endcase
`endif
endtask

// ============================================================================
// Golden file
// ============================================================================

// The golden file exists only in the rollback build, so its instance paths
// sit in a generate branch. The tasks queue a flip and wait for the branch to
// make it in the same time step.
typedef struct {
  int unsigned pair;
  int unsigned target;
  int unsigned position;
  bit          delta;
} tb_golden_flip_t;

tb_golden_flip_t golden_flips[$];
event            golden_flip_request;

// Bit 0 to 71 of the codeword of restore target 0 to 80 (80 is the retire
// count's base word)
task automatic backdoor_golden_flip(input int pair, input int target, input int position);
  if (!ROLLBACK_EN) begin
    fail("backdoor_golden_flip: no golden file in this build");
    return;
  end
  golden_flips.push_back('{pair: pair, target: target, position: position, delta: 1'b0});
  ->golden_flip_request;
  wait (golden_flips.size() == 0);
endtask

// A bit of the retire count's small coded delta
task automatic backdoor_golden_flip_delta(input int pair, input int position);
  if (!ROLLBACK_EN) begin
    fail("backdoor_golden_flip_delta: no golden file in this build");
    return;
  end
  golden_flips.push_back('{pair: pair, target: 0, position: position, delta: 1'b1});
  ->golden_flip_request;
  wait (golden_flips.size() == 0);
endtask

`ifndef MLN_TB_NO_BACKDOOR
if (ROLLBACK_EN) begin : g_golden_backdoor

  // A flop word is forced to its flipped value at a falling edge and released
  // at once. It keeps that value until its next write, and a write at the
  // following rising edge is not lost. Register file rows use the backdoor of
  // the array model.
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_flip
    logic [ECC_CODE_W-1:0] code;
    logic [           7:0] delta_code;

    task automatic flip_word(input int target, input int position);
      if (target < 0 || target >= int'(GOLDEN_WORDS) || position < 0 || position >= int'(ECC_CODE_W)) begin
        fail($sformatf("backdoor_golden_flip(%0d, %0d) outside %0d words of %0d bits", target, position,
                       GOLDEN_WORDS, ECC_CODE_W));
      end else if (target == int'(RESTORE_PC)) begin
        code           = u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.pc_code_q;
        code[position] = ~code[position];
        force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.pc_code_q = code;
        release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.pc_code_q;
      end else if (target < int'(RESTORE_CSR_BASE)) begin
        u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_rf.backdoor_flip(target, position);
      end else if (target < int'(RESTORE_COUNT)) begin
        code           = u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[target-int'(RESTORE_CSR_BASE)];
        code[position] = ~code[position];
        flip_csr(target - int'(RESTORE_CSR_BASE));
      end else begin
        code           = u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.base_code_q;
        code[position] = ~code[position];
        force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.base_code_q = code;
        release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.base_code_q;
      end
    endtask

    // Forces take a constant index
    task automatic flip_csr(input int slot);
      case (slot)
        0: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[0] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[0];
        end
        1: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[1] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[1];
        end
        2: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[2] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[2];
        end
        3: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[3] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[3];
        end
        4: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[4] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[4];
        end
        5: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[5] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[5];
        end
        6: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[6] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[6];
        end
        7: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[7] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[7];
        end
        8: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[8] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[8];
        end
        9: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[9] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[9];
        end
        10: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[10] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[10];
        end
        11: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[11] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[11];
        end
        12: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[12] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[12];
        end
        13: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[13] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[13];
        end
        14: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[14] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[14];
        end
        default: begin
          force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[15] = code;
          release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.csr_code_q[15];
        end
      endcase
    endtask

    task automatic flip_delta(input int position);
      if (position < 0 || position >= $bits(delta_code)) begin
        fail($sformatf("backdoor_golden_flip_delta(%0d) outside %0d bits", position, $bits(delta_code)));
      end else begin
        delta_code           = u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.delta_code_q;
        delta_code[position] = ~delta_code[position];
        force u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.delta_code_q = delta_code;
        release u_dut.g_pair[pair].u_pair.g_golden.u_golden_file.u_count.delta_code_q;
      end
    endtask
  end

  // A flip waits for the next falling clock edge. At a rising edge it would
  // race the write of a count word at that edge and could be lost.
  always @(golden_flip_request) begin
    while (golden_flips.size() > 0) begin
      tb_golden_flip_t flip;
      flip = golden_flips[0];
      @(negedge clk);
      case ({
        flip.pair[1:0], flip.delta
      })
        3'd0: g_flip[0].flip_word(flip.target, flip.position);
        3'd1: g_flip[0].flip_delta(flip.position);
        3'd2: g_flip[1].flip_word(flip.target, flip.position);
        3'd3: g_flip[1].flip_delta(flip.position);
        3'd4: g_flip[2].flip_word(flip.target, flip.position);
        3'd5: g_flip[2].flip_delta(flip.position);
        3'd6: g_flip[3].flip_word(flip.target, flip.position);
        default: g_flip[3].flip_delta(flip.position);
      endcase
      void'(golden_flips.pop_front());
    end
  end
end
`endif

// ============================================================================
// APB hold checks
// ============================================================================

// The register block asserts that the requester holds PADDR, PWRITE, PSTRB
// and PWDATA through the access phase. A test that breaks that rule on
// purpose turns these two assertions off, and every other check stays on.
task automatic backdoor_apb_hold_checks(bit on);
`ifndef MLN_TB_NO_BACKDOOR
  if (on) begin
    $asserton(0, u_dut.u_fault_unit.u_apb_regs.u_checker.a_access_stable);
    $asserton(0, u_dut.u_fault_unit.u_apb_regs.u_checker.a_write_data_stable);
  end else begin
    $assertoff(0, u_dut.u_fault_unit.u_apb_regs.u_checker.a_access_stable);
    $assertoff(0, u_dut.u_fault_unit.u_apb_regs.u_checker.a_write_data_stable);
  end
`endif
endtask
