rtl/pkg/chw_pkg.sv
rtl/common/chw_fifo.sv
rtl/common/chw_skid.sv
rtl/dma/chw_dma_pkg.sv
rtl/dma/chw_dma_burst.sv
rtl/dma/chw_dma_rd.sv
rtl/dma/chw_dma_wr.sv
rtl/dma/chw_dma_funnel.sv
rtl/dma/chw_dma_lanes.sv
rtl/dma/chw_dma.sv
dv/unit/dma/tb_axi_mem.sv
dv/unit/dma/tb.sv
