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
rtl/core/tk_walk.sv
rtl/core/tk_llrpe_node.sv
rtl/core/tk_llrpe.sv
rtl/core/tk_psum.sv
rtl/core/tk_sort.sv
rtl/core/tk_crc_set.sv
rtl/core/tk_crc.sv
rtl/core/tk_core.sv
// checkers
