+incdir+rtl/include
+incdir+rtl/upd
rtl/common/qn_fifo_ptr.v
rtl/common/qn_fifo.v
rtl/common/qn_fp_unpack.v
rtl/common/qn_fp_add.v
rtl/common/qn_fp_mul.v
rtl/common/qn_f32_to_bf16.v
rtl/upd/qn_upd_norm.v
rtl/upd/qn_upd_fpu.v
rtl/upd/qn_upd_pass_two.v
rtl/upd/qn_upd_pass.v
rtl/upd/qn_upd_persistent.v
rtl/upd/qn_upd_record.v
rtl/upd/qn_upd.v
