// Full build, synthesis view: packages, tables, wrappers, core, units, in
// dependency order. No macro models and no checkers (see tk_sim.f).
// Paths are relative to the repository root; tools run from there.
// packages
rtl/pkg/tk_pkg.sv
rtl/pkg/tk_tables_pkg.sv
// wrappers
rtl/common/tk_rst_sync.sv
rtl/common/tk_clock_gate.sv
rtl/common/tk_ram_1r1w.sv
rtl/common/tk_ram_sp.sv
// core
rtl/core/tk_walk.sv
rtl/core/tk_llrpe_node.sv
rtl/core/tk_llrpe.sv
rtl/core/tk_psum.sv
rtl/core/tk_sort.sv
rtl/core/tk_crc_set.sv
rtl/core/tk_crc.sv
rtl/core/tk_core.sv
// units
rtl/units/tk_llrbuf.sv
rtl/units/tk_rrec.sv
rtl/units/tk_fset_marks.sv
rtl/units/tk_fset_nodes.sv
rtl/units/tk_fset_walk.sv
rtl/units/tk_fset.sv
rtl/units/tk_out_dup.sv
rtl/units/tk_out_stream.sv
rtl/units/tk_out.sv
rtl/units/tk_regs_settings.sv
rtl/units/tk_regs.sv
rtl/units/tk_sched_base.sv
rtl/units/tk_sched_list.sv
rtl/units/tk_sched_expand.sv
rtl/units/tk_sched_plan.sv
rtl/units/tk_sched_dispatch.sv
rtl/units/tk_sched_reject.sv
rtl/units/tk_sched_release.sv
rtl/units/tk_sched.sv
rtl/units/tk_subsys.sv
rtl/units/tk_top.sv
