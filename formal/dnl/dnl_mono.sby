[tasks]
range
order
multiply
written
cover

[options]
range: mode bmc
range: depth 24
order: mode bmc
order: depth 24
multiply: mode prove
multiply: depth 6
written: mode bmc
written: depth 24
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
range: read_slang -I . -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
order: read_slang -I . -D ORDER -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
multiply: read_slang -I . -D MULTIPLY -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
written: read_slang -I . -D WRITTEN -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
cover: read_slang -I . -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
prep -top skd_dnl_mono_formal
written: cutpoint w:u_build.m5_product_reg

[files]
../../rtl/include/skd_defines.vh
../../rtl/common/skd_fifo.v
../../rtl/dnl/skd_dnl_build.v
skd_dnl_mono_formal.sv
