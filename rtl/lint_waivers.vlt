`verilator_config
// The shared includes define constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*rtl/brk_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/brk_params.vh"
// RAM wrappers with BRK_MACROS: address, data and read lines are padded to whole macros
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'data_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'line_out'*"
