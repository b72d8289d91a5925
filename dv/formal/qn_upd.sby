[tasks]
prove
gate
progress
full
reach_write reach
reach_skip reach

[options]
prove: mode prove
prove: depth 3
prove: timeout 600
gate: mode prove
gate: depth 3
gate: timeout 600
progress: mode prove
progress: depth 8
progress: timeout 1200
full: mode bmc
full: depth 170
full: timeout 3600
reach: mode bmc
reach: depth 200
reach: expect fail
reach: aigsmt none
reach: timeout 2400

[engines]
prove: smtbmc yices
gate: smtbmc yices
progress: smtbmc yices
full: abc bmc3
reach: abc bmc3

[script]
prove: read_slang -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
gate: read_slang -D QN_FORMAL_GATE -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
progress: read_slang -D QN_FORMAL_GATE -D QN_FORMAL_PROGRESS -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
full: read_slang -D QN_FORMAL_FULL -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
reach_write: read_slang -D QN_FORMAL_REACH -D QN_FORMAL_REACH_WRITE -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
reach_skip: read_slang -D QN_FORMAL_REACH -D QN_FORMAL_REACH_SKIP -I rtl/include -I rtl/upd --top qn_upd_formal qn_upd_formal.sv qn_upd.v qn_upd_record.v qn_upd_persistent.v qn_upd_pass_two.v qn_upd_fpu.v qn_upd_pass.v qn_upd_norm.v qn_fifo_ptr.v qn_fifo.v qn_fp_add.v qn_fp_mul.v qn_f32_to_bf16.v
prep -top qn_upd_formal
flatten
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
qn_upd_formal.sv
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
