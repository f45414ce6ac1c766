`verilator_config
// The shared includes define constants that each module uses only in part
lint_off -rule UNUSEDPARAM -file "*rtl/brk_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/brk_params.vh"
