[tasks]
flops3
flops4
ram

[options]
mode prove
flops3: depth 3
flops4: depth 3
ram: depth 3

[engines]
smtbmc yices

[script]
flops3: read_slang -G DEPTH=3 -G WIDTH=4 --top fifo_formal fifo_formal.sv brk_fifo.v brk_ram_1r1w.v
flops4: read_slang -G DEPTH=4 -G WIDTH=4 --top fifo_formal fifo_formal.sv brk_fifo.v brk_ram_1r1w.v
ram: read_slang -G DEPTH=8 -G WIDTH=513 --top fifo_formal fifo_formal.sv brk_fifo.v brk_ram_1r1w.v
prep -top fifo_formal
flatten
memory_map
opt -fast

[files]
fifo_formal.sv
../../rtl/brk_fifo.v
../../rtl/brk_ram_1r1w.v
