// Bound checker for qn_dist
module qn_dist_chk #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer TAG_W = 3,
    parameter integer RET_TAG_W = 13
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cmd_dist_valid,
    input logic                     dist_cmd_ready,
    input logic [              1:0] dist_spad_rd_req,
    input logic [         2*AW-1:0] dist_spad_rd_addr,
    input logic [              1:0] spad_dist_rd_gnt,
    input logic                     dist_arr_valid,
    input logic                     dist_arr_mode,
    input logic                     dist_arr_last,
    input logic                     dist_arr_stat_load,
    input logic [            N-1:0] dist_arr_row_act,
    input logic [            N-1:0] dist_arr_col_act,
    input logic                     dist_arr_pre_valid,
    input logic [            N-1:0] dist_arr_pre_full,
    input logic                     arr_dist_pre_ready,
    input logic                     arr_dist_chain_credit,
    input logic                     dist_wb_desc_valid,
    input logic                     wb_dist_desc_ready,
    input logic [           AW-1:0] dist_wb_desc_base,
    input logic [              4:0] dist_wb_desc_rows,
    input logic [              2:0] dist_wb_desc_phases,
    input logic [              4:0] dist_wb_desc_cols,
    input logic [              1:0] dist_wb_desc_lane_tile,
    input logic                     dist_wb_desc_complete,
    input logic                     dist_wb_desc_fp32,
    input logic                     dist_wb_desc_transpose,
    input logic                     dist_wb_desc_discard,
    input logic                     dist_wb_desc_last,
    input logic [        TAG_W-1:0] dist_wb_desc_tag,
    input logic                     dist_wb_b_valid,
    input logic                     dist_wb_b_head,
    input logic                     wb_dist_b_credit,
    input logic                     wb_dist_b_word_credit,
    input logic [$clog2(N*N+1)-1:0] dist_regs_macs,
    input logic                     dist_regs_busy,
    input logic [              1:0] slot_phase,
    input logic                     chain_credit,
    input logic                     conv_busy,
    input logic                     rows_idle,
    input logic                     ktrans_idle,
    input logic                     issue_idle,
    input logic                     kq_push_ready,
    input logic                     rows_kern_push,
    input logic                     tr_kern_push,
    input logic [              1:0] spad_dist_rd_valid,
    input logic [              1:0] cv_rd_req,
    input logic [              1:0] wg_rd_req,
    input logic [              1:0] cv_ret_valid,
    // only the kind field of port 1 is checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [  2*RET_TAG_W-1:0] cv_ret_tag,
    // verilator lint_on UNUSEDSIGNAL
    input logic [              1:0] wg_ret_valid,
    input logic [              1:0] wg_ret_expect,
    input logic [              1:0] wg_rd_issue,
    input logic [              1:0] cv_rd_gnt,
    input logic [              1:0] fc_rd_gnt,
    input logic [              1:0] fc_ret_valid,
    input logic                     fc_spend,
    input logic                     cmd_take,
    input logic                     cmd_known,
    input logic                     cmd_wgrad,
    input logic                     cmd_fc,
    input logic                     cv_arr_valid,
    input logic                     cv_arr_last,
    input logic [            N-1:0] cv_arr_row_act,
    input logic [            N-1:0] cv_arr_col_act,
    input logic                     cv_arr_pre_valid,
    input logic                     cv_desc_valid,
    input logic                     cv_credit_spend,
    input logic                     wg_arr_valid,
    input logic                     wg_arr_last,
    input logic [            N-1:0] wg_arr_row_act,
    input logic [            N-1:0] wg_arr_col_act,
    input logic                     wg_arr_pre_valid,
    input logic                     wg_desc_valid,
    input logic                     wg_spend,
    input logic                     wg_done,
    input logic                     wg_idle,
    input logic [              1:0] fc_rd_req,
    input logic                     fc_arr_pre_valid
);

  `include "qn_dist_conv_rec.vh"

  logic first_last;
  logic desc_new;
  logic work_idle;

  assign first_last = dist_arr_last && !dist_arr_mode && (slot_phase == 2'd0);
  assign work_idle  = !conv_busy && rows_idle && ktrans_idle && issue_idle;

  // a descriptor is new when the register was empty or handed over in the previous cycle
  logic desc_held;
  logic armed;  // $past needs one sampled cycle out of reset
  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the design resets asynchronously.
  always_ff @(posedge clk) begin
    armed <= rst_n;
    if (!rst_n) desc_held <= 1'b0;
    else desc_held <= dist_wb_desc_valid && !wb_dist_desc_ready;
  end
  assign desc_new = dist_wb_desc_valid && !desc_held;

  // phase rotation
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) slot_phase == $past(
      slot_phase
  ) + 2'd1)
  else $error("qn_dist: slot phase rotation broken");

  a_quad_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_valid && !dist_arr_mode && slot_phase != 2'd0 |-> $past(
      dist_arr_valid
  ))
  else $error("qn_dist: operation slots do not start at phase 0");

  a_quad_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_valid && !dist_arr_mode && slot_phase != 2'd3 |=> dist_arr_valid)
  else $error("qn_dist: operation slots stop before phase 3");

  // block ends
  a_last_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) dist_arr_last |-> dist_arr_valid);

  a_last_four :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      first_last |=> dist_arr_last ##1 dist_arr_last ##1 dist_arr_last ##1 !dist_arr_last)
  else $error("qn_dist: last slots not in exactly four consecutive slots");

  a_last_start :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_last && !dist_arr_mode && slot_phase != 2'd0 |-> $past(
      dist_arr_last
  ))
  else $error("qn_dist: last group does not start at phase 0");

  a_credit_spent :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) first_last |-> $past(chain_credit))
  else $error("qn_dist: block end without the chain credit");

  a_credit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) arr_dist_chain_credit |-> !chain_credit)
  else $error("qn_dist: chain credit returned while held");

  // scratchpad requests
  genvar q;
  generate
    for (q = 0; q < 2; q = q + 1) begin : g_port
      a_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          dist_spad_rd_req[q] && !spad_dist_rd_gnt[q] |=>
          dist_spad_rd_req[q] && $stable(
          dist_spad_rd_addr[q*AW+:AW]
      ))
      else $error("qn_dist: read request changed before its grant");
    end
  endgenerate

  // descriptors
  a_desc_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) desc_new == first_last)
  else $error("qn_dist: descriptor not pushed exactly once per block end");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_wb_desc_valid && !wb_dist_desc_ready |=> dist_wb_desc_valid &&
      $stable(
      {dist_wb_desc_base, dist_wb_desc_rows, dist_wb_desc_phases, dist_wb_desc_cols,
               dist_wb_desc_lane_tile, dist_wb_desc_complete, dist_wb_desc_last, dist_wb_desc_tag}
  ));

  // column tiles of a word come in order and the last one completes it
  logic       desc_take;
  logic       word_open;
  logic [1:0] next_tile;
  assign desc_take = dist_wb_desc_valid && wb_dist_desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_open <= 1'b0;
      next_tile <= 2'd0;
    end else if (desc_take) begin
      word_open <= !dist_wb_desc_complete;
      next_tile <= dist_wb_desc_lane_tile + 2'd1;
    end
  end

  a_tile_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      desc_take |-> (word_open ? (dist_wb_desc_lane_tile == next_tile && !dist_wb_desc_discard) :
                                 (dist_wb_desc_lane_tile == 2'd0)))
  else $error("qn_dist: column tile out of order");

  a_tile_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      desc_take |-> (int'(dist_wb_desc_lane_tile) + 1) * N <=
                    ((dist_wb_desc_fp32 && !dist_wb_desc_transpose) ? 8 : 16) ||
                    (N == 16 && dist_wb_desc_lane_tile == 2'd0 && dist_wb_desc_complete))
  else $error("qn_dist: column or row tile past the end of its word");

  a_last_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      desc_take && dist_wb_desc_last |-> dist_wb_desc_complete)
  else $error("qn_dist: command ends with an open word");

  // preloads
  a_pre_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_pre_valid && !arr_dist_pre_ready |=> dist_arr_pre_valid);

  a_pre_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_pre_valid && !arr_dist_pre_ready |=> $stable(dist_arr_pre_full));

  // mode switch only with nothing in flight
  a_mode_switch :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $changed(
      dist_arr_mode
  ) |-> !$past(
      dist_arr_valid
  ) && $past(
      chain_credit
  ) && $past(
      work_idle
  ))
  else $error("qn_dist: mode switch with work in flight");

  // Mode B. A mode A slot with work may follow the last mode B slot with valid or last only after
  // 4 log2 N + 1 cycles, when the column trees hold nothing of it.
  localparam int B_SETTLE = 4 * $clog2(N) + 1;
  int unsigned b_gap;
  int b_columns;
  int b_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_gap <= B_SETTLE;
      b_columns <= 0;
      b_words <= 0;
    end else begin
      if (dist_arr_mode && (dist_arr_valid || dist_arr_last)) b_gap <= 1;
      else if (b_gap < B_SETTLE) b_gap <= b_gap + 1;
      b_columns <= b_columns + int'(dist_wb_b_valid && dist_wb_b_head) - int'(wb_dist_b_credit);
      b_words <= b_words + int'(dist_wb_b_valid && !dist_wb_b_head) - int'(wb_dist_b_word_credit);
    end
  end

  a_b_settle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !dist_arr_mode && (dist_arr_valid || dist_arr_last) |-> b_gap >= B_SETTLE)
  else $error("qn_dist: mode A slot while mode B sums are still in the column trees");

  a_b_enter :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_mode && dist_arr_valid && !$past(
      dist_arr_mode
  ) |-> $past(
      chain_credit
  ))
  else $error("qn_dist: mode B slot with the shadow chains busy");

  a_b_last :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      dist_arr_mode && dist_arr_valid |-> dist_arr_last && b_columns > 0)
  else $error("qn_dist: mode B slot without its own result or without writeback room");

  a_b_stat_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) dist_arr_stat_load |-> !dist_arr_valid)
  else $error("qn_dist: stationary load in an operation slot");

  a_b_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      b_columns >= 0 && b_columns <= 2 && b_words >= 0 && b_words <= 16)
  else $error("qn_dist: mode B channel past its writeback credits");

  // the two sequencers never share a read port or the preload lane
  a_port_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (cv_rd_req & fc_rd_req) == 2'b00 && !(cv_arr_pre_valid && fc_arr_pre_valid))
  else $error("qn_dist: convolution and fully connected sides drive one port together");

  a_port_owner_wgrad :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (wg_rd_req & fc_rd_req) == 2'b00 && !(wg_arr_pre_valid && fc_arr_pre_valid))
  else $error("qn_dist: weight-gradient and fully connected sides drive one port together");

  a_one_spend_fc :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(fc_spend && (cv_credit_spend || wg_spend)))
  else $error("qn_dist: two sequencers spend the chain credit");

  a_cmd_opcode :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cmd_take |-> cmd_known || cmd_wgrad || cmd_fc)
  else $error("qn_dist: command taken without an array opcode");

  // kernel queue and command handshake
  a_kq_room :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (rows_kern_push || tr_kern_push) |-> kq_push_ready && !(rows_kern_push && tr_kern_push))
  else $error("qn_dist: kernel queue overrun");

  a_cmd_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) dist_cmd_ready |-> !dist_regs_busy);

  a_idle_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !dist_regs_busy && !cmd_dist_valid && !$past(
      dist_regs_busy
  ) |-> !dist_arr_valid);

  // active MACs of the slot on the outputs
  a_macs :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      int'(dist_regs_macs) ==
      (dist_arr_valid ? $countones(
      dist_arr_row_act
  ) * $countones(
      dist_arr_col_act
  ) : 0))
  else $error("qn_dist: dist_regs_macs differs from the slot");

  // The sequencers share the outputs through OR and select by their own valid bits, so at most
  // one drives each group and an idle one holds its activity bits low.
  a_one_slot :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(cv_arr_valid && wg_arr_valid))
  else $error("qn_dist: two sequencers issue the same slot");

  a_idle_lanes_conv :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !cv_arr_valid |-> !cv_arr_last && cv_arr_row_act == '0 && cv_arr_col_act == '0)
  else $error("qn_dist: idle convolution path drives lanes");

  a_idle_lanes_wgrad :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !wg_arr_valid |-> !wg_arr_last && wg_arr_row_act == '0 && wg_arr_col_act == '0)
  else $error("qn_dist: idle weight-gradient sequencer drives lanes");

  a_one_desc :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(cv_desc_valid && wg_desc_valid))
  else $error("qn_dist: two sequencers offer a descriptor");

  a_one_pre :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(cv_arr_pre_valid && wg_arr_pre_valid))
  else $error("qn_dist: two sequencers offer a preload");

  a_one_spend :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(cv_credit_spend && wg_spend));

  // read ports change hands only between commands, with nothing in flight
  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (cv_rd_req & wg_rd_req) == 2'b00 && (wg_rd_req == 2'b00 || rows_idle))
  else $error("qn_dist: read port shared between sequencers");

  // every return has an owner in the grant record
  a_return_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (cv_ret_valid | wg_ret_valid | fc_ret_valid) == spad_dist_rd_valid)
  else $error("qn_dist: read return without a grant record");

  // The grant record holds one owner per port, and a weight-gradient marker takes a slot in it
  // without a grant, so it must never meet a grant of another sequencer.
  a_record_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      (wg_rd_issue & (cv_rd_gnt | fc_rd_gnt)) == 2'b00)
  else $error("qn_dist: two sequencers enter the grant record on one port");

  // Kernel and preload words are read on port 0 only, so that they return in order.
  a_conv_port1_kinds :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      cv_ret_valid[1] |-> cv_ret_tag[RET_TAG_W+CONV_KIND+:CONV_KIND_W] == CONV_KIND_ROW ||
      cv_ret_tag[RET_TAG_W+CONV_KIND+:CONV_KIND_W] == CONV_KIND_TRANS)
  else $error("qn_dist: convolution kernel or preload word returned on port 1");

  a_wgrad_returns :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) wg_ret_expect == wg_ret_valid)
  else $error("qn_dist: weight-gradient return tags differ from the grant record");

  a_wgrad_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) wg_done |-> dist_regs_busy)
  else $error("qn_dist: weight-gradient completion without a command");

  a_wgrad_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !dist_regs_busy && !$past(dist_regs_busy) |-> wg_idle && wg_rd_req == 2'b00)
  else $error("qn_dist: weight-gradient sequencer works without a command");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dist qn_dist_chk #(
    .N        (N),
    .AW       (AW),
    .TAG_W    (TAG_W),
    .RET_TAG_W(CONV_TAG_W)
) u_chk (.*);
