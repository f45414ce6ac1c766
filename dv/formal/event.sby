[tasks]
small
large

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -G NUM_TX=1 -G SAMPLES_PER_RAMP=256 -G NUM_SLOTS=2 -I . --top event_formal event_formal.sv brk_event_state.v brk_event.v brk_fifo.v brk_ram_1r1w.v
large: read_slang -G NUM_TX=2 -G SAMPLES_PER_RAMP=512 -G NUM_SLOTS=8 -I . --top event_formal event_formal.sv brk_event_state.v brk_event.v brk_fifo.v brk_ram_1r1w.v
prep -top event_formal

[files]
event_formal.sv
../../rtl/brk_event_state.v
../../rtl/brk_event.v
../../rtl/brk_fifo.v
../../rtl/brk_ram_1r1w.v
../../rtl/brk_widths.vh
../../rtl/brk_defs.vh
../../rtl/brk_params.vh
