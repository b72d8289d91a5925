dv/sva/qn_array_chk.sv
dv/sva/qn_cmd_chk.sv
dv/sva/qn_cmd_dispatch_chk.sv
dv/sva/qn_cmd_fetch_chk.sv
dv/sva/qn_cmd_sb_chk.sv
dv/sva/qn_cmd_sb_formal_chk.sv
dv/sva/qn_dist_chk.sv
dv/sva/qn_dist_ktrans_chk.sv
dv/sva/qn_dma_chk.sv
dv/sva/qn_ring_read_track.sv
dv/sva/qn_dma_rd_chk.sv
dv/sva/qn_dma_rd_formal_chk.sv
dv/sva/qn_dma_wr_chk.sv
dv/sva/qn_fifo_chk.sv
dv/sva/qn_fifo_rf_chk.sv
dv/sva/qn_pe_chk.sv
dv/sva/qn_regs_chk.sv
dv/sva/qn_rr_arb_chk.sv
dv/sva/qn_spad_chk.sv
dv/sva/qn_upd_formal_chk.sv
dv/sva/qn_upd_chk.sv
dv/sva/qn_upd_commit_chk.sv
dv/sva/qn_vec_chk.sv
dv/sva/qn_vec_out_chk.sv
dv/sva/qn_vseq_chk.sv
dv/sva/qn_vseq_port_chk.sv
dv/sva/qn_wb_b_chk.sv
dv/sva/qn_wb_chk.sv
dv/sva/qn_wb_transpose_chk.sv
dv/sva/qn_top_chk.sv
dv/sva/qn_cover_chk.sv
