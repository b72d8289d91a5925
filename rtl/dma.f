rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_fifo_rf.v
rtl/common/qn_ram_sp.v
rtl/common/qn_ram_rf.v
rtl/common/qn_f32_to_bf16.v
rtl/dma/qn_dma_agen.v
rtl/dma/qn_dma_hazard.v
rtl/dma/qn_dma_retire.v
rtl/dma/qn_dma_rd.v
rtl/dma/qn_dma_wr.v
rtl/dma/qn_dma.v
