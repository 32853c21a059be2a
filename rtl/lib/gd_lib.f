rtl/lib/gd_delay.v
rtl/lib/gd_fifo.v
rtl/lib/gd_ram_1r1w.v
rtl/lib/gd_ram_1r1w_block.v
rtl/lib/gd_ram_1rw.v
rtl/lib/gd_ram_1rw_tile.v
rtl/lib/gd_recip_seq.v
rtl/lib/gd_reset_stage.v
rtl/lib/gd_rsqrt.v
rtl/lib/gd_rsqrt_table.v
