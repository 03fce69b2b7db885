`verilator_config

// Macro stand-ins have ports and no body, so every input is unused and every
// output is undriven, and the three macros share one file.
lint_off -rule UNUSEDSIGNAL -file "*lint/asap7_stubs.v"
lint_off -rule UNDRIVEN -file "*lint/asap7_stubs.v"
lint_off -rule DECLFILENAME -file "*lint/asap7_stubs.v"

// A RAM narrower than its macro columns leaves the padding bits of the
// selected macro word unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/asap7/bsk_ram_*.v" -match "*'selected_word'*"
