// Slot side of the fully connected sequencer.
// Records from qn_dist_fc become slots: FC_FWD features go out in quads of four, so feature i lands
// in phase i mod 4, and the last quad of a block carries the four last slots. FC_BWD first loads
// the stationary registers one PE row a slot and then sends one mode B slot per feature, each a
// last slot, after the writeback has room for the whole output word column.
module qn_dist_fc_slot #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 42 + 2 * N + AW
) (
    input wire clk,
    input wire rst_n,

    input wire owner,

    input wire             cst_fwd,
    input wire             cst_acc,
    input wire             cst_fp32,
    input wire [TAG_W-1:0] cst_tag,

    // records and buffer fills
    input  wire                   rec_push,
    output wire                   rec_ready,
    input  wire [      REC_W-1:0] rec_data,
    input  wire [            1:0] bank_ready,
    input  wire                   ret_row_valid,
    input  wire [$clog2(2*N)-1:0] ret_row_index,
    input  wire                   ret_col_valid,
    input  wire [            1:0] ret_col_dest,
    input  wire [$clog2(2*N)-1:0] ret_col_index,
    input  wire [   2*WORD_W-1:0] ret_data,

    input  wire                   pre_loaded,
    input  wire                   pre_more,
    input  wire [$clog2(N+1)-1:0] pre_rows,
    input  wire [$clog2(N+1)-1:0] pre_cols,
    input  wire                   pre_upper,
    output wire                   pre_release,
    input  wire                   reader_idle,

    // slot rotation and chain credit
    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,

    // array
    output reg                  dist_arr_valid,
    output reg                  dist_arr_mode,
    output reg                  dist_arr_last,
    output reg  [     N*16-1:0] dist_arr_row_data,
    output reg  [        N-1:0] dist_arr_row_act,
    output reg  [     N*16-1:0] dist_arr_col_data,
    output reg  [        N-1:0] dist_arr_col_act,
    output reg                  dist_arr_stat_load,
    output reg  [$clog2(N)-1:0] dist_arr_stat_row,
    output wire                 dist_arr_pre_valid,
    output wire [     N*32-1:0] dist_arr_pre_data,
    output wire [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // mode A descriptors
    output reg              dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output reg  [   AW-1:0] dist_wb_desc_base,
    output reg  [   AW-1:0] dist_wb_desc_row_stride,
    output reg              dist_wb_desc_fp32,
    output reg  [      1:0] dist_wb_desc_words,
    output reg  [      4:0] dist_wb_desc_rows,
    output reg  [      4:0] dist_wb_desc_cols,
    output reg  [      1:0] dist_wb_desc_lane_tile,
    output reg              dist_wb_desc_complete,
    output reg              dist_wb_desc_discard,
    output reg              dist_wb_desc_last,
    output reg  [TAG_W-1:0] dist_wb_desc_tag,

    // mode B word columns and partial sums for the writeback
    output reg               dist_wb_b_valid,
    output reg               dist_wb_b_head,
    output reg  [    AW-1:0] dist_wb_b_base,
    output reg  [       7:0] dist_wb_b_stride,
    output reg  [       4:0] dist_wb_b_feats,
    output reg  [       4:0] dist_wb_b_cols,
    output reg  [       1:0] dist_wb_b_groups,
    output reg               dist_wb_b_fp32,
    output reg               dist_wb_b_acc,
    output reg               dist_wb_b_last,
    output reg  [ TAG_W-1:0] dist_wb_b_tag,
    output reg  [WORD_W-1:0] dist_wb_b_data,
    input  wire              wb_dist_b_credit,

    output reg  [$clog2(N*N+1)-1:0] dist_regs_macs,
    output reg                      cmd_done,
    output wire                     idle
);

  `include "qn_params.vh"
  `include "qn_dist_fc_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer MAC_W = $clog2(N * N + 1);
  localparam integer POSITION_W = FC_FEATURES_W;
  localparam integer CHAIN_LEN = QN_PHASES * N;
  localparam integer PRELOAD_INDEX_W = $clog2(CHAIN_LEN);
  localparam [31:0] CHAIN_LAST = CHAIN_LEN - 1;
  localparam [PRELOAD_INDEX_W-1:0] PRELOAD_LAST = CHAIN_LAST[PRELOAD_INDEX_W-1:0];
  localparam integer COLUMN_CREDITS = 2;
  localparam [1:0] COLUMN_CREDITS_INIT = COLUMN_CREDITS[1:0];
  localparam [POSITION_W-1:0] QUAD_MASK = 5'b11100;
  localparam [POSITION_W-1:0] WORD_LAST = 5'd15;
  // Mode A slots may follow the last mode B slot only after the column trees have emptied.
  localparam integer MODE_B_SETTLE = 4 * LOGN + 1;
  localparam integer SETTLE_W = $clog2(MODE_B_SETTLE + 1);
  localparam [SETTLE_W-1:0] SETTLE_INIT = MODE_B_SETTLE[SETTLE_W-1:0];

  // record queue, one entry per buffer bank
  wire head_valid;
  wire [REC_W-1:0] head;
  wire rec_pop;
  reg head_bank;

  /* verilator lint_off PINCONNECTEMPTY */
  qn_fifo #(
      .WIDTH(REC_W),
      .DEPTH(2)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rec_push),
      .push_ready(rec_ready),
      .push_data (rec_data),
      .pop_valid (head_valid),
      .pop_ready (rec_pop),
      .pop_data  (head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [FC_KIND_W-1:0] head_kind = head[FC_KIND+:FC_KIND_W];
  wire head_arm = head[FC_ARM];
  wire head_step_last = head[FC_STEP_LAST];
  wire head_final_word = head[FC_FINAL_WORD];
  wire [FC_FEATURES_W-1:0] head_features = head[FC_FEATURES+:FC_FEATURES_W];
  wire [N-1:0] head_row_mask = head[FC_ROW_MASK+:N];
  wire [N-1:0] head_col_mask = head[FC_COL_MASK+:N];
  wire [FC_STAT_LANE_W-1:0] head_stat_lane = head[FC_STAT_LANE+:FC_STAT_LANE_W];
  wire [FC_COUNT_W-1:0] head_row_count = head[FC_ROW_COUNT+:FC_COUNT_W];
  wire [FC_COUNT_W-1:0] head_col_count = head[FC_COL_COUNT+:FC_COUNT_W];
  wire [AW-1:0] head_base = head[FC_BASE+:AW];
  wire [FC_WORDS_W-1:0] head_words = head[FC_WORDS+:FC_WORDS_W];
  wire [FC_LANE_TILE_W-1:0] head_lane_tile = head[FC_LANE_TILE+:FC_LANE_TILE_W];
  wire head_complete = head[FC_COMPLETE];
  wire head_first = head[FC_FIRST];
  wire [1:0] head_groups = head[FC_GROUPS+:2];
  wire [FC_STRIDE_W-1:0] head_stride = head[FC_STRIDE+:FC_STRIDE_W];
  wire head_column_last = head[FC_COLUMN_LAST];
  wire loaded = head_valid && bank_ready[head_bank];

  // Buffers. A slot takes one lane from each of N words, so every word is a register of its own.
  localparam integer BUF_WORDS = 2 * N;

  wire [BUF_WORDS*WORD_W-1:0] row_buf;
  wire [BUF_WORDS*WORD_W-1:0] col_buf;
  wire [BUF_WORDS*WORD_W-1:0] pre_buf;

  genvar word;
  generate
    for (word = 0; word < BUF_WORDS; word = word + 1) begin : g_word
      reg [WORD_W-1:0] row_word;
      reg [WORD_W-1:0] col_word;
      reg [WORD_W-1:0] pre_word;

      always @(posedge clk) begin
        if (ret_row_valid && ret_row_index == word) row_word <= ret_data[0+:WORD_W];
        if (ret_col_valid && ret_col_dest == FC_DEST_COL && ret_col_index == word)
          col_word <= ret_data[WORD_W+:WORD_W];
        if (ret_col_valid && ret_col_dest == FC_DEST_PRE && ret_col_index == word)
          pre_word <= ret_data[WORD_W+:WORD_W];
      end

      assign row_buf[word*WORD_W+:WORD_W] = row_word;
      assign col_buf[word*WORD_W+:WORD_W] = col_word;
      assign pre_buf[word*WORD_W+:WORD_W] = pre_word;
    end
  endgenerate

  // position inside the record
  reg [POSITION_W-1:0] position;
  reg in_quad;
  reg quad_last;
  reg [SETTLE_W-1:0] settle;
  reg header_sent;
  reg [1:0] column_credit;
  reg end_pending;
  wire chain_fed;

  wire [1:0] next_phase = slot_phase + 2'd1;
  wire quad_start = (next_phase == 2'd0);
  wire word_return = ret_col_valid && (ret_col_dest == FC_DEST_WORD);
  wire [POSITION_W-1:0] final_quad = (head_features - 1'b1) & QUAD_MASK;
  wire in_final_quad = head_final_word && (position == final_quad);
  wire desc_free = !dist_wb_desc_valid;
  wire block_room = chain_credit && desc_free;
  wire mode_b_ok = dist_arr_mode || (chain_credit && chain_fed);
  wire is_fwd = head_valid && (head_kind == FC_KIND_FWD);
  wire is_bwd = head_valid && (head_kind == FC_KIND_BWD);

  wire mode_a_ok = owner && !in_quad && quad_start && (settle == {SETTLE_W{1'b0}});
  wire fwd_start = mode_a_ok && is_fwd && loaded && (!in_final_quad || block_room);
  wire discard_start = mode_a_ok && head_valid && (head_kind == FC_KIND_DISCARD) && block_room;
  wire stat_go = owner && head_valid && (head_kind == FC_KIND_STAT) && loaded;
  wire header_go = owner && is_bwd && head_first && !header_sent &&
      (column_credit != 2'd0) && !word_return;
  wire bwd_go = owner && is_bwd && loaded && (header_sent || !head_first) && mode_b_ok;
  wire quad_go = in_quad || fwd_start || discard_start;
  wire spend = (fwd_start && in_final_quad) || discard_start;

  assign credit_spend = spend;

  wire quad_done = in_quad && (next_phase == 2'd3);
  wire fwd_done = quad_done && (head_kind == FC_KIND_DISCARD || quad_last ||
      (position == WORD_LAST));
  wire stat_done = stat_go && (position == head_row_count - 1'b1);
  wire bwd_done = bwd_go && (position == head_features - 1'b1);

  assign rec_pop = fwd_done || stat_done || bwd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position <= {POSITION_W{1'b0}};
      in_quad <= 1'b0;
      quad_last <= 1'b0;
      head_bank <= 1'b0;
      header_sent <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
      column_credit <= COLUMN_CREDITS_INIT;
      end_pending <= 1'b0;
      cmd_done <= 1'b0;
    end else begin
      if (rec_pop) begin
        position <= {POSITION_W{1'b0}};
        head_bank <= !head_bank;
        header_sent <= 1'b0;
      end else if (quad_go || stat_go || bwd_go) begin
        position <= position + 1'b1;
      end

      if (fwd_start || discard_start) begin
        in_quad   <= 1'b1;
        quad_last <= discard_start || in_final_quad;
      end else if (quad_done) begin
        in_quad <= 1'b0;
      end

      if (header_go) header_sent <= 1'b1;
      column_credit <= column_credit - {1'b0, header_go} + {1'b0, wb_dist_b_credit};

      if (bwd_go) settle <= SETTLE_INIT;
      else if (settle != {SETTLE_W{1'b0}}) settle <= settle - 1'b1;

      if (rec_pop && head_step_last) end_pending <= 1'b1;
      else if (cmd_done) end_pending <= 1'b0;
      cmd_done <= end_pending && !cmd_done && reader_idle && settle == {SETTLE_W{1'b0}} &&
          !head_valid && !in_quad;
    end
  end

  // slot contents
  wire [3:0] lane_index = (head_kind == FC_KIND_STAT) ? head_stat_lane + position[3:0] :
      position[3:0];
  wire feature_on = (position < head_features) &&
      (head_kind == FC_KIND_FWD || head_kind == FC_KIND_BWD);
  wire [N*16-1:0] next_row_data;
  wire [N*16-1:0] next_col_data;

  // Slot lane i only ever reads word i of one of the two banks. We pick the word by bank and then
  // the lane, because a select over the whole buffer grew into a shifter of 8,192 bits per lane.
  genvar lane;
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_slot_lane
      wire [WORD_W-1:0] row_source = head_bank ? row_buf[(N+lane)*WORD_W+:WORD_W] :
          row_buf[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] col_source = head_bank ? col_buf[(N+lane)*WORD_W+:WORD_W] :
          col_buf[lane*WORD_W+:WORD_W];
      assign next_row_data[lane*16+:16] = row_source[lane_index*16+:16];
      assign next_col_data[lane*16+:16] = col_source[lane_index*16+:16];
    end
  endgenerate

  wire slot_on = quad_go || bwd_go;
  wire lanes_on = slot_on && feature_on && (head_kind != FC_KIND_DISCARD);
  wire [N-1:0] next_row_act = lanes_on ? head_row_mask : {N{1'b0}};
  wire [N-1:0] next_col_act = lanes_on ? head_col_mask : {N{1'b0}};

  function [CNT_W-1:0] count_ones;
    input [N-1:0] bits;
    integer i;
    begin
      count_ones = {CNT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) count_ones = count_ones + {{(CNT_W - 1) {1'b0}}, bits[i]};
    end
  endfunction

  wire [MAC_W-1:0] next_macs = count_ones(next_row_act) * count_ones(next_col_act);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_arr_valid     <= 1'b0;
      dist_arr_mode      <= 1'b0;
      dist_arr_last      <= 1'b0;
      dist_arr_row_act   <= {N{1'b0}};
      dist_arr_col_act   <= {N{1'b0}};
      dist_arr_stat_load <= 1'b0;
      dist_regs_macs     <= {MAC_W{1'b0}};
    end else begin
      dist_arr_valid <= slot_on;
      dist_arr_last <= (quad_go && (in_quad ? quad_last : (discard_start || in_final_quad))) ||
          bwd_go;
      dist_arr_row_act <= next_row_act;
      dist_arr_col_act <= next_col_act;
      dist_arr_stat_load <= stat_go;
      dist_regs_macs <= slot_on ? next_macs : {MAC_W{1'b0}};
      if (!owner || fwd_start || discard_start) dist_arr_mode <= 1'b0;
      else if (bwd_go) dist_arr_mode <= 1'b1;
    end
  end

  always @(posedge clk) begin
    dist_arr_row_data <= next_row_data;
    dist_arr_col_data <= next_col_data;
    dist_arr_stat_row <= position[LOGN-1:0];
  end

  // Preloads. The first discard group of an accumulating FC_FWD arms the feed, and from then on
  // every block takes its vectors from the words at C once the read side has loaded them.
  reg [PRELOAD_INDEX_W-1:0] preload_index;
  wire preload_pop;
  wire unit_end = preload_pop && (preload_index == PRELOAD_LAST);

  assign pre_release = unit_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) preload_index <= {PRELOAD_INDEX_W{1'b0}};
    else if (preload_pop) preload_index <= preload_index + 1'b1;
  end

  // vector k of a block is (row N-1-k/4, phase 3-k%4), and only phase 0 carries the value at C
  wire [LOGN-1:0] preload_row = ~preload_index[PRELOAD_INDEX_W-1:2];
  wire preload_real = (preload_index[1:0] == 2'b11) && ({1'b0, preload_row} < pre_rows);
  wire [3:0] preload_row_wide = {{(4 - LOGN) {1'b0}}, preload_row};
  wire [2:0] preload_lane = (N >= 16) ? preload_row_wide[2:0] :
      ({pre_upper, 2'b00} | {1'b0, preload_row_wide[1:0]});
  wire preload_half = (N >= 16) && preload_row_wide[3];
  wire [N*32-1:0] preload_data;
  wire [N-1:0] preload_full;

  // lane i reads word 2i or 2i + 1
  generate
    for (lane = 0; lane < N; lane = lane + 1) begin : g_preload_lane
      wire [WORD_W-1:0] pre_source = preload_half ? pre_buf[(2*lane+1)*WORD_W+:WORD_W] :
          pre_buf[2*lane*WORD_W+:WORD_W];
      assign preload_data[lane*32+:32] = preload_real ? pre_source[preload_lane*32+:32] : 32'd0;
      assign preload_full[lane] = preload_real && (lane < pre_cols);
    end
  endgenerate

  // The feed stays armed until the last vector of the last unit at C has gone out.
  qn_dist_preload #(
      .N(N)
  ) u_preload (
      .clk               (clk),
      .rst_n             (rst_n),
      .swap              (spend),
      .arm               (discard_start && head_arm),
      .pre_vec_valid     (pre_loaded),
      .pre_vec_data      (preload_data),
      .pre_vec_full      (preload_full),
      .pre_vec_pop       (preload_pop),
      .pre_stream_left   (pre_more || !unit_end),
      .dist_arr_pre_valid(dist_arr_pre_valid),
      .dist_arr_pre_data (dist_arr_pre_data),
      .dist_arr_pre_full (dist_arr_pre_full),
      .arr_dist_pre_ready(arr_dist_pre_ready),
      .chain_fed         (chain_fed)
  );

  // descriptor register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_wb_desc_valid <= 1'b0;
    else if (spend) dist_wb_desc_valid <= 1'b1;
    else if (wb_dist_desc_ready) dist_wb_desc_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (spend) begin
      dist_wb_desc_base       <= head_base;
      dist_wb_desc_row_stride <= {{(AW - 8) {1'b0}}, head_stride};
      dist_wb_desc_fp32       <= cst_fp32;
      dist_wb_desc_words      <= head_words;
      dist_wb_desc_rows       <= head_row_count;
      dist_wb_desc_cols       <= head_col_count;
      dist_wb_desc_lane_tile  <= discard_start ? 2'd0 : head_lane_tile;
      dist_wb_desc_complete   <= discard_start || head_complete;
      dist_wb_desc_discard    <= discard_start;
      dist_wb_desc_last       <= !discard_start && head_step_last;
      dist_wb_desc_tag        <= cst_tag;
    end
  end

  // mode B channel, partial-sum words ahead of column headers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_wb_b_valid <= 1'b0;
      dist_wb_b_head  <= 1'b0;
    end else begin
      dist_wb_b_valid <= word_return || header_go;
      dist_wb_b_head  <= !word_return;
    end
  end

  always @(posedge clk) begin
    if (word_return) dist_wb_b_data <= ret_data[WORD_W+:WORD_W];
    if (header_go) begin
      dist_wb_b_base   <= head_base;
      dist_wb_b_stride <= head_stride;
      dist_wb_b_feats  <= head_features;
      dist_wb_b_cols   <= head_col_count;
      dist_wb_b_groups <= head_groups;
      dist_wb_b_fp32   <= cst_fp32;
      dist_wb_b_acc    <= cst_acc;
      dist_wb_b_last   <= head_column_last;
      dist_wb_b_tag    <= cst_tag;
    end
  end

  assign idle = !head_valid && !in_quad && !end_pending && settle == {SETTLE_W{1'b0}};

  // verilator lint_off UNUSEDSIGNAL
  wire unused = &{1'b0, cst_fwd};
  // verilator lint_on UNUSEDSIGNAL

endmodule
