`verilator_config
// Lint waivers of the project. Every waiver states its reason; nothing else
// waives a lint message (no lint_off comments in the sources).

// Reason: the packages in rtl/pkg hold the constants and tables of every
// unit; a build of one unit uses only some of them, so unused package
// parameters are expected there (and only there).
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"

// Reason: the reset synchronizer's last stage is the asynchronous reset of
// the rest of the design while it is itself clocked from the stage before
// it; that double use is the purpose of the cell.
lint_off -rule SYNCASYNCNET -file "*rtl/common/tk_rst_sync.sv"

// Reason: these simulation-only checkers start one flag from a declared value
// so that runs from a random initial state skip the first clock edge, before
// which the reset cannot have reached every register.
lint_off -rule PROCASSINIT -file "*rtl/check/tk_regs_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_llrpe_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_llrpe_node_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_psum_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_sort_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_crc_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_formal_mirror_check.sv"
lint_off -rule PROCASSINIT -file "*rtl/check/tk_walk_check.sv"
