[tasks]
prove
release
full
reach

[options]
prove: mode prove
prove: timeout 900
release: mode prove
release: depth 3
release: timeout 600
full: mode bmc
full: depth 16
full: timeout 900
reach: mode bmc
reach: depth 40
reach: expect fail
reach: aigsmt none
reach: timeout 600

[engines]
prove: abc pdr
release: smtbmc yices
full: abc bmc3
reach: abc bmc3

[script]
prove: read_slang -I rtl/include --top qn_dma_rd_formal qn_dma_rd_formal.sv qn_dma_rd.v qn_dma_retire.v qn_dma_agen.v qn_fifo_ptr.v qn_fifo.v qn_fifo_rf.v qn_ram_sp.v qn_ram_rf.v qn_f32_to_bf16.v
release: read_slang -D QN_FORMAL_RELEASE -I rtl/include --top qn_dma_rd_formal qn_dma_rd_formal.sv qn_dma_rd.v qn_dma_retire.v qn_dma_agen.v qn_fifo_ptr.v qn_fifo.v qn_fifo_rf.v qn_ram_sp.v qn_ram_rf.v qn_f32_to_bf16.v
full: read_slang -D QN_FORMAL_FULL -I rtl/include --top qn_dma_rd_formal qn_dma_rd_formal.sv qn_dma_rd.v qn_dma_retire.v qn_dma_agen.v qn_fifo_ptr.v qn_fifo.v qn_fifo_rf.v qn_ram_sp.v qn_ram_rf.v qn_f32_to_bf16.v
reach: read_slang -D QN_FORMAL_REACH -I rtl/include --top qn_dma_rd_formal qn_dma_rd_formal.sv qn_dma_rd.v qn_dma_retire.v qn_dma_agen.v qn_fifo_ptr.v qn_fifo.v qn_fifo_rf.v qn_ram_sp.v qn_ram_rf.v qn_f32_to_bf16.v
prep -top qn_dma_rd_formal
flatten
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
qn_dma_rd_formal.sv
../../rtl/dma/qn_dma_rd.v
../../rtl/dma/qn_dma_retire.v
../../rtl/dma/qn_dma_agen.v
../../rtl/common/qn_fifo_ptr.v
../../rtl/common/qn_fifo.v
../../rtl/common/qn_ram_sp.v
../../rtl/common/qn_fifo_rf.v
../../rtl/common/qn_ram_rf.v
stub/qn_f32_to_bf16.v
rtl/include/qn_params.vh ../../rtl/include/qn_params.vh
rtl/include/qn_isa.vh ../../rtl/include/qn_isa.vh
