# m24: read_valid_pipe[0] set on a request or a grant instead of a granted request

[gold]
read_slang -I gold/rtl/include -I gold/rtl/upd --top qn_upd_pass_env --no-implicit-memories --blackboxed-module qn_fp_add --blackboxed-module qn_fp_mul --blackboxed-module qn_f32_to_bf16 env/qn_upd_pass_env.v gold/rtl/upd/qn_upd_pass_two.v gold/rtl/upd/qn_upd_fpu.v gold/rtl/upd/qn_upd_pass.v gold/rtl/common/qn_fifo_ptr.v gold/rtl/common/qn_fifo.v gold/rtl/common/qn_fp_add.v gold/rtl/common/qn_fp_unpack.v gold/rtl/common/qn_fp_mul.v gold/rtl/common/qn_f32_to_bf16.v
prep -top qn_upd_pass_env
flatten
opt_clean

[gate]
read_slang -I gate/rtl/include -I gate/rtl/upd --top qn_upd_pass_env --no-implicit-memories --blackboxed-module qn_fp_add --blackboxed-module qn_fp_mul --blackboxed-module qn_f32_to_bf16 env/qn_upd_pass_env.v gate/rtl/upd/qn_upd_pass_two.v gate/rtl/upd/qn_upd_fpu.v gate/rtl/upd/qn_upd_pass.v gate/rtl/common/qn_fifo_ptr.v gate/rtl/common/qn_fifo.v gate/rtl/common/qn_fp_add.v gate/rtl/common/qn_fp_unpack.v gate/rtl/common/qn_fp_mul.v gate/rtl/common/qn_f32_to_bf16.v
prep -top qn_upd_pass_env
flatten
opt_clean

# The valid pipeline differs by design. The grant and the return pipeline of the scratchpad must
# stay inside its partition, or the proof would see them as free inputs again.
[match qn_upd_pass_env]
gold-nomatch *read_valid_pipe*
gold-nomatch env_return*
gold-nomatch *spad_upd_rd_valid*
gold-nomatch *spad_upd_rd_gnt*

# The sat strategy of this eqy cannot fail a partition that holds registers. Its base case has no
# model at all once formalff has turned the gate registers into $anyinit cells, so it even passes
# q <= a against q <= !a. smtbmc through sby does find such differences.
[strategy sby]
use sby
depth 6
engine smtbmc yices
