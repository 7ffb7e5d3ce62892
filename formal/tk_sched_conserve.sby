[tasks]
release
list
dispatch

[options]
release: mode bmc
list: mode bmc
dispatch: mode bmc
release: depth 6
list: depth 11
dispatch: depth 20

[engines]
release: abc bmc3
list: abc bmc3
dispatch: abc bmc3

[script]
release: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_sched_release.sv tk_sched_release_rules.sv tk_sched_release_props.sv --top tk_sched_release_props
release: prep -top tk_sched_release_props
list: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_sched_base.sv tk_sched_list.sv tk_sched_reject.sv tk_sched_release.sv tk_sched_release_rules.sv tk_sched_conserve_props.sv --top tk_sched_conserve_props
list: prep -top tk_sched_conserve_props
dispatch: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL --blackboxed-module tk_sched_expand --blackboxed-module tk_sched_plan --blackboxed-module tk_ram_sp --blackboxed-module fakeram_256x64 --blackboxed-module tk_fakeram_model tk_pkg.sv tk_ram_sp.sv fakeram_256x64.sv tk_fakeram_model.sv tk_sched_base.sv tk_sched_list.sv tk_sched_reject.sv tk_sched_expand.sv tk_sched_plan.sv tk_sched_dispatch.sv tk_sched_release.sv tk_sched.sv tk_sched_release_rules.sv tk_sched_dispatch_props.sv --top tk_sched
dispatch: hierarchy -top tk_sched
dispatch: cutpoint -blackbox
dispatch: prep -top tk_sched
dispatch: chformal -assert -remove a:src=*tk_sched_release_rules.sv*

[files]
rtl/pkg/tk_pkg.sv
rtl/common/tk_ram_sp.sv
rtl/macros/fakeram_256x64.sv
rtl/macros/tk_fakeram_model.sv
rtl/units/tk_sched_base.sv
rtl/units/tk_sched_list.sv
rtl/units/tk_sched_reject.sv
rtl/units/tk_sched_expand.sv
rtl/units/tk_sched_plan.sv
rtl/units/tk_sched_dispatch.sv
rtl/units/tk_sched_release.sv
rtl/units/tk_sched.sv
formal/tk_sched_release_rules.sv
formal/tk_sched_conserve_props.sv
formal/tk_sched_release_props.sv
formal/tk_sched_dispatch_props.sv
