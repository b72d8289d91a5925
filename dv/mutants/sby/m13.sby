[tasks]
prove
prove_n16
check

[options]
prove: mode prove
prove_n16: mode prove
check: mode bmc
check: depth 40
check: expect fail
check: aigsmt none

[engines]
prove: abc lcorr; &get -n; &scorr; &put; pdr
prove_n16: abc lcorr; &get -n; &scorr; &put; pdr
check: abc lcorr; &get -n; &scorr; &put; bmc3

[script]
prove: read_slang -D FORMAL -I rtl/include --top qn_wb_grad_miter -G N=4 qn_wb_grad_miter.sv qn_wb.v qn_wb_b.v qn_wb_combine.v qn_wb_pack.v qn_wb_screen.v qn_wb_seq.v qn_wb_transpose.v qn_wb_vport.v qn_wb_wport.v qn_fifo_ptr.v qn_fifo.v qn_rr_arb.v qn_ram_rf.v qn_fp_add.v qn_fp_unpack.v qn_f32_to_bf16.v
prove_n16: read_slang -D FORMAL -I rtl/include --top qn_wb_grad_miter -G N=16 qn_wb_grad_miter.sv qn_wb.v qn_wb_b.v qn_wb_combine.v qn_wb_pack.v qn_wb_screen.v qn_wb_seq.v qn_wb_transpose.v qn_wb_vport.v qn_wb_wport.v qn_fifo_ptr.v qn_fifo.v qn_rr_arb.v qn_ram_rf.v qn_fp_add.v qn_fp_unpack.v qn_f32_to_bf16.v
check: read_slang -D FORMAL -D QN_MITER_CHECK -I rtl/include --top qn_wb_grad_miter -G N=4 qn_wb_grad_miter.sv qn_wb.v qn_wb_b.v qn_wb_combine.v qn_wb_pack.v qn_wb_screen.v qn_wb_seq.v qn_wb_transpose.v qn_wb_vport.v qn_wb_wport.v qn_fifo_ptr.v qn_fifo.v qn_rr_arb.v qn_ram_rf.v qn_fp_add.v qn_fp_unpack.v qn_f32_to_bf16.v
prep -top qn_wb_grad_miter

# Both copies must start from one power-up state, so registers without a reset and undefined
# values are zero in both.
flatten
memory_map
opt -fast
techmap t:$shiftx
opt -fast
setundef -zero -init

[files]
qn_wb_grad_miter.sv
../../../rtl/wb/qn_wb.v
../../../rtl/wb/qn_wb_b.v
../../../rtl/wb/qn_wb_combine.v
../../../rtl/wb/qn_wb_pack.v
../../../rtl/wb/qn_wb_screen.v
../../../rtl/wb/qn_wb_seq.v
../../../rtl/wb/qn_wb_transpose.v
../../../rtl/wb/qn_wb_vport.v
../../../rtl/wb/qn_wb_wport.v
../../../rtl/common/qn_fifo_ptr.v
../../../rtl/common/qn_fifo.v
../../../rtl/common/qn_rr_arb.v
../../../rtl/common/qn_ram_rf.v
../../../rtl/common/qn_fp_add.v
../../../rtl/common/qn_fp_unpack.v
../../../rtl/common/qn_f32_to_bf16.v
rtl/include/qn_params.vh ../../../rtl/include/qn_params.vh
