[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
small: read_slang -G NUM_TX=1 -G SAMPLES_PER_RAMP=256 -G NUM_SLOTS=2 -I . --top regs_formal regs_formal.sv brk_regs.v
large: read_slang -G NUM_TX=2 -G SAMPLES_PER_RAMP=512 -G NUM_SLOTS=8 -I . --top regs_formal regs_formal.sv brk_regs.v
prep -top regs_formal

[files]
regs_formal.sv
../../rtl/brk_regs.v
../../rtl/brk_widths.vh
../../rtl/brk_defs.vh
../../rtl/brk_params.vh
