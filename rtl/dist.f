+incdir+rtl/include
rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_ram_sp.v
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
