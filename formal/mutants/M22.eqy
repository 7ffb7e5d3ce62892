[gold]
read_slang -D FORMAL --blackboxed-module tk_ram_sp --blackboxed-module fakeram_256x128 --blackboxed-module tk_fakeram_model rtl/pkg/tk_pkg.sv rtl/common/tk_ram_sp.sv rtl/macros/fakeram_256x128.sv rtl/macros/tk_fakeram_model.sv rtl/units/tk_llrbuf.sv --top tk_llrbuf
prep -top tk_llrbuf

[gate]
read_slang -D FORMAL --blackboxed-module tk_ram_sp --blackboxed-module fakeram_256x128 --blackboxed-module tk_fakeram_model rtl/pkg/tk_pkg.sv rtl/common/tk_ram_sp.sv rtl/macros/fakeram_256x128.sv rtl/macros/tk_fakeram_model.sv build/formal/mutants/M22/tk_llrbuf_mutant.sv --top tk_llrbuf_mutant
rename tk_llrbuf_mutant tk_llrbuf
prep -top tk_llrbuf

[strategy sat]
use sat
depth 5
