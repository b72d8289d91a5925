// Bound checker for the mode B column buffer of qn_wb
module qn_wb_b_chk (
    input logic clk,
    input logic rst_n,
    input logic tile_done_direct,
    input logic tile_done_add1,
    input logic tile_done_add2
);

  // verilator lint_off SYNCASYNCNET

  // One tile-full flag is set a cycle. Two columns can only finish together when the next
  // FC_BWD command starts sooner than the distributor's gap between commands allows.
  a_one_tile_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({tile_done_direct, tile_done_add1, tile_done_add2}))
  else $error("qn_wb_b: two columns finished in one cycle");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_wb_b qn_wb_b_chk u_chk (.*);
