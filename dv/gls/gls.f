dv/gls/brk_rsp_known.sv
dv/gls/brk_rsp_gls.sv
dv/tb/brk_rsp_sva.sv
dv/tb/tb_rsp.sv
