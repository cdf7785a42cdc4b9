`verilator_config

// The macro models stand in for PDK macros in simulation only and use
// four-state compares that synthesis never sees.
lint_off -file "rtl/macros/*"

// The last macro column of a RAM wrapper is wider than the word, and its
// upper read bits are left unread.
lint_off -rule UNUSEDSIGNAL -file "rtl/common/skd_ram_1r*.v" -match "*row_rdata*"
