// Slot issue in quads.
// Every group record becomes K quads of four slots, one per (channel, ky, kx), and a quad always
// starts at a phase-0 slot, so phase p of a block lands in a phase-p slot. A quad starts only when
// its kernel word, its staging buffer (first quad of a group) and, at a block end, the chain credit
// and a free descriptor register are there. Otherwise its four slots stay idle. After the first
// quad the column lanes come from one window register per phase that slides by one column.
module qn_dist_issue #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TAG_W = 3
) (
    input wire clk,
    input wire rst_n,

    // group records
    input  wire                   info_push,
    output wire                   info_ready,
    input  wire [          N-1:0] grp_row_act,
    input  wire [$clog2(N+1)-1:0] grp_row_cnt,
    input  wire [          N-1:0] grp_out_mask,
    input  wire [            3:0] grp_kmax,
    input  wire [            3:0] grp_klane,
    input  wire                   grp_blk_last,
    input  wire                   grp_cmd_last,
    input  wire [         AW-1:0] grp_desc_base,
    input  wire [         AW-1:0] grp_desc_row_stride,
    input  wire [         AW-1:0] grp_desc_phase_stride,
    input  wire                   grp_desc_fp32,
    input  wire [            1:0] grp_desc_words,
    input  wire [            4:0] grp_desc_rows,
    input  wire [            2:0] grp_desc_phases,
    input  wire [            4:0] grp_desc_cols,
    input  wire [            1:0] grp_desc_lane_tile,
    input  wire                   grp_desc_complete,
    input  wire                   grp_desc_grad,
    input  wire [      TAG_W-1:0] grp_desc_tag,
    input  wire                   grp_desc_discard,
    input  wire                   grp_no_kern,
    input  wire                   grp_pre_arm,

    // staging buffers
    input  wire                 stg_complete,
    output wire [          1:0] stg_phase,
    input  wire [(N+16)*16-1:0] stg_win_data,
    input  wire [     N+16-1:0] stg_win_valid,
    output wire                 stg_release,

    // kernel words
    input  wire              kern_valid,
    input  wire [WORD_W-1:0] kern_word,
    output wire              kern_pop,

    // array slots
    output reg                  dist_arr_valid,
    output wire                 dist_arr_mode,
    output reg                  dist_arr_last,
    output reg  [     N*16-1:0] dist_arr_row_data,
    output reg  [        N-1:0] dist_arr_row_act,
    output reg  [     N*16-1:0] dist_arr_col_data,
    output reg  [        N-1:0] dist_arr_col_act,
    output wire                 dist_arr_stat_load,
    output wire [$clog2(N)-1:0] dist_arr_stat_row,
    output wire                 dist_arr_pre_valid,
    output wire [     N*32-1:0] dist_arr_pre_data,
    output wire [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // preload stream
    input  wire            pre_vec_valid,
    input  wire [N*32-1:0] pre_vec_data,
    input  wire [   N-1:0] pre_vec_full,
    output wire            pre_vec_pop,
    input  wire            pre_stream_left,

    // writeback descriptors
    output reg              dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output reg  [   AW-1:0] dist_wb_desc_base,
    output reg  [   AW-1:0] dist_wb_desc_row_stride,
    output reg  [   AW-1:0] dist_wb_desc_phase_stride,
    output reg              dist_wb_desc_fp32,
    output reg  [      1:0] dist_wb_desc_words,
    output reg  [      4:0] dist_wb_desc_rows,
    output reg  [      2:0] dist_wb_desc_phases,
    output reg  [      4:0] dist_wb_desc_cols,
    output reg  [      1:0] dist_wb_desc_lane_tile,
    output reg              dist_wb_desc_complete,
    output wire             dist_wb_desc_combine,
    output wire             dist_wb_desc_transpose,
    output reg              dist_wb_desc_discard,
    output reg              dist_wb_desc_grad,
    output reg              dist_wb_desc_last,
    output reg  [TAG_W-1:0] dist_wb_desc_tag,

    output reg [$clog2(N*N+1)-1:0] dist_regs_macs,

    // shared slot rotation and chain credit of qn_dist
    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,
    output reg        cmd_done,
    output wire       idle
);

  `include "qn_params.vh"

  localparam integer CNT_W = $clog2(N + 1);
  localparam integer MAC_W = $clog2(N * N + 1);
  localparam integer WINDOW_LANES = N + 16;
  localparam integer INFO_DEPTH = 4;

  // group info queue
  localparam integer I_ROW_ACT = 0;
  localparam integer I_ROW_CNT = I_ROW_ACT + N;
  localparam integer I_OUT_MASK = I_ROW_CNT + CNT_W;
  localparam integer I_KMAX = I_OUT_MASK + N;
  localparam integer I_KLANE = I_KMAX + 4;
  localparam integer I_BLK_LAST = I_KLANE + 4;
  localparam integer I_CMD_LAST = I_BLK_LAST + 1;
  localparam integer I_BASE = I_CMD_LAST + 1;
  localparam integer I_ROW_STRIDE = I_BASE + AW;
  localparam integer I_PHASE_STRIDE = I_ROW_STRIDE + AW;
  localparam integer I_FP32 = I_PHASE_STRIDE + AW;
  localparam integer I_WORDS = I_FP32 + 1;
  localparam integer I_ROWS = I_WORDS + 2;
  localparam integer I_PHASES = I_ROWS + 5;
  localparam integer I_COLS = I_PHASES + 3;
  localparam integer I_LANE_TILE = I_COLS + 5;
  localparam integer I_COMPLETE = I_LANE_TILE + 2;
  localparam integer I_GRAD = I_COMPLETE + 1;
  localparam integer I_TAG = I_GRAD + 1;
  localparam integer I_DISCARD = I_TAG + TAG_W;
  localparam integer I_NO_KERN = I_DISCARD + 1;
  localparam integer I_PRE_ARM = I_NO_KERN + 1;
  localparam integer INFO_W = I_PRE_ARM + 1;

  wire [INFO_W-1:0] info_in = {
    grp_pre_arm,
    grp_no_kern,
    grp_desc_discard,
    grp_desc_tag,
    grp_desc_grad,
    grp_desc_complete,
    grp_desc_lane_tile,
    grp_desc_cols,
    grp_desc_phases,
    grp_desc_rows,
    grp_desc_words,
    grp_desc_fp32,
    grp_desc_phase_stride,
    grp_desc_row_stride,
    grp_desc_base,
    grp_cmd_last,
    grp_blk_last,
    grp_klane,
    grp_kmax,
    grp_out_mask,
    grp_row_cnt,
    grp_row_act
  };
  wire [INFO_W-1:0] info;
  wire info_valid;
  wire info_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the queue is sized so that it never limits the fetcher, its fill is not needed
  wire [$clog2(INFO_DEPTH+1)-1:0] info_count;
  // verilator lint_on UNUSEDSIGNAL

  qn_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_ready),
      .push_data (info_in),
      .pop_valid (info_valid),
      .pop_ready (info_pop),
      .pop_data  (info),
      .count     (info_count)
  );

  wire [N-1:0] i_row_act = info[I_ROW_ACT+:N];
  wire [CNT_W-1:0] i_row_cnt = info[I_ROW_CNT+:CNT_W];
  wire [N-1:0] i_out_mask = info[I_OUT_MASK+:N];
  wire [3:0] i_kmax = info[I_KMAX+:4];
  wire [3:0] i_klane = info[I_KLANE+:4];
  wire i_blk_last = info[I_BLK_LAST];
  wire i_cmd_last = info[I_CMD_LAST];

  // quad state
  reg quad;
  reg [3:0] kx;
  wire [1:0] next_phase = slot_phase + 2'd1;
  wire quad_start = (next_phase == 2'd0);
  wire quad_end = (next_phase == 2'd3) && quad;
  wire block_end = i_blk_last && (kx == i_kmax);
  wire i_no_kern = info[I_NO_KERN];
  wire go = quad_start && info_valid && (kern_valid || i_no_kern) &&
      (kx != 4'd0 || stg_complete) && (!block_end || (chain_credit && !dist_wb_desc_valid));
  wire slot_on = quad_start ? go : quad;
  wire spend = go && block_end;

  assign credit_spend = spend;

  assign info_pop = quad_end && (kx == i_kmax);
  assign stg_release = quad_end && (kx == 4'd0);
  assign kern_pop = go && !i_no_kern;
  assign stg_phase = next_phase;

  // column source, staging for kx = 0 and the sliding window after
  reg [WINDOW_LANES*16-1:0] window_data[0:QN_PHASES-1];
  reg [WINDOW_LANES-1:0] window_valid[0:QN_PHASES-1];
  wire from_staging = (kx == 4'd0);
  wire [WINDOW_LANES*16-1:0] source_data = from_staging ? stg_win_data : window_data[next_phase];
  wire [WINDOW_LANES-1:0] source_valid = from_staging ? stg_win_valid : window_valid[next_phase];
  wire [N-1:0] col_act_next = source_valid[N-1:0] & i_out_mask;

  // row lanes from the kernel word
  wire [N*16-1:0] kernel_lanes;

  generate
    if (N * 16 == WORD_W) begin : g_full_word
      wire unused_klane = ^i_klane;
      assign kernel_lanes = kern_word;
    end else begin : g_part_word
      assign kernel_lanes = kern_word[{i_klane, 4'd0}+:N*16];
    end
  endgenerate

  // active MACs
  reg [CNT_W-1:0] column_count;
  integer c;
  always @* begin
    column_count = {CNT_W{1'b0}};
    for (c = 0; c < N; c = c + 1)
    column_count = column_count + {{(CNT_W - 1) {1'b0}}, col_act_next[c]};
  end
  wire [MAC_W-1:0] macs_next = {{(MAC_W - CNT_W) {1'b0}}, i_row_cnt} *
      {{(MAC_W - CNT_W) {1'b0}}, column_count};

  // slot registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_arr_valid <= 1'b0;
      dist_arr_last <= 1'b0;
      dist_arr_row_act <= {N{1'b0}};
      dist_arr_col_act <= {N{1'b0}};
      dist_regs_macs <= {MAC_W{1'b0}};
      quad <= 1'b0;
      kx <= 4'd0;
      cmd_done <= 1'b0;
    end else begin
      cmd_done <= 1'b0;
      dist_arr_valid <= slot_on;
      dist_arr_last <= slot_on && block_end;
      dist_arr_row_act <= slot_on ? i_row_act : {N{1'b0}};
      dist_arr_col_act <= slot_on ? col_act_next : {N{1'b0}};
      dist_regs_macs <= slot_on ? macs_next : {MAC_W{1'b0}};
      if (quad_start) quad <= go;
      if (quad_end) begin
        quad <= 1'b0;
        cmd_done <= block_end && i_cmd_last;
        kx <= (kx == i_kmax) ? 4'd0 : kx + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (go) dist_arr_row_data <= kernel_lanes;
    if (slot_on) begin
      dist_arr_col_data <= source_data[N*16-1:0];
      window_data[next_phase] <= source_data >> 16;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid[0] <= {WINDOW_LANES{1'b0}};
      window_valid[1] <= {WINDOW_LANES{1'b0}};
      window_valid[2] <= {WINDOW_LANES{1'b0}};
      window_valid[3] <= {WINDOW_LANES{1'b0}};
    end else if (slot_on) begin
      window_valid[next_phase] <= source_valid >> 1;
    end
  end

  // preload feed
  /* verilator lint_off PINCONNECTEMPTY */
  qn_dist_preload #(
      .N(N)
  ) u_preload (
      .clk               (clk),
      .rst_n             (rst_n),
      .swap              (spend),
      .arm               (info[I_PRE_ARM]),
      .pre_vec_valid     (pre_vec_valid),
      .pre_vec_data      (pre_vec_data),
      .pre_vec_full      (pre_vec_full),
      .pre_vec_pop       (pre_vec_pop),
      .pre_stream_left   (pre_stream_left),
      .dist_arr_pre_valid(dist_arr_pre_valid),
      .dist_arr_pre_data (dist_arr_pre_data),
      .dist_arr_pre_full (dist_arr_pre_full),
      .arr_dist_pre_ready(arr_dist_pre_ready),
      .chain_fed         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dist_arr_mode = 1'b0;
  assign dist_arr_stat_load = 1'b0;
  assign dist_arr_stat_row = {$clog2(N) {1'b0}};

  // descriptor register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_wb_desc_valid <= 1'b0;
    else if (spend) dist_wb_desc_valid <= 1'b1;
    else if (wb_dist_desc_ready) dist_wb_desc_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (spend) begin
      dist_wb_desc_base <= info[I_BASE+:AW];
      dist_wb_desc_row_stride <= info[I_ROW_STRIDE+:AW];
      dist_wb_desc_phase_stride <= info[I_PHASE_STRIDE+:AW];
      dist_wb_desc_fp32 <= info[I_FP32];
      dist_wb_desc_words <= info[I_WORDS+:2];
      dist_wb_desc_rows <= info[I_ROWS+:5];
      dist_wb_desc_phases <= info[I_PHASES+:3];
      dist_wb_desc_cols <= info[I_COLS+:5];
      dist_wb_desc_lane_tile <= info[I_LANE_TILE+:2];
      dist_wb_desc_complete <= info[I_COMPLETE];
      dist_wb_desc_grad <= info[I_GRAD];
      dist_wb_desc_last <= i_cmd_last;
      dist_wb_desc_tag <= info[I_TAG+:TAG_W];
      dist_wb_desc_discard <= info[I_DISCARD];
    end
  end

  assign dist_wb_desc_combine = 1'b0;
  assign dist_wb_desc_transpose = 1'b0;
  assign idle = !info_valid && !quad;

endmodule
