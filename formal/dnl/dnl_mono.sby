[tasks]
range
monotonic
cover

[options]
range: mode bmc
range: depth 24
monotonic: mode bmc
monotonic: depth 24
monotonic: timeout 1200
cover: mode cover
cover: depth 24

[engines]
range: smtbmc bitwuzla
monotonic: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
range: read_slang -I . -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
monotonic: read_slang -I . -D MONOTONIC -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
cover: read_slang -I . -G CODE_W=2 skd_defines.vh skd_fifo.v skd_dnl_build.v skd_dnl_mono_formal.sv --top skd_dnl_mono_formal
prep -top skd_dnl_mono_formal

[files]
../../rtl/include/skd_defines.vh
../../rtl/common/skd_fifo.v
../../rtl/dnl/skd_dnl_build.v
skd_dnl_mono_formal.sv
