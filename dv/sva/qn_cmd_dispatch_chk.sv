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
    input logic sb_barrier,
    input logic abort_pending,
    input logic abort_now
);

  // kind of the last dispatched barrier
  logic barrier_step;

  always_ff @(posedge clk) begin
    if (candidate_alloc) barrier_step <= candidate_step;
  end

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

  // barriers and faults
  a_barrier_kind :
  assert property (@(posedge clk) disable iff (!rst_n) sb_barrier |-> in_step == barrier_step);

  a_barrier_holds_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) sb_barrier |-> !candidate_retire);

  a_completion_not_behind_barrier :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> !sb_barrier);

  a_abort_waits_step_begin :
  assert property (@(posedge clk) disable iff (!rst_n) sb_barrier && in_step |-> !abort_now);

  a_abort_passes_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_pending && sb_barrier && !in_step |-> abort_now)
  else $error("qn_cmd_dispatch: abort held behind a COMMIT");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_dispatch qn_cmd_dispatch_chk u_chk (.*);
