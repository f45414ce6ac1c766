[tasks]
beats256
beats512

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
beats256: read_slang -G DEPTH_BEATS=256 --top stream_formal stream_formal.sv brk_feat_stream.v brk_ram_1r1w.v
beats512: read_slang -G DEPTH_BEATS=512 --top stream_formal stream_formal.sv brk_feat_stream.v brk_ram_1r1w.v
prep -top stream_formal
flatten
cutpoint w:u_stream.rd_data
opt_clean
memory_map
opt -fast

[files]
stream_formal.sv
../../rtl/brk_feat_stream.v
../../rtl/brk_widths.vh
../../rtl/brk_ram_1r1w.v
