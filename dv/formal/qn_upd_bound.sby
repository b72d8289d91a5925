[tasks]
one
two
reach
full

[options]
mode bmc
aigsmt none
one: depth 256
two: depth 311
reach: depth 256
reach: expect fail
full: depth 358
timeout 3600

[engines]
abc bmc3

[script]
one: read_slang -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
two: read_slang -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
reach: read_slang -D QN_FORMAL_BOUND_REACH -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
full: read_slang -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
prep -top qn_upd_bound_formal
flatten
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
qn_upd_bound_formal.sv
../../rtl/upd/qn_upd.v
../../rtl/upd/qn_upd_record.v
../../rtl/upd/qn_upd_persistent.v
../../rtl/upd/qn_upd_pass_two.v
../../rtl/upd/qn_upd_fpu.v
../../rtl/upd/qn_upd_pass.v
../../rtl/upd/qn_upd_norm.v
../../rtl/common/qn_fifo_ptr.v
../../rtl/common/qn_fifo.v
stub/qn_fp_add.v
stub/qn_fp_mul.v
stub/qn_f32_to_bf16.v
rtl/include/qn_params.vh ../../rtl/include/qn_params.vh
rtl/include/qn_isa.vh ../../rtl/include/qn_isa.vh
rtl/include/qn_causes.vh ../../rtl/include/qn_causes.vh
rtl/include/qn_regmap.vh ../../rtl/include/qn_regmap.vh
rtl/upd/qn_upd_seed_table.vh ../../rtl/upd/qn_upd_seed_table.vh
