// ============================================================================
// mln_gate_binds.sv : empty checker binds for the netlist testbench
// ============================================================================

// The netlist keeps none of the RTL modules that the checkers bind to, so the
// testbench gets these in place of the bind modules of dv/pair, dv/regs and
// dv/golden.

module mln_pair_binds;
endmodule

module mln_regs_binds;
endmodule

module mln_golden_file_binds;
endmodule
