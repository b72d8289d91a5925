// Bound checker for qn_cmd_dispatch
module qn_cmd_dispatch_chk (
    input logic clk,
    input logic rst_n,
    input logic in_step,
    input logic discard,
    input logic candidate_alloc,
    input logic candidate_commit,
    input logic candidate_step,
    input logic candidate_nop,
    input logic candidate_marker,
    input logic skip,
    input logic hold,
    input logic candidate_retire,
    input logic fault_valid,
    input logic abort_now
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the dispatcher resets asynchronously.
  a_discard_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> in_step);

  a_discard_only_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc && discard |-> candidate_commit && skip)
  else $error("qn_cmd_dispatch: command dispatched while discarding");

  a_never_dispatch_nop :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc |-> !candidate_nop && !candidate_marker);

  a_nested_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc && candidate_step |-> !in_step);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !candidate_retire);

  a_one_record_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_valid |-> !abort_now && !candidate_retire);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_dispatch qn_cmd_dispatch_chk u_chk (.*);
