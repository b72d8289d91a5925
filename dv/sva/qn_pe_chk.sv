// Swap, shift and mode switch rules inside one PE
module qn_pe_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       swap_l2,
    input logic       shift_l2,
    input logic       tree_l2,
    input logic [1:0] phase_l2,
    input logic [3:0] tag_pipe,
    input logic [3:0] shadow_full
);

  // Assertions start one edge after reset so that rst_n stays an asynchronous reset only
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  logic tree_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tree_before <= 1'b0;
    else tree_before <= tree_l2;
  end

  a_swap_not_during_shift :
  assert property (@(posedge clk) disable iff (!out_of_reset) !(swap_l2 && shift_l2));

  // Entering mode B drops the four accumulators, so they must hold nothing
  a_tree_starts_empty :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      tree_l2 && !tree_before |-> (&tag_pipe[2:0])
      && (swap_l2 ? !shadow_full[phase_l2] : tag_pipe[3]));

endmodule

bind qn_pe qn_pe_chk u_chk (.*);
