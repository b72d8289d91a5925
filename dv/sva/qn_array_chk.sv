// Chain, slot and mode rules of qn_array
module qn_array_chk #(
    parameter int N = 16
) (
    input logic            clk,
    input logic            rst_n,
    input logic            dist_arr_valid,
    input logic            dist_arr_mode,
    input logic            dist_arr_last,
    input logic            dist_arr_pre_valid,
    input logic [N*32-1:0] dist_arr_pre_data,
    input logic [   N-1:0] dist_arr_pre_full,
    input logic            arr_dist_pre_ready,
    input logic            arr_dist_chain_credit,
    input logic            arr_wb_valid,
    input logic [N*32-1:0] arr_wb_data,
    input logic [   N-1:0] arr_wb_full,
    input logic            wb_arr_ready,
    input logic [     1:0] chain_state,
    input logic            swap_now,
    input logic            out_push,
    input logic            out_pop,
    input logic [     2:0] out_count
);

  localparam int PHASES = 4;
  localparam int CHAIN_LEN = PHASES * N;
  localparam int OUT_ENTRIES = 4;
  localparam int MODE_B_GAP = 4 * $clog2(N) + 1;
  localparam logic [1:0] CHAIN_IDLE = 2'd0;
  localparam logic [1:0] CHAIN_DRAIN = 2'd1;

  // Shadow model of the distributor side
  logic last_a;
  logic last_a_before;
  logic group_start;
  int   last_run;
  logic credit_held;
  int   shifts;
  int   since_b;
  logic mode_before;

  // Assertions start one edge after reset so that rst_n stays an asynchronous reset only
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign last_a = dist_arr_last && !dist_arr_mode;
  assign group_start = last_a && !last_a_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_a_before <= 1'b0;
      last_run <= 0;
      credit_held <= 1'b1;
      shifts <= 0;
      since_b <= MODE_B_GAP;
      mode_before <= 1'b0;
    end else begin
      last_a_before <= last_a;
      last_run <= last_a ? last_run + 1 : 0;
      if (group_start) credit_held <= 1'b0;
      else if (arr_dist_chain_credit) credit_held <= 1'b1;
      if (arr_dist_chain_credit) shifts <= 0;
      else if (dist_arr_pre_valid && arr_dist_pre_ready) shifts <= shifts + 1;
      if (dist_arr_mode && (dist_arr_valid || dist_arr_last)) since_b <= 0;
      else if (since_b < MODE_B_GAP) since_b <= since_b + 1;
      mode_before <= dist_arr_mode;
    end
  end

  // Block ends
  a_last_group_four :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      group_start |=> last_a [* (PHASES - 1)] ##1 !last_a);

  a_block_end_needs_credit :
  assert property (@(posedge clk) disable iff (!out_of_reset) group_start |-> credit_held);

  // Chain
  a_credit_after_all_shifts :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      arr_dist_chain_credit |-> shifts == CHAIN_LEN);

  a_no_extra_shift :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      dist_arr_pre_valid && arr_dist_pre_ready |-> shifts < CHAIN_LEN);

  a_preload_only_in_drain :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      arr_dist_pre_ready |-> chain_state == CHAIN_DRAIN);

  a_credit_one_cycle :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      arr_dist_chain_credit |=> !arr_dist_chain_credit);

  a_no_swap_while_draining :
  assert property (@(posedge clk) disable iff (!out_of_reset) swap_now |-> chain_state == CHAIN_IDLE);

  // Results move only into free output room and wait for the writeback
  a_output_room :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      out_push |-> (int'(out_count) < OUT_ENTRIES) || out_pop);

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      arr_wb_valid && !wb_arr_ready |=> arr_wb_valid && $stable(
      arr_wb_data
  ) && $stable(
      arr_wb_full
  ));

  a_preload_hold :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      dist_arr_pre_valid && !arr_dist_pre_ready |=> dist_arr_pre_valid
      && $stable(
      dist_arr_pre_data
  ) && $stable(
      dist_arr_pre_full
  ));

  // Mode switches
  a_mode_b_after_chain_idle :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      dist_arr_mode && !mode_before |-> chain_state == CHAIN_IDLE && credit_held);

  a_mode_a_after_tree_drain :
  assert property (@(posedge clk) disable iff (!out_of_reset)
      !dist_arr_mode && mode_before |-> since_b >= MODE_B_GAP - 1);

endmodule

bind qn_array qn_array_chk #(.N(N)) u_chk (.*);
