// Bound checker for qn_cmd_dispatch
module qn_cmd_dispatch_chk (
    input logic clk,
    input logic rst_n,
    input logic in_step,
    input logic discard,
    input logic cand_alloc,
    input logic cand_commit,
    input logic cand_step,
    input logic cand_nop,
    input logic cand_marker,
    input logic skip,
    input logic hold,
    input logic cand_retire,
    input logic fault_valid,
    input logic abort_go
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the dispatcher resets asynchronously.
  a_discard_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> in_step);

  a_discard_only_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cand_alloc && discard |-> cand_commit && skip)
  else $error("qn_cmd_dispatch: command dispatched while discarding");

  a_never_dispatch_nop :
  assert property (@(posedge clk) disable iff (!rst_n) cand_alloc |-> !cand_nop && !cand_marker);

  a_nested_step :
  assert property (@(posedge clk) disable iff (!rst_n) cand_alloc && cand_step |-> !in_step);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !cand_retire);

  a_one_record_source :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> !abort_go && !cand_retire);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_dispatch qn_cmd_dispatch_chk u_chk (.*);
