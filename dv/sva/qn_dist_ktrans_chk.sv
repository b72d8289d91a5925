// Bound checker for qn_dist_ktrans
module qn_dist_ktrans_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       serve_read,
    input logic       load_bank,
    input logic       serve_bank,
    input logic       draining,
    input logic       drain_buffer,
    input logic [1:0] buffer_busy,
    input logic [1:0] tr_ret_valid,
    input logic [1:0] return_buffer
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the transposer resets asynchronously.
  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      draining && serve_read |-> load_bank != serve_bank)
  else $error("qn_dist_ktrans: drain write and serve read in bank %0d", load_bank);

  // a kernel word lands only in a tile buffer that is reserved for its tap
  a_return_port0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ret_valid[0] |-> buffer_busy[return_buffer[0]]);

  a_return_port1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      tr_ret_valid[1] |-> buffer_busy[return_buffer[1]]);

  a_drain_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) draining |-> buffer_busy[drain_buffer]);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dist_ktrans qn_dist_ktrans_chk u_chk (.*);
