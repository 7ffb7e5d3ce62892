[tasks]
release
list

[options]
mode bmc
release: depth 13
list: depth 16

[engines]
abc bmc3

[script]
release: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_sched_release.sv tk_sched_release_rules.sv tk_sched_release_props.sv --top tk_sched_release_props
release: prep -top tk_sched_release_props
list: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_sched_base.sv tk_sched_list.sv tk_sched_reject.sv tk_sched_release.sv tk_sched_release_rules.sv tk_sched_conserve_props.sv --top tk_sched_conserve_props
list: prep -top tk_sched_conserve_props

[files]
rtl/pkg/tk_pkg.sv
rtl/units/tk_sched_base.sv
rtl/units/tk_sched_list.sv
rtl/units/tk_sched_reject.sv
rtl/units/tk_sched_release.sv
formal/tk_sched_release_rules.sv
formal/tk_sched_conserve_props.sv
formal/tk_sched_release_props.sv
