+incdir+rtl/include
rtl/common/qn_ram_sp.v
rtl/common/qn_rr_arb.v
rtl/spad/qn_spad_bank.v
rtl/spad/qn_spad.v
