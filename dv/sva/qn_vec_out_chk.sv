// Bound checker for qn_vec_out
module qn_vec_out_chk (
    input logic clk,
    input logic rst_n,
    input logic out_push,
    input logic out_push_ready,
    input logic main_push,
    input logic mask_push,
    input logic tree_word_valid
);

  // verilator lint_off SYNCASYNCNET
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else $error("qn_vec: output FIFO overflow");

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {main_push, mask_push, tree_word_valid}
  ))
  else $error("qn_vec: two output words in one cycle");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_vec_out qn_vec_out_chk u_chk (.*);
