// Full build, synthesis view: packages, tables, wrappers, core, units, in
// dependency order. No macro models and no checkers (see tk_sim.f).
// Paths are relative to the repository root; tools run from there.
// packages
rtl/pkg/tk_pkg.sv
rtl/pkg/tk_tables_pkg.sv
// wrappers
rtl/common/tk_rst_sync.sv
rtl/common/tk_ram_1r1w.sv
rtl/common/tk_ram_sp.sv
// core
// units
rtl/units/tk_llrbuf.sv
rtl/units/tk_rrec.sv
rtl/units/tk_fset_marks.sv
rtl/units/tk_fset_walk.sv
rtl/units/tk_fset.sv
rtl/units/tk_out_dup.sv
rtl/units/tk_out.sv
rtl/units/tk_regs.sv
