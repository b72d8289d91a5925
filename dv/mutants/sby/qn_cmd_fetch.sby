[tasks]
prove
check

[options]
prove: mode prove
check: mode bmc
check: depth 20
check: expect fail

[engines]
prove: abc lcorr; &get -n; &scorr; &put; pdr
check: smtbmc bitwuzla

[script]
# m57 changes only the take, so its proof takes qn_dma's side of the handshake in place of the
# ring rule.
--pycode-begin--
import os
mode = "-D FORMAL" + (" -D QN_MITER_DMA" if os.environ["MUTANT_ID"] == "m57" else "")
sources = "-I rtl/include --top qn_cmd_fetch_miter qn_cmd_fetch_miter.sv qn_cmd_fetch.v qn_cmd_fetch_mutant.v"
output(f"prove: read_slang {mode} {sources}")
output(f"check: read_slang {mode} -D QN_MITER_CHECK {sources}")
--pycode-end--
prep -top qn_cmd_fetch_miter

# Both copies must start from one power-up state, so the burst records and undefined values are
# zero in both.
flatten
memory_map
opt -fast
setundef -zero -init

[files]
qn_cmd_fetch_miter.sv
../../../rtl/cmd/qn_cmd_fetch.v
rtl/include/qn_params.vh ../../../rtl/include/qn_params.vh
rtl/include/qn_isa.vh ../../../rtl/include/qn_isa.vh
rtl/include/qn_cmd.vh ../../../rtl/include/qn_cmd.vh

# The rows m48, m49, m50 and m57 link their m<N>.sby here, and prove.sh names the row in MUTANT_ID.
--pycode-begin--
import os, runpy
for line in runpy.run_path("mutant.py")["mutant_file"](os.environ["MUTANT_ID"], "qn_cmd_fetch",
                                                       "qn_cmd_fetch_mutant.v"):
  output(line)
--pycode-end--
