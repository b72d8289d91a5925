// Bound checker for the mode B column buffer of qn_wb
module qn_wb_b_chk #(
    parameter int N = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       arr_wb_b_valid,
    input logic       dist_wb_b_valid,
    input logic       dist_wb_b_head,
    input logic [4:0] dist_wb_b_feats,
    input logic [1:0] dist_wb_b_groups,
    input logic       tile_done_direct,
    input logic       tile_done_add1,
    input logic       tile_done_add2,
    input logic [1:0] tile_set,
    input logic [1:0] tile_full,
    input logic       direct,
    input logic       fill_tile,
    input logic       add1_to_lower,
    input logic       add1_tile,
    input logic       add2_out,
    input logic       add2_tile
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // column shapes as the ports give them
  logic [4:0] port_feats     [2];
  logic [1:0] port_groups    [2];
  logic       head_wr;
  logic       model_tile;
  logic [3:0] model_feat;
  logic [1:0] model_group;

  // cycles until the tile-full flag must rise, 0 when no column is owed
  int         due            [2];
  int         latency;

  int         done_count;
  logic [1:0] model_groups;
  logic       model_end_feat;
  logic       model_end;

  assign done_count = int'(tile_done_direct) + int'(tile_done_add1) + int'(tile_done_add2);
  assign model_groups = (N >= 16) ? 2'd0 : port_groups[model_tile];
  assign model_end_feat = {1'b0, model_feat} == port_feats[model_tile] - 5'd1;
  assign model_end = arr_wb_b_valid && model_end_feat && model_group == model_groups;

  // The last vector of a two-group column leaves the first adder into its tile, and with three
  // or four groups it passes the second adder as well.
  assign latency = (model_groups == 2'd0) ? 1 :
      (model_groups == 2'd1) ? QN_FADD_LAT + 1 : 2 * QN_FADD_LAT + 1;

  // read by the unit testbench
  int same_cycle  /*verilator public_flat_rd*/;

  // verilator lint_off SYNCASYNCNET
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_wr     <= 1'b0;
      model_tile  <= 1'b0;
      model_feat  <= 4'd0;
      model_group <= 2'd0;
      due[0]      <= 0;
      due[1]      <= 0;
      same_cycle  <= 0;
    end else begin
      if (dist_wb_b_valid && dist_wb_b_head) begin
        port_feats[head_wr]  <= dist_wb_b_feats;
        port_groups[head_wr] <= dist_wb_b_groups;
        head_wr              <= !head_wr;
      end

      if (arr_wb_b_valid) begin
        if (model_end) begin
          model_tile  <= !model_tile;
          model_feat  <= 4'd0;
          model_group <= 2'd0;
        end else if (model_end_feat) begin
          model_feat  <= 4'd0;
          model_group <= model_group + 2'd1;
        end else begin
          model_feat <= model_feat + 4'd1;
        end
      end

      for (int t = 0; t < 2; t++) begin
        if (model_end && model_tile == t[0]) due[t] <= latency;
        else if (due[t] != 0) due[t] <= due[t] - 1;
      end

      if (tile_set == 2'b11) same_cycle <= same_cycle + 1;
    end
  end

  // flag rises exactly when the column is due
  a_done_in_time_0 :
  assert property (@(posedge clk) disable iff (!rst_n) due[0] != 0 |-> tile_full[0] == (due[0] == 1))
  else $error("qn_wb_b: column in tile 0 finished early, late or never");

  a_done_in_time_1 :
  assert property (@(posedge clk) disable iff (!rst_n) due[1] != 0 |-> tile_full[1] == (due[1] == 1))
  else $error("qn_wb_b: column in tile 1 finished early, late or never");

  // completions per tile
  a_done_tiles :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(tile_set) == done_count)
  else $error("qn_wb_b: two columns finished in one tile in one cycle");

  a_done_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (tile_set & tile_full) == 2'b00)
  else $error("qn_wb_b: column finished in a tile that was not drained");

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

bind qn_wb_b qn_wb_b_chk #(.N(N)) u_chk (.*);
