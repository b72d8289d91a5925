+incdir+rtl/include
+incdir+rtl/upd
+incdir+rtl/vec
rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_fifo_rf.v
rtl/common/qn_rr_arb.v
rtl/common/qn_rst_sync.v
rtl/common/qn_ram_sp.v
rtl/common/qn_ram_rf.v
rtl/common/qn_bf16_mul.v
rtl/common/qn_fp_unpack.v
rtl/common/qn_fp_add.v
rtl/common/qn_fp_mul.v
rtl/common/qn_f32_to_bf16.v
rtl/top/qn_rst_ctrl.v
rtl/regs/qn_regs.v
rtl/cmd/qn_cmd_queue.v
rtl/cmd/qn_cmd_fetch.v
rtl/cmd/qn_cmd_shape.v
rtl/cmd/qn_cmd_decode.v
rtl/cmd/qn_cmd_sb.v
rtl/cmd/qn_cmd_dispatch.v
rtl/cmd/qn_cmd.v
rtl/dma/qn_dma_agen.v
rtl/dma/qn_dma_hazard.v
rtl/dma/qn_dma_retire.v
rtl/dma/qn_dma_rd.v
rtl/dma/qn_dma_wr.v
rtl/dma/qn_dma.v
rtl/spad/qn_spad_bank.v
rtl/spad/qn_spad.v
rtl/dist/qn_dist_conv.v
rtl/dist/qn_dist_rows.v
rtl/dist/qn_dist_ktrans.v
rtl/dist/qn_dist_pre.v
rtl/dist/qn_dist_preload.v
rtl/dist/qn_dist_issue.v
rtl/dist/qn_dist_conv_path.v
rtl/dist/qn_dist_wgrad_stream.v
rtl/dist/qn_dist_wgrad_feed.v
rtl/dist/qn_dist_wgrad_err.v
rtl/dist/qn_dist_wgrad_pre.v
rtl/dist/qn_dist_wgrad_issue.v
rtl/dist/qn_dist_wgrad_walk.v
rtl/dist/qn_dist_wgrad.v
rtl/dist/qn_dist_fc.v
rtl/dist/qn_dist_fc_slot.v
rtl/dist/qn_dist_fc_path.v
rtl/dist/qn_dist_read.v
rtl/dist/qn_dist.v
rtl/array/qn_pe.v
rtl/array/qn_array.v
rtl/wb/qn_wb_screen.v
rtl/wb/qn_wb_seq.v
rtl/wb/qn_wb_combine.v
rtl/wb/qn_wb_transpose.v
rtl/wb/qn_wb_pack.v
rtl/wb/qn_wb_wport.v
rtl/wb/qn_wb_vport.v
rtl/wb/qn_wb_b.v
rtl/wb/qn_wb.v
rtl/vec/qn_vseq_port.v
rtl/vec/qn_vseq.v
rtl/vec/qn_vec_lane.v
rtl/vec/qn_vec_sigmoid.v
rtl/vec/qn_vec_pool.v
rtl/vec/qn_vec_tree.v
rtl/vec/qn_vec_out.v
rtl/vec/qn_vec.v
rtl/upd/qn_upd_norm.v
rtl/upd/qn_upd_fpu.v
rtl/upd/qn_upd_pass_two.v
rtl/upd/qn_upd_pass.v
rtl/upd/qn_upd_persistent.v
rtl/upd/qn_upd_record.v
rtl/upd/qn_upd.v
rtl/top/qn_top.v
