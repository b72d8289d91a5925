+incdir+rtl/include
rtl/regs/qn_regs.v
