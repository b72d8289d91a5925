[tasks]
one
two
reach
full
enter_one
enter_two
norm_one induction
norm_two induction
norm_reach
pass_two_one
pass_two_first
pass_two_last
pass_two_short

[options]
~induction: mode bmc
~induction: aigsmt none
induction: mode prove
induction: depth 2
enter_one: depth 92
enter_two: depth 147
norm_reach: depth 40
norm_reach: expect fail
one: depth 256
two: depth 311
reach: depth 256
reach: expect fail
full: depth 340
pass_two_one: depth 85
pass_two_first: depth 75
pass_two_last: depth 84
pass_two_short: depth 85
pass_two_short: expect fail
timeout 3600

[engines]
~induction: abc bmc3
induction: smtbmc yices

[script]
one: read_slang -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
two: read_slang -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
reach: read_slang -D QN_FORMAL_BOUND_REACH -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
full: read_slang -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
enter_one: read_slang -D QN_FORMAL_ENTER -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
enter_two: read_slang -D QN_FORMAL_ENTER -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
norm_one: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_NORM -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
norm_two: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_NORM -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
norm_reach: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_NORM -D QN_FORMAL_NORM_REACH -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
pass_two_one: read_slang -D QN_FORMAL_NO_RESET -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
pass_two_first: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_PASS_TWO_FIRST -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
pass_two_last: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_PASS_TWO_LAST -D QN_FORMAL_TWO_ENTRIES -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
pass_two_short: read_slang -D QN_FORMAL_NO_RESET -D QN_FORMAL_ONE_ENTRY_CYCLES=80 -I rtl/include -I rtl/upd --top qn_upd_bound_formal qn_upd_bound_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo.v qn_fifo_ptr.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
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
