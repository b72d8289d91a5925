[tasks]
prove
check

[options]
prove: mode prove
prove: depth 2
check: mode bmc
check: depth 20
check: expect fail

[engines]
prove: smtbmc bitwuzla
check: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -I rtl/include --top qn_vseq_miter qn_vseq_miter.sv qn_fifo_ptr.v qn_fifo.v qn_vseq_port.v qn_vseq.v qn_vseq_mutant.v
check: read_slang -D FORMAL -D QN_MITER_CHECK -I rtl/include --top qn_vseq_miter qn_vseq_miter.sv qn_fifo_ptr.v qn_fifo.v qn_vseq_port.v qn_vseq_unloaded.v qn_vseq_mutant_unloaded.v
prep -top qn_vseq_miter

# Both copies must start from one power-up state, so registers without a reset (the FIFO storage,
# the staged group and the vector outputs) and undefined values are zero in both.
flatten
memory_map
opt -fast
setundef -zero -init

[files]
qn_vseq_miter.sv
../../../rtl/common/qn_fifo_ptr.v
../../../rtl/common/qn_fifo.v
../../../rtl/vec/qn_vseq_port.v
../../../rtl/vec/qn_vseq.v
rtl/include/qn_params.vh ../../../rtl/include/qn_params.vh
rtl/include/qn_isa.vh ../../../rtl/include/qn_isa.vh

# The rows m27 and m28 link their m<N>.sby here, and prove.sh names the row in MUTANT_ID.
#
# The task check makes both copies keep the changed register over a command instead of loading
# it. The walk then runs on the reset value, so the copies must differ at some output, and the
# prove result rests on that one line. Note that a register written only under reset reads as x
# after read_slang, which is why the line becomes a hold and is not dropped.
--pycode-begin--
import os, runpy
row = os.environ["MUTANT_ID"]
mutant = runpy.run_path("mutant.py")["mutant_file"](row, "qn_vseq", "qn_vseq_mutant.v")
for line in mutant:
  output(line)

loads = {
  "m27": "walk_row_last <= cmd_pool_fwd ? {1'b0, cmd_rows[QN_F_VEC_H_W-1:1]} : cmd_rows;",
  "m28": "b_row_ptr <= cmd_vseq_cmd[QN_F_VEC_B_LSB+:AW];",
}
if row not in loads:
  raise SystemExit(f"qn_vseq.sby: no command load known for {row}")

def unloaded(lines, name):
  found = [number for number, line in enumerate(lines) if line.strip(" \t") == loads[row]]
  if len(found) != 1:
    raise SystemExit(f"qn_vseq.sby: {name} has no single line '{loads[row]}'")
  lines = list(lines)
  register = loads[row].split(" <= ")[0]
  line = lines[found[0]]
  lines[found[0]] = line[: len(line) - len(line.lstrip(" \t"))] + f"{register} <= {register};"
  return [f"[file {name}]"] + lines

with open("../../../rtl/vec/qn_vseq.v") as rtl:
  for line in unloaded(rtl.read().split("\n"), "qn_vseq_unloaded.v"):
    output(line)
for line in unloaded(mutant[1:], "qn_vseq_mutant_unloaded.v"):
  output(line)
--pycode-end--
