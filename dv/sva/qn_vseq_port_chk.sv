// Bound checker for qn_vseq_port
module qn_vseq_port_chk #(
    parameter integer RET_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rd_valid,
    input logic ret_push_ready,
    input logic load_req,
    input logic pop_valid,
    input logic pop_ready
);

  int used_model;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the port resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) used_model <= 0;
    else used_model <= used_model + int'(load_req) - int'(pop_valid && pop_ready);
  end

  a_ret_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ret_push_ready)
  else $error("qn_vseq_port: read data arrived with the return FIFO full");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) used_model <= RET_DEPTH);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_vseq_port qn_vseq_port_chk #(.RET_DEPTH(RET_DEPTH)) u_chk (.*);
