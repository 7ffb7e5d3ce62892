// Small formal build: packages, wrappers and the units under proof with
// their checkers. Paths are relative to the repository root; tools run
// from there.
// small sizes
+define+TK_LIST_MAX=4
+define+TK_CODE_MAX=32
// packages
rtl/pkg/tk_pkg.sv
rtl/pkg/tk_tables_pkg.sv
// wrappers
rtl/common/tk_rst_sync.sv
rtl/common/tk_ram_1r1w.sv
// units under proof
// checkers
