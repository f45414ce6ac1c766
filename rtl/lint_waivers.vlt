`verilator_config
// The shared includes define constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*rtl/brk_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/brk_params.vh"
// RAM wrappers with BRK_MACROS: address, data and read lines are padded to whole macros
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*_wide'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'data_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ram_1*.v" -match "*'line_out'*"

// The windowed sample lies in 16 bits by the ingest arithmetic, so the two
// upper bits of the rounded product are sign copies and are dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/brk_ingest_readout.v" -match "*rounded_*"
