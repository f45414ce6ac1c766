[tasks]
cover
bmc

[options]
cover: mode cover
cover: depth 110
bmc: mode bmc
bmc: depth 110

[engines]
smtbmc yices

[script]
read_slang -I . --top bf_formal bf_formal.sv brk_ram_1r1w.v brk_rom_steer.v brk_rom_corr.v brk_bf_queue.v brk_bf_coef.v brk_bf_mac.v brk_bf_state.v brk_bf.v
prep -top bf_formal
flatten
cutpoint w:u_bf.u_mac.out_sample w:u_bf.u_coef.coef
opt_clean
memory_map
opt -fast

[files]
bf_formal.sv
../../rtl/brk_ram_1r1w.v
../../rtl/brk_rom_steer.v
../../rtl/brk_rom_corr.v
../../rtl/brk_bf_queue.v
../../rtl/brk_bf_coef.v
../../rtl/brk_bf_mac.v
../../rtl/brk_bf_state.v
../../rtl/brk_bf.v
../../rtl/brk_widths.vh
../../rtl/brk_defs.vh
../../rtl/brk_params.vh
