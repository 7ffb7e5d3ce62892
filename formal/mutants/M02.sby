[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D TK_LIST_MAX=4 -D TK_CODE_MAX=32 -D FORMAL tk_pkg.sv tk_walk.sv tk_walk_mutant.sv tk_walk_miter.sv --top tk_walk_miter
prep -top tk_walk_miter

[files]
rtl/pkg/tk_pkg.sv
rtl/core/tk_walk.sv
build/formal/mutants/M02/tk_walk_mutant.sv
formal/mutants/tk_walk_miter.sv
