[tasks]
small
large

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -f rtl/brk_small.f -I . --top feat_formal feat_formal.sv
large: read_slang -f rtl/brk_large.f -I . --top feat_formal feat_formal.sv
hierarchy -top feat_formal
blackbox brk_feat_stream brk_feat_moments brk_feat_history brk_divider brk_feat_code
cutpoint -blackbox
prep -top feat_formal
flatten
opt_clean
memory_map
opt -fast

[files]
feat_formal.sv
../../rtl
