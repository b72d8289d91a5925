[tasks]
prove
reach

[options]
prove: mode prove
prove: timeout 1200
reach: mode bmc
reach: depth 20
reach: expect fail
reach: aigsmt none
reach: timeout 600

[engines]
prove: abc pdr
reach: abc bmc3

[script]
prove: read_slang -I rtl/include --top qn_cmd_sb_formal qn_cmd_sb_formal.sv qn_cmd_sb.v qn_cmd_dispatch.v
reach: read_slang -D QN_FORMAL_REACH -I rtl/include --top qn_cmd_sb_formal qn_cmd_sb_formal.sv qn_cmd_sb.v qn_cmd_dispatch.v
prep -top qn_cmd_sb_formal
flatten
techmap t:$shiftx
setundef -undriven -anyseq
setundef -anyseq

[files]
qn_cmd_sb_formal.sv
../../rtl/cmd/qn_cmd_sb.v
../../rtl/cmd/qn_cmd_dispatch.v
rtl/include/qn_params.vh ../../rtl/include/qn_params.vh
rtl/include/qn_isa.vh ../../rtl/include/qn_isa.vh
rtl/include/qn_causes.vh ../../rtl/include/qn_causes.vh
rtl/include/qn_cmd.vh ../../rtl/include/qn_cmd.vh
