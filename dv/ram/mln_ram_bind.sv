// ============================================================================
// mln_ram_bind.sv : binds the RAM checker into both wrappers
// ============================================================================

bind mln_ram_sp mln_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk_i       (clk_i),
    .read_i      (req_i && !we_i),
    .write_i     (req_i && we_i),
    .read_addr_i (addr_i),
    .write_addr_i(addr_i),
    .rdata_i     (rdata_o)
);

bind mln_rf_1r1w mln_ram_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_checker (
    .clk_i       (clk_i),
    .read_i      (re_i),
    .write_i     (we_i),
    .read_addr_i (raddr_i),
    .write_addr_i(waddr_i),
    .rdata_i     (rdata_o)
);
