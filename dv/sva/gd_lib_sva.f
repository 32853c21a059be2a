+incdir+rtl
dv/sva/gd_fifo_sva.sv
dv/sva/gd_recip_seq_sva.sv
dv/sva/gd_ram_start.sv
dv/sva/gd_ram_1r1w_sva.sv
dv/sva/gd_ram_1rw_sva.sv
dv/sva/gd_lib_bind.sv
