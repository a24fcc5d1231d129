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
