[tasks]
small
large

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -G NUM_TX=1 -G SAMPLES_PER_RAMP=256 -G NUM_SLOTS=2 -I . --top ingest_formal ingest_formal.sv brk_ingest_hop_incr.v brk_ingest_desc.v brk_ingest_readout.v brk_rom_window.v
large: read_slang -G NUM_TX=2 -G SAMPLES_PER_RAMP=512 -G NUM_SLOTS=8 -I . --top ingest_formal ingest_formal.sv brk_ingest_hop_incr.v brk_ingest_desc.v brk_ingest_readout.v brk_rom_window.v
prep -top ingest_formal
flatten
memory_map
opt -fast

[files]
ingest_formal.sv
../../rtl/brk_ingest_hop_incr.v
../../rtl/brk_ingest_desc.v
../../rtl/brk_ingest_readout.v
../../rtl/brk_rom_window.v
../../rtl/brk_widths.vh
../../rtl/brk_defs.vh
../../rtl/brk_params.vh
