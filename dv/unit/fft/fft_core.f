+incdir+rtl
rtl/brk_ram_1r1w.v
rtl/brk_rom_twiddle.v
rtl/brk_fft_tag.v
rtl/brk_fft_bf.v
rtl/brk_fft_twiddle.v
rtl/brk_fft_sdf.v
