+incdir+rtl/include
rtl/common/qn_bf16_mul.v
rtl/common/qn_fp_unpack.v
rtl/common/qn_fp_add.v
rtl/array/qn_pe.v
rtl/array/qn_array.v
