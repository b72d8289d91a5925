// Bound checker for the mode B column buffer of qn_wb
module qn_wb_b_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       tile_done_direct,
    input logic       tile_done_add1,
    input logic       tile_done_add2,
    input logic [1:0] tile_set,
    input logic [1:0] tile_clear,
    input logic [1:0] tile_full,
    input logic       direct,
    input logic       fill_tile,
    input logic       add1_to_lower,
    input logic       add1_tile,
    input logic       add2_out,
    input logic       add2_tile
);

  // columns finished and not yet drained
  int done_count;
  int owed;

  assign done_count = int'(tile_done_direct) + int'(tile_done_add1) + int'(tile_done_add2);

  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_n) owed <= 0;
    else owed <= owed + done_count - $countones(tile_clear);
  end

  // count against the flags
  a_owed_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) owed >= 0 && owed <= 2)
  else $error("qn_wb_b: more columns owed than tile buffers, or a drain without a column");

  a_owed_flags :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(tile_full) == owed)
  else $error("qn_wb_b: a finished column has no tile-full flag");

  // completions and drains per tile
  a_done_tiles :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(tile_set) == done_count)
  else $error("qn_wb_b: two columns finished in one tile in one cycle");

  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_set & tile_full) == 2'b00)
  else $error("qn_wb_b: column finished in a tile that was not drained");

  a_done_not_drained :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_set & tile_clear) == 2'b00)
  else $error("qn_wb_b: column finished in the tile being drained");

  // no write into a finished tile
  a_direct_free :
  assert property (@(posedge clk) disable iff (!rst_n) direct |-> !tile_full[fill_tile])
  else $error("qn_wb_b: vector written into a finished tile");

  a_add1_free :
  assert property (@(posedge clk) disable iff (!rst_n) add1_to_lower |-> !tile_full[add1_tile])
  else $error("qn_wb_b: group sum written into a finished tile");

  a_add2_free :
  assert property (@(posedge clk) disable iff (!rst_n) add2_out |-> !tile_full[add2_tile])
  else $error("qn_wb_b: group sum written into a finished tile");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_wb_b qn_wb_b_chk u_chk (.*);
