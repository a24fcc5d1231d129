`verilator_config
// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================

// The package holds constants for every unit and for software; not all are used in each build
lint_off -rule UNUSEDPARAM -file "*/mln_pkg.sv"

// The encoder uses only the check masks, the decoder only the column table
lint_off -rule UNUSEDPARAM -file "*/mln_secded_pkg.sv"

// Address helpers of the package; each unit uses only some of them
lint_off -rule UNUSEDSIGNAL -file "*/mln_pkg.sv"

// The configuration bundle carries every unit's fields; each unit reads its own
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'cfg_i'*"

// Fill slots count beats, so the R last flag is not needed by the cache
lint_off -rule UNUSEDSIGNAL -file "*/mln_icache.sv" -match "*'axi_icache_rd_rsp_i'*"
