// Bound checker for the tile store of qn_wb
module qn_wb_transpose_chk #(
    parameter integer N = 16
) (
    input logic clk,
    input logic rst_n,
    input logic group_stored,
    input logic read_busy,
    input logic read_last,
    input logic store,
    input logic pass,
    input logic [N*4-1:0] occupied,
    input logic [$clog2(N)+1:0] read_slot,
    input logic [$clog2(N)+1:0] in_slot
);

  // verilator lint_off SYNCASYNCNET

  // a group is complete at the earliest while the reader frees the line of its last row
  a_group_reader_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_stored |-> !read_busy || read_last && read_slot == in_slot)
  else $error("qn_wb_transpose: group complete while the previous one is read");

  a_read_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) read_busy |-> occupied[read_slot])
  else $error("qn_wb_transpose: reader on a free line");

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      store |-> !occupied[in_slot] || read_busy && read_slot == in_slot)
  else $error("qn_wb_transpose: row stored over an unread column");

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> !read_busy)
  else $error("qn_wb_transpose: vector passed a transposed group");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_wb_transpose qn_wb_transpose_chk #(.N(N)) u_chk (.*);
