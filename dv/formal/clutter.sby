[tasks]
small
large

[options]
mode prove
depth 32

[engines]
smtbmc yices

[script]
small: read_slang -f rtl/brk_small.f -I . --top clutter_formal clutter_formal.sv
large: read_slang -f rtl/brk_large.f -I . --top clutter_formal clutter_formal.sv
prep -top clutter_formal
flatten
cutpoint w:u_clutter.head_param w:u_clutter.u_background.rd_data
opt_clean
memory_map
opt -fast

[files]
clutter_formal.sv
../../rtl
