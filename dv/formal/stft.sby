[tasks]
small
large

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -f rtl/brk_small.f -I . --top stft_formal stft_formal.sv
large: read_slang -f rtl/brk_large.f -I . --top stft_formal stft_formal.sv
prep -top stft_formal
flatten
cutpoint w:u_stft.bin_valid w:u_stft.column_open
opt_clean
memory_map
opt -fast

[files]
stft_formal.sv
../../rtl
