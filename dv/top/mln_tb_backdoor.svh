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
  always @(golden_flip_request) begin
    while (golden_flips.size() > 0) begin
      tb_golden_flip_t flip;
      flip = golden_flips[0];
      case ({
        flip.pair[1:0], flip.delta
      })
        3'd0: u_dut.g_pair[0].u_pair.g_golden.u_golden_file.backdoor_flip(flip.target, flip.position);
        3'd1: u_dut.g_pair[0].u_pair.g_golden.u_golden_file.backdoor_flip_delta(flip.position);
        3'd2: u_dut.g_pair[1].u_pair.g_golden.u_golden_file.backdoor_flip(flip.target, flip.position);
        3'd3: u_dut.g_pair[1].u_pair.g_golden.u_golden_file.backdoor_flip_delta(flip.position);
        3'd4: u_dut.g_pair[2].u_pair.g_golden.u_golden_file.backdoor_flip(flip.target, flip.position);
        3'd5: u_dut.g_pair[2].u_pair.g_golden.u_golden_file.backdoor_flip_delta(flip.position);
        3'd6: u_dut.g_pair[3].u_pair.g_golden.u_golden_file.backdoor_flip(flip.target, flip.position);
        default: u_dut.g_pair[3].u_pair.g_golden.u_golden_file.backdoor_flip_delta(flip.position);
      endcase
      void'(golden_flips.pop_front());
    end
  end
end
`endif
