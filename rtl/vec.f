+incdir+rtl/include
+incdir+rtl/vec
rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_fifo_rf.v
rtl/common/qn_ram_rf.v
rtl/common/qn_fp_unpack.v
rtl/common/qn_fp_add.v
rtl/common/qn_fp_mul.v
rtl/common/qn_f32_to_bf16.v
rtl/vec/qn_vseq_port.v
rtl/vec/qn_vseq.v
rtl/vec/qn_vec_lane.v
rtl/vec/qn_vec_sigmoid.v
rtl/vec/qn_vec_pool.v
rtl/vec/qn_vec_tree.v
rtl/vec/qn_vec_out.v
rtl/vec/qn_vec.v
