[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . skd_defines.vh skd_ram_1rw.v skd_dnl_fine.v skd_dnl_table.v skd_dnl_swap_formal.sv --top skd_dnl_swap_formal
prep -top skd_dnl_swap_formal

[files]
../../rtl/include/skd_defines.vh
../../rtl/include/skd_ram_macros.vh
../../rtl/common/skd_ram_1rw.v
../../rtl/dnl/skd_dnl_fine.v
../../rtl/dnl/skd_dnl_table.v
skd_dnl_swap_formal.sv
