# Libraries of the two corners

# Read the cells and macros of WC and BC
# Setup and hold are judged at both, WC (SS cells) and BC (FF cells). The
# macros have one view, which serves both.
proc read_corner_libraries {lib_dir} {
  set cell_libs {
    asap7sc7p5t_AO_RVT_%s_nldm_211120.lib.gz
    asap7sc7p5t_INVBUF_RVT_%s_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_%s_nldm_211120.lib.gz
    asap7sc7p5t_SEQ_RVT_%s_nldm_220123.lib
    asap7sc7p5t_SIMPLE_RVT_%s_nldm_211120.lib.gz
  }
  set macro_libs {fakeram_256x128.lib fakeram7_256x256.lib fakeram_256x64.lib}
  define_corners WC BC
  foreach corner {WC BC} process {SS FF} {
    foreach pattern $cell_libs {
      read_liberty -corner $corner [file join $lib_dir [format $pattern $process]]
    }
    foreach lib $macro_libs {
      read_liberty -corner $corner [file join $lib_dir $lib]
    }
  }
}
