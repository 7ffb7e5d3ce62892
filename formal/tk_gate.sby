[tasks]
rules
reach

[options]
rules: mode prove
reach: mode cover
reach: depth 16

[engines]
rules: abc pdr
reach: smtbmc yices

[script]
read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL --blackboxed-module tk_clock_gate tk_pkg.sv tk_tables_pkg.sv tk_ram_1r1w.sv tk_rst_sync.sv tk_clock_gate_view.sv tk_walk.sv tk_llrpe_node.sv tk_llrpe.sv tk_psum.sv tk_sort.sv tk_crc_set.sv tk_crc.sv tk_core.sv tk_gate_props.sv --top tk_gate_props
prep -top tk_gate_props
tcl tk_gate_enables.tcl tk_gate_props tk_clock_gate_view.sv
# Free the data passed between the units once the rules hold their enables
cutpoint -noscopeinfo w:u_core.llrpe_sort_alpha w:u_core.llrpe_core_node_hard w:u_core.llrpe_sort_node_pen0 w:u_core.llrpe_sort_node_pen1 w:u_core.llrpe_sort_rel_mag w:u_core.llrpe_sort_rel0_mag w:u_core.llrpe_sort_rel_pos w:u_core.llrpe_sort_rel0_pos w:u_core.psum_llrpe_beta w:u_core.sort_core_node_x
opt_clean
stat

[files]
rtl/pkg/tk_pkg.sv
rtl/pkg/tk_tables_pkg.sv
rtl/common/tk_ram_1r1w.sv
rtl/common/tk_rst_sync.sv
rtl/core/tk_walk.sv
rtl/core/tk_llrpe_node.sv
rtl/core/tk_llrpe.sv
rtl/core/tk_psum.sv
rtl/core/tk_sort.sv
rtl/core/tk_crc_set.sv
rtl/core/tk_crc.sv
rtl/core/tk_core.sv
formal/tk_clock_gate_view.sv
formal/tk_gate_enables.tcl
formal/tk_gate_props.sv
