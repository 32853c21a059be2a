+incdir+rtl
-f rtl/lib/gd_lib.f
-f rtl/sim/models.f
-f dv/sva/gd_lib_sva.f
rtl/dma/gd_dma_burst.v
rtl/dma/gd_dma_rd.v
rtl/dma/gd_dma_table.v
rtl/dma/gd_dma_wr.v
rtl/dma/gd_dma_exp.v
rtl/dma/gd_dma.v
dv/sva/gd_dma_sva.sv
dv/unit/dma/tb_gd_dma.sv
