// Slot issue of the weight-gradient sequencer.
// Column lanes come from a chain of slot registers, the skewed window, which shifts once per
// output position and takes a new input value at the last kx tap of every (ci, ky) group. A full
// pass shows one position per quad, four slots of 16 columns each, and the split last pass one
// position per slot in phase q mod 4. Every block closes with a quad of last slots.
module qn_dist_wgrad_issue #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire restart,

    // command constants
    input wire [      4:0] cst_k,
    input wire [      6:0] cst_oh,
    input wire [      6:0] cst_ow,
    input wire [      6:0] cst_w,
    input wire [      2:0] cst_r,
    input wire [      2:0] cst_pl,
    input wire [      2:0] cst_pr,
    input wire [TAG_W-1:0] cst_tag,

    // block records
    input  wire             rec_valid,
    input  wire [REC_W-1:0] rec,
    output wire             rec_pop,

    // input feed streams
    input  wire [(4*N+1)*16-1:0] feed_head_data,
    input  wire [     4*N+1-1:0] feed_head_valid,
    input  wire                  feed_next_full,
    input  wire                  feed_primed,
    output wire                  feed_advance,
    output wire                  feed_shift,

    // error streams
    input  wire [N*16-1:0] err_head_data,
    input  wire            err_next_full,
    input  wire            err_primed,
    output wire            err_advance,
    output wire            err_shift,

    // array slots
    output reg                  dist_arr_valid,
    output reg                  dist_arr_last,
    output reg  [     N*16-1:0] dist_arr_row_data,
    output reg  [        N-1:0] dist_arr_row_act,
    output reg  [     N*16-1:0] dist_arr_col_data,
    output reg  [        N-1:0] dist_arr_col_act,
    output wire                 dist_arr_pre_valid,
    output wire [     N*32-1:0] dist_arr_pre_data,
    output wire [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // preload vectors
    input  wire            pre_vec_valid,
    input  wire [N*32-1:0] pre_vec_data,
    input  wire [   N-1:0] pre_vec_full,
    output wire            pre_vec_pop,
    input  wire            pre_stream_left,

    // writeback descriptors
    output reg              dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output reg  [   AW-1:0] dist_wb_desc_base,
    output reg  [      4:0] dist_wb_desc_rows,
    output reg  [      2:0] dist_wb_desc_phases,
    output reg  [      4:0] dist_wb_desc_cols,
    output reg  [      1:0] dist_wb_desc_lane_tile,
    output reg              dist_wb_desc_complete,
    output reg              dist_wb_desc_combine,
    output reg              dist_wb_desc_discard,
    output reg              dist_wb_desc_last,
    output reg  [TAG_W-1:0] dist_wb_desc_tag,

    output reg [$clog2(N*N+1)-1:0] dist_regs_macs,

    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,
    output reg        cmd_done,
    output wire       idle
);

  `include "qn_params.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer NW = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam integer CHAIN = SLOTS + 15;
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer MAC_W = $clog2(N * N + 1);

  // record fields
  wire [SLOTS-1:0] r_fmask = rec[R_FMASK+:SLOTS];
  wire r_tail = rec[R_TAIL];
  wire [3:0] r_tail_off = rec[R_TAIL_OFF+:4];
  wire [6:0] r_slots = rec[R_SLOTS+:7];
  wire r_split = rec[R_SPLIT];
  wire [4:0] r_rows = rec[R_ROWS+:5];
  wire r_discard = rec[R_DISCARD];
  wire r_arm = rec[R_ARM];
  wire r_last = rec[R_LAST];
  wire r_stream_last = rec[R_STREAM_LAST];

  // block state
  reg loaded;
  reg pos_done;
  reg [6:0] ox;
  reg [6:0] oy;
  reg [1:0] qm;
  reg [4:0] pops_due;
  reg quad;
  reg swap;

  wire [1:0] next_phase = slot_phase + 2'd1;
  wire quad_start = (next_phase == 2'd0);
  wire quad_end = (next_phase == 2'd3);
  wire row_end = (ox == cst_ow - 7'd1);
  wire blk_end = row_end && (oy == cst_oh - 7'd1);

  // error stream step after a position
  wire err_word_end = (ox[3:0] == 4'hF) || row_end;
  wire err_final = r_stream_last && blk_end;
  wire err_ok = !err_word_end || err_final || err_next_full;
  wire no_positions = r_discard || (r_rows == 5'd0);
  wire data_ok = loaded && !pos_done && !no_positions && (pops_due == 5'd0) && feed_primed &&
      err_primed && err_ok;

  // position issue
  wire full_go = !r_split && quad_start && data_ok;
  wire split_quad = r_split && quad_start && data_ok;
  wire split_on = r_split && (split_quad || (quad && !swap));
  wire split_go = split_on && data_ok && (qm == next_phase);
  wire pos_go = full_go || split_go;
  wire pos_end = r_split ? split_go : (quad && !swap && quad_end);

  // swap quad
  wire swap_go = quad_start && loaded && (pos_done || no_positions) && chain_credit &&
      !dist_wb_desc_valid;
  wire slot_on = full_go || split_quad || swap_go || quad;
  wire slot_last = swap_go || (quad && swap);

  assign credit_spend = swap_go;
  assign rec_pop = quad && swap && quad_end;

  // feed pops: one per position, K more before each output row
  reg signed [7:0] ix;
  reg [6:0] frow;
  wire signed [7:0] ix_end = $signed({1'b0, cst_w}) - 8'sd1 + $signed({5'd0, cst_pr});
  wire signed [7:0] ix_first = -$signed({5'd0, cst_pl});
  wire signed [7:0] word_top = $signed({1'b0, cst_r - 3'd1, 4'hF});
  wire signed [7:0] last_word = $signed({1'b0, cst_r - 3'd1, 4'h0});
  wire ix_in = (ix >= 8'sd0) && (ix < $signed({1'b0, cst_w}));
  wire ix_word = (ix >= 8'sd0) && (ix <= word_top);
  wire feed_word_end = ix_word && ((ix[3:0] == 4'hF) || (ix == ix_end));
  wire feed_final = r_stream_last && (frow == cst_oh - 7'd1) && (ix >= last_word);
  wire [4:0] pops_add = !pos_end ? 5'd0 : !row_end ? 5'd1 : (oy == cst_oh - 7'd1) ? 5'd0 : cst_k;
  wire [5:0] pops_want = {1'b0, pops_due} + {1'b0, pops_add};
  wire hold = !r_split && ((full_go || quad) && !quad_end);
  wire pop = (pops_want != 6'd0) && !hold && feed_primed &&
      (!feed_word_end || feed_final || feed_next_full);

  assign feed_advance = pop && feed_word_end;
  assign feed_shift = pop && !feed_word_end && ix_word;
  assign err_advance = pos_end && err_word_end;
  assign err_shift = pos_end && !err_word_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ix <= 8'sd0;
      frow <= 7'd0;
    end else if (restart) begin
      ix <= ix_first;
      frow <= 7'd0;
    end else if (pop) begin
      ix <= (ix == ix_end) ? ix_first : ix + 8'sd1;
      if (ix == ix_end) frow <= (frow == cst_oh - 7'd1) ? 7'd0 : frow + 7'd1;
    end
  end

  // skewed window
  reg [15:0] chain_data[0:CHAIN-1];
  reg [CHAIN-1:0] chain_vld;

  genvar gj;
  generate
    for (gj = 0; gj < CHAIN; gj = gj + 1) begin : g_chain
      wire [15:0] up_data;
      wire up_vld;
      wire feed_here;
      wire [15:0] feed_data;
      wire feed_vld;
      if (gj < SLOTS) begin : g_real
        assign feed_here = r_fmask[gj];
        assign feed_data = feed_head_data[gj*16+:16];
        assign feed_vld = feed_head_valid[gj];
      end else begin : g_virtual
        localparam integer OFF_INT = gj - SLOTS;
        localparam [3:0] OFF = OFF_INT[3:0];
        assign feed_here = r_tail && (r_tail_off == OFF);
        assign feed_data = feed_head_data[SLOTS*16+:16];
        assign feed_vld = feed_head_valid[SLOTS];
      end
      if (gj < CHAIN - 1) begin : g_up
        assign up_data = chain_data[gj+1];
        assign up_vld  = chain_vld[gj+1];
      end else begin : g_top
        assign up_data = 16'd0;
        assign up_vld  = 1'b0;
      end
      always @(posedge clk) begin
        if (pop) chain_data[gj] <= feed_here ? feed_data : up_data;
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) chain_vld[gj] <= 1'b0;
        else if (pop) chain_vld[gj] <= feed_here ? (feed_vld && ix_in) : up_vld;
      end
    end
  endgenerate

  // lanes of the next slot
  wire [1:0] col_group = r_split ? 2'd0 : next_phase;
  wire [N*16-1:0] col_data_next;
  wire [N-1:0] col_act_next;
  wire [N-1:0] row_act_next;
  wire lanes_on = pos_go || (!r_split && quad && !swap);

  genvar gc;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_col
      localparam [NW-1:0] COL = gc;
      wire [NW+2:0] slot = {1'b0, col_group, COL};
      assign col_data_next[gc*16+:16] = chain_data[slot];
      assign col_act_next[gc] = chain_vld[slot] && ({{(4 - NW) {1'b0}}, slot} < r_slots) && lanes_on;
      assign row_act_next[gc] = (gc < r_rows) && lanes_on;
    end
  endgenerate

  reg [CNT_W-1:0] col_cnt;
  reg [CNT_W-1:0] row_cnt;
  integer c;
  always @* begin
    col_cnt = {CNT_W{1'b0}};
    row_cnt = {CNT_W{1'b0}};
    for (c = 0; c < N; c = c + 1) begin
      col_cnt = col_cnt + {{(CNT_W - 1) {1'b0}}, col_act_next[c]};
      row_cnt = row_cnt + {{(CNT_W - 1) {1'b0}}, row_act_next[c]};
    end
  end
  wire [MAC_W-1:0] macs_next = {{(MAC_W - CNT_W) {1'b0}}, row_cnt} *
      {{(MAC_W - CNT_W) {1'b0}}, col_cnt};

  // slot registers and block walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_arr_valid <= 1'b0;
      dist_arr_last <= 1'b0;
      dist_arr_row_act <= {N{1'b0}};
      dist_arr_col_act <= {N{1'b0}};
      dist_regs_macs <= {MAC_W{1'b0}};
      cmd_done <= 1'b0;
      loaded <= 1'b0;
      pos_done <= 1'b0;
      quad <= 1'b0;
      swap <= 1'b0;
      ox <= 7'd0;
      oy <= 7'd0;
      qm <= 2'd0;
      pops_due <= 5'd0;
    end else begin
      dist_arr_valid <= slot_on;
      dist_arr_last <= slot_last;
      dist_arr_row_act <= row_act_next;
      dist_arr_col_act <= col_act_next;
      dist_regs_macs <= macs_next;
      cmd_done <= 1'b0;

      if (quad_start) begin
        quad <= full_go || split_quad || swap_go;
        swap <= swap_go;
      end else if (quad_end) begin
        quad <= 1'b0;
        swap <= 1'b0;
      end

      if (restart) begin
        loaded <= 1'b0;
      end else if (rec_pop) begin
        loaded <= 1'b0;
        cmd_done <= r_last;
      end else if (!loaded && rec_valid) begin
        loaded <= 1'b1;
        pos_done <= 1'b0;
        ox <= 7'd0;
        oy <= 7'd0;
        qm <= 2'd0;
      end

      if (!loaded && rec_valid && !restart) pops_due <= no_positions ? 5'd0 : cst_k;
      else pops_due <= pops_want[4:0] - {4'd0, pop};

      if (pos_end) begin
        qm <= qm + 2'd1;
        ox <= row_end ? 7'd0 : ox + 7'd1;
        if (row_end) oy <= oy + 7'd1;
        if (blk_end) pos_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    dist_arr_row_data <= err_head_data;
    dist_arr_col_data <= col_data_next;
  end

  // preload feed
  /* verilator lint_off PINCONNECTEMPTY */
  qn_dist_preload #(
      .N(N)
  ) u_preload (
      .clk               (clk),
      .rst_n             (rst_n),
      .swap              (swap_go),
      .arm               (r_arm),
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

  // descriptor of the swap group, phases past the slots of a last pass are not written
  wire [6:0] phases_used = (r_slots + N[6:0] - 7'd1) >> NW;
  // verilator lint_off UNUSEDSIGNAL
  // at most N columns are left in the last phase
  wire [6:0] cols_last = r_slots - ((phases_used - 7'd1) << NW);
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_wb_desc_valid <= 1'b0;
    else if (swap_go) dist_wb_desc_valid <= 1'b1;
    else if (wb_dist_desc_ready) dist_wb_desc_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (swap_go) begin
      dist_wb_desc_base <= rec[R_CBASE+:AW] + {{(AW - 1) {1'b0}}, (N == 4) && rec[R_TILE+1]};
      dist_wb_desc_rows <= r_rows;
      dist_wb_desc_phases <= r_split ? 3'd4 : phases_used[2:0];
      dist_wb_desc_cols <= r_split ? r_slots[4:0] : cols_last[4:0];
      dist_wb_desc_lane_tile <= (N == 4) ? {1'b0, rec[R_TILE]} : 2'd0;
      dist_wb_desc_complete <= rec[R_COMPLETE];
      dist_wb_desc_combine <= r_split;
      dist_wb_desc_discard <= r_discard;
      dist_wb_desc_last <= r_last;
      dist_wb_desc_tag <= cst_tag;
    end
  end

  assign idle = !loaded && !quad;

endmodule
