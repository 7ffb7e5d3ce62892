[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL tk_pkg.sv tk_tables_pkg.sv tk_fset_marks.sv tk_fset_walk.sv tk_fset_nodes.sv tk_fset_marks_mutant.sv tk_fset_walk_mutant.sv tk_fset_walk_miter.sv --top tk_fset_walk_miter
prep -top tk_fset_walk_miter

[files]
rtl/pkg/tk_pkg.sv
rtl/pkg/tk_tables_pkg.sv
rtl/units/tk_fset_marks.sv
rtl/units/tk_fset_walk.sv
rtl/units/tk_fset_nodes.sv
build/formal/mutants/M14/tk_fset_marks_mutant.sv
build/formal/mutants/M14/tk_fset_walk_mutant.sv
formal/mutants/tk_fset_walk_miter.sv
