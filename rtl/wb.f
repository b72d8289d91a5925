+incdir+rtl/include
rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_rr_arb.v
rtl/common/qn_ram_rf.v
rtl/common/qn_fp_add.v
rtl/common/qn_f32_to_bf16.v
rtl/wb/qn_wb_screen.v
rtl/wb/qn_wb_seq.v
rtl/wb/qn_wb_combine.v
rtl/wb/qn_wb_transpose.v
rtl/wb/qn_wb_pack.v
rtl/wb/qn_wb_wport.v
rtl/wb/qn_wb_vport.v
rtl/wb/qn_wb_b.v
rtl/wb/qn_wb.v
