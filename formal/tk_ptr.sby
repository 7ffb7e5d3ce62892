[tasks]
llr_ptr
sum_ptr
llr_view
sum_view

[options]
llr_ptr: mode prove
sum_ptr: mode prove
llr_view: mode bmc
sum_view: mode bmc
llr_view: depth 20
sum_view: depth 60

[engines]
llr_ptr: abc pdr
sum_ptr: abc pdr
llr_view: abc bmc3
sum_view: abc bmc3

[script]
llr_ptr: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL -D TK_PTR_LLR_ONLY -D TK_PTR_PTR_ONLY tk_pkg.sv tk_clock_gate_view.sv tk_llrpe_node.sv tk_llrpe.sv tk_psum.sv tk_ptr_props.sv --top tk_ptr_props
sum_ptr: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL -D TK_PTR_SUM_ONLY -D TK_PTR_PTR_ONLY tk_pkg.sv tk_clock_gate_view.sv tk_llrpe_node.sv tk_llrpe.sv tk_psum.sv tk_ptr_props.sv --top tk_ptr_props
llr_view: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL -D TK_PTR_LLR_ONLY -D TK_PTR_VIEW_ONLY tk_pkg.sv tk_clock_gate_view.sv tk_llrpe_node.sv tk_llrpe.sv tk_psum.sv tk_ptr_props.sv --top tk_ptr_props
sum_view: read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL -D TK_PTR_SUM_ONLY -D TK_PTR_VIEW_ONLY tk_pkg.sv tk_clock_gate_view.sv tk_llrpe_node.sv tk_llrpe.sv tk_psum.sv tk_ptr_props.sv --top tk_ptr_props
prep -top tk_ptr_props
llr_view: cutpoint w:u_llrpe.pe_out

[files]
rtl/pkg/tk_pkg.sv
formal/tk_clock_gate_view.sv
rtl/core/tk_llrpe_node.sv
rtl/core/tk_llrpe.sv
rtl/core/tk_psum.sv
formal/tk_ptr_props.sv
