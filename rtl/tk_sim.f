// Simulation build: the full build plus the behavioural models of the
// memory macros and the bound checkers. Paths are relative to the
// repository root; tools run from there.
-f rtl/tk_top.f
// macro models (simulation only)
rtl/macros/tk_fakeram_model.sv
rtl/macros/ICGx1_ASAP7_75t_R.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x256.sv
// checkers
rtl/check/tk_llrbuf_check.sv
rtl/check/tk_rrec_check.sv
rtl/check/tk_fset_check.sv
rtl/check/tk_out_check.sv
rtl/check/tk_regs_check.sv
rtl/check/tk_regs_settings_check.sv
rtl/check/tk_sched_check.sv
rtl/check/tk_sched_dispatch_check.sv
rtl/check/tk_core_check.sv
rtl/check/tk_walk_check.sv
rtl/check/tk_llrpe_check.sv
rtl/check/tk_llrpe_node_check.sv
rtl/check/tk_psum_check.sv
rtl/check/tk_sort_check.sv
rtl/check/tk_crc_check.sv
rtl/check/tk_formal_mirror_check.sv
rtl/check/tk_cover.sv
