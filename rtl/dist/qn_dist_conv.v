// Loop and address generator of the mode A commands.
// We decode a convolution or an outer product, derive its sizes in a short setup pipeline and walk
// its blocks. A convolution block is (channel tile, group of four output rows, column tile) and gets
// one group record per (reduction channel, ky). An outer product block is (neuron tile, up to four
// column tiles, slice of N features) and gets one group per image, after two discard groups that
// move the first preloads of an accumulating command into the accumulators.
module qn_dist_conv #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer TILE_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,

    // command constants
    output wire [    AW-1:0] cst_kernel,
    output wire [       4:0] cst_k,
    output wire [       8:0] cst_k2,
    output wire [    AW-1:0] cst_kct,
    output wire [       6:0] cst_cin,
    output wire [       6:0] cst_cout,
    output wire [TILE_W-1:0] cst_ctiles,
    output wire [       8:0] cst_blocks,
    output wire [       2:0] cst_rin,
    output wire [      15:0] cst_lastmask,
    output reg               ktrans_start,
    output reg               pre_start,
    output wire [       7:0] cst_rc,
    output wire [      10:0] cst_nout,
    output wire [       6:0] cst_full,
    output wire [       3:0] cst_rem,
    output wire [    AW-1:0] cst_target,

    // group records
    output reg                    grp_valid,
    input  wire                   grp_ready,
    output reg  [         AW-1:0] grp_row_addr,
    output reg  [         AW-1:0] grp_kern_addr,
    output reg  [           15:0] grp_need,
    output reg  [            2:0] grp_last_word,
    output reg  [            3:0] grp_shift,
    output reg  [            4:0] grp_kern_words,
    output reg  [          N-1:0] grp_row_act,
    output reg  [$clog2(N+1)-1:0] grp_row_cnt,
    output reg  [          N-1:0] grp_out_mask,
    output reg  [            3:0] grp_kmax,
    output reg  [            3:0] grp_klane,
    output reg                    grp_blk_last,
    output reg                    grp_cmd_last,
    output reg  [         AW-1:0] grp_desc_base,
    output reg  [         AW-1:0] grp_desc_row_stride,
    output reg  [         AW-1:0] grp_desc_phase_stride,
    output reg                    grp_desc_fp32,
    output reg  [            1:0] grp_desc_words,
    output reg  [            4:0] grp_desc_rows,
    output reg  [            2:0] grp_desc_phases,
    output reg  [            4:0] grp_desc_cols,
    output reg  [            1:0] grp_desc_lane_tile,
    output reg                    grp_desc_complete,
    output reg                    grp_desc_grad,
    output reg  [      TAG_W-1:0] grp_desc_tag,
    output reg                    grp_desc_discard,
    output reg                    grp_no_kern,
    output reg                    grp_pre_arm,

    output wire busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer NW = $clog2(N);
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer SETUP_CYCLES = 6;
  localparam [CNT_W-1:0] N_CNT = N[CNT_W-1:0];
  localparam [6:0] N_CH = N[6:0];
  localparam [5:0] N_LANES = N[5:0];
  localparam [6:0] PHASE_CNT = QN_PHASES[6:0];
  localparam [2:0] SETUP_LAST = SETUP_CYCLES[2:0] - 3'd1;
  localparam [4:0] BF16_LANES = 5'd16;
  localparam [4:0] FP32_LANES = 5'd8;
  localparam integer SLICE_W = (N < 16) ? $clog2(16 / N) : 1;
  localparam integer SLICES = 16 / N;
  localparam [SLICE_W-1:0] SLICE_LAST = SLICES[SLICE_W-1:0] - 1'b1;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SETUP = 3'd1;
  localparam [2:0] S_BLK0 = 3'd2;
  localparam [2:0] S_BLK1 = 3'd3;
  localparam [2:0] S_BLK2 = 3'd4;
  localparam [2:0] S_GRP = 3'd5;
  localparam [2:0] S_DISCARD = 3'd6;

  reg  [       2:0] state;
  reg  [       2:0] setup_count;
  reg               discard_second;

  reg  [ CMD_W-1:0] cmd_q;
  reg  [ TAG_W-1:0] tag_q;

  // command fields
  wire [       3:0] f_edge = cmd_q[QN_F_ARR_EDGE_LSB+:QN_F_ARR_EDGE_W];
  wire [       2:0] f_pad = cmd_q[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  wire              f_fp32 = cmd_q[QN_F_ARR_FP32];
  wire [    AW-1:0] f_a = cmd_q[QN_F_ARR_A_LSB+:AW];
  wire [    AW-1:0] f_b = cmd_q[QN_F_ARR_B_LSB+:AW];
  wire [    AW-1:0] f_c = cmd_q[QN_F_ARR_C_LSB+:AW];
  wire [       5:0] f_cin = cmd_q[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W];
  wire [       5:0] f_cout = cmd_q[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W];
  wire [       5:0] f_h = cmd_q[QN_F_CONV_H_LSB+:QN_F_CONV_H_W];
  wire [       5:0] f_w = cmd_q[QN_F_CONV_W_LSB+:QN_F_CONV_W_W];
  wire [       3:0] f_k = cmd_q[QN_F_CONV_K_LSB+:QN_F_CONV_K_W];
  wire              f_bwd = (cmd_q[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_CONV_BWD);
  wire              f_outer = (cmd_q[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_OUTER);
  wire              f_acc = f_outer && cmd_q[QN_F_ARR_ACC];
  wire [       3:0] f_img = cmd_q[QN_F_FC_IMG_LSB+:QN_F_FC_IMG_W];
  wire [       9:0] f_in = cmd_q[QN_F_FC_IN_LSB+:QN_F_FC_IN_W];
  wire [       9:0] f_out = cmd_q[QN_F_FC_OUT_LSB+:QN_F_FC_OUT_W];

  // setup stage 1
  reg  [       4:0] k_s1;
  reg  [       2:0] pt_s1;
  reg  [       2:0] pl_s1;
  reg  [       6:0] cin_s1;
  reg  [       6:0] cout_s1;
  reg  [       6:0] cr_s1;
  reg  [       6:0] co_s1;
  reg  [       6:0] h_s1;
  reg  [       6:0] ohp_s1;
  reg  [       6:0] owp_s1;
  reg  [       2:0] rin_s1;
  reg  [       8:0] k2_s1;
  reg  [      15:0] lastmask_s1;

  // outer product sizes
  reg               outer_s1;
  reg  [      10:0] nout_s1;
  reg  [       6:0] rs_s1;
  reg  [       6:0] rx_s1;
  reg  [       7:0] rc_s1;
  reg  [       6:0] full_s1;
  reg  [       3:0] rem_s1;
  reg  [    AW-1:0] rc_tile_s2;

  // setup stage 2
  reg  [       6:0] oh_s2;
  reg  [       6:0] ow_s2;
  reg  [       8:0] plane_in_s2;
  reg  [    AW-1:0] kct_s2;
  reg  [    AW-1:0] a_off_s2;

  // setup stage 3
  reg  [       3:0] rout_s3;
  reg  [       6:0] xtiles_s3;
  reg  [       4:0] gtiles_s3;
  reg  [TILE_W-1:0] ctiles_s3;
  reg  [       4:0] rin4_s3;

  // setup stage 4
  reg  [       9:0] plane_out_s4;
  reg  [       5:0] rout4_s4;
  reg  [       8:0] blocks_s4;

  // setup stage 5
  reg  [    AW-1:0] cstep_s5;

  wire [       4:0] k_full = f_outer ? 5'd1 : {1'b0, f_k} + 5'd1;
  wire [       2:0] pt_full = f_edge[QN_EDGE_TOP] ? f_pad : 3'd0;
  wire [       2:0] pb_full = f_edge[QN_EDGE_BOTTOM] ? f_pad : 3'd0;
  wire [       2:0] pl_full = f_edge[QN_EDGE_LEFT] ? f_pad : 3'd0;
  wire [       2:0] pr_full = f_edge[QN_EDGE_RIGHT] ? f_pad : 3'd0;
  wire [       8:0] k2_full = {4'd0, k_full} * {4'd0, k_full};
  wire [       8:0] plane_in_full = {2'd0, h_s1} * {6'd0, rin_s1};
  wire [    AW-1:0] kct_full = {{(AW - 7) {1'b0}}, cin_s1} * {{(AW - 9) {1'b0}}, k2_s1};
  wire [       5:0] pt_rin = {3'd0, pt_s1} * {3'd0, rin_s1};
  wire [       6:0] ow_m1 = ow_s2 - 7'd1;
  wire [       6:0] co_m1 = co_s1 - 7'd1;
  wire [       6:0] co_tiles = (co_m1 >> NW) + 7'd1;
  wire [TILE_W-1:0] neuron_tiles = {1'b0, f_out[9:NW]} + 1'b1;
  wire [       9:0] plane_out_full = {3'd0, oh_s2} * {6'd0, rout_s3};
  wire [       8:0] blocks_full = {4'd0, gtiles_s3} * {2'd0, xtiles_s3};
  wire [    AW-1:0] cstep_full = {{(AW - 10) {1'b0}}, plane_out_s4} << NW;

  always @(posedge clk) begin
    outer_s1 <= f_outer;
    nout_s1 <= {1'b0, f_out} + 11'd1;
    rs_s1 <= {1'b0, f_out[9:4]} + 7'd1;
    rx_s1 <= {1'b0, f_in[9:4]} + 7'd1;
    rc_s1 <= {1'b0, f_in[9:3]} + 8'd1;
    full_s1 <= {1'b0, f_in[9:4]} + {6'd0, f_in[3:0] == 4'd15};
    rem_s1 <= f_in[3:0] + 4'd1;
    rc_tile_s2 <= {{(AW - 8) {1'b0}}, rc_s1} << NW;

    k_s1 <= k_full;
    pt_s1 <= pt_full;
    pl_s1 <= pl_full;
    cin_s1 <= {1'b0, f_cin} + 7'd1;
    cout_s1 <= {1'b0, f_cout} + 7'd1;
    cr_s1 <= f_outer ? {3'd0, f_img} + 7'd1 : f_bwd ? {1'b0, f_cout} + 7'd1 : {1'b0, f_cin} + 7'd1;
    co_s1 <= f_bwd ? {1'b0, f_cin} + 7'd1 : {1'b0, f_cout} + 7'd1;
    h_s1 <= {1'b0, f_h} + 7'd1;
    ohp_s1 <= {1'b0, f_h} + 7'd1 + {4'd0, pt_full} + {4'd0, pb_full};
    owp_s1 <= {1'b0, f_w} + 7'd1 + {4'd0, pl_full} + {4'd0, pr_full};
    rin_s1 <= {1'b0, f_w[5:4]} + 3'd1;
    k2_s1 <= k2_full;
    lastmask_s1 <= ~(16'hFFFE << f_w[3:0]);

    oh_s2 <= ohp_s1 - {2'd0, k_s1} + 7'd1;
    ow_s2 <= owp_s1 - {2'd0, k_s1} + 7'd1;
    plane_in_s2 <= plane_in_full;
    kct_s2 <= kct_full;
    a_off_s2 <= f_a - {{(AW - 6) {1'b0}}, pt_rin};

    rout_s3 <= f_fp32 ? {1'b0, ow_m1[5:3]} + 4'd1 : {2'b00, ow_m1[5:4]} + 4'd1;
    xtiles_s3 <= (ow_m1 >> NW) + 7'd1;
    gtiles_s3 <= oh_s2[6:2] + {4'd0, oh_s2[1:0] != 2'd0};
    ctiles_s3 <= outer_s1 ? neuron_tiles : {{(TILE_W - 7) {1'b0}}, co_tiles};
    rin4_s3 <= {rin_s1, 2'b00};

    plane_out_s4 <= plane_out_full;
    rout4_s4 <= {rout_s3, 2'b00};
    blocks_s4 <= blocks_full;

    cstep_s5 <= cstep_full;
  end

  assign cst_kernel = f_b;
  assign cst_k = k_s1;
  assign cst_k2 = k2_s1;
  assign cst_kct = kct_s2;
  assign cst_cin = cin_s1;
  assign cst_cout = cout_s1;
  assign cst_ctiles = ctiles_s3;
  assign cst_blocks = blocks_s4;
  assign cst_rin = outer_s1 ? 3'd1 : rin_s1;
  assign cst_lastmask = outer_s1 ? 16'hFFFF : lastmask_s1;
  assign cst_rc = rc_s1;
  assign cst_nout = nout_s1;
  assign cst_full = full_s1;
  assign cst_rem = rem_s1;
  assign cst_target = f_c;
  assign busy = (state != S_IDLE);

  // block position
  reg  [ TILE_W-1:0] ct;
  reg  [SLICE_W-1:0] slice;
  reg  [        4:0] gy;
  reg  [        6:0] xt;
  reg  [     AW-1:0] kbase;
  reg  [     AW-1:0] dct;
  reg  [     AW-1:0] dg;
  reg  [     AW-1:0] ay;
  reg                in_partial;

  // block values, first step
  reg  [        6:0] b_rem_rows;
  reg  [        6:0] b_rem_phases;
  reg  [        6:0] b_rem_cols;
  reg  [        7:0] b_xs;
  reg  [        7:0] b_ys;
  reg  [        7:0] b_xword;
  reg  [       10:0] b_rem_neurons;
  reg  [        3:0] b_rem_slice;
  reg  [        6:0] b_rem_tiles;
  reg  [        3:0] b_klane;
  reg                b_last;
  reg  [        1:0] b_lane_tile;
  reg                b_complete;

  // block values, second step
  reg  [  CNT_W-1:0] b_row_cnt;
  reg  [        2:0] b_phases;
  reg  [        4:0] b_cols;
  reg  [        3:0] b_wb;
  reg  [        3:0] b_shift;
  reg  [        1:0] b_jlim;

  // block values, third step
  reg  [      N-1:0] b_row_act;
  reg  [      N-1:0] b_out_mask;
  reg  [        2:0] b_words_ok;
  reg  [        2:0] b_last_word;
  reg  [     AW-1:0] b_desc_base;
  reg  [        1:0] b_words;
  reg  [        7:0] b_ys_start;

  // group position
  reg  [        6:0] ci;
  reg  [        3:0] ky;
  reg  [     AW-1:0] ci_base;
  reg  [     AW-1:0] row_addr;
  reg  [     AW-1:0] kern_addr;
  reg  [        7:0] ys;

  wire               last_xt = (xt == xtiles_s3 - 7'd1);
  wire [        6:0] xt_next4 = xt + 7'd4;
  wire               last_itile = in_partial || (xt_next4 >= full_s1 && rem_s1 == 4'd0);
  wire [        3:0] slice_first = {{(4 - SLICE_W) {1'b0}}, slice} << NW;
  wire [        3:0] slice_end = slice_first + N_CH[3:0];
  wire               last_slice = (slice == SLICE_LAST) || (in_partial && slice_end >= rem_s1);
  wire [        1:0] slice_lane_tile = {1'b0, slice_first[2]};
  wire               slice_complete = last_slice || (slice_end[2:0] == 3'd0);
  wire               last_gy = (gy == gtiles_s3 - 5'd1);
  wire               last_ct = (ct == ctiles_s3 - 1'b1);
  wire               last_ky = ({1'b0, ky} == k_s1 - 5'd1);
  wire               last_ci = (ci == cr_s1 - 7'd1);
  wire               emit = (state == S_GRP) && (!grp_valid || grp_ready);
  wire               emit_discard = (state == S_DISCARD) && (!grp_valid || grp_ready);

  // rows of the group inside the map and the band
  wire [        3:0] rows_ok;
  wire [       15:0] need;

  genvar gp;
  genvar gj;
  generate
    for (gp = 0; gp < QN_PHASES; gp = gp + 1) begin : g_row
      wire [8:0] y_p = {ys[7], ys} + gp;
      assign rows_ok[gp] = (outer_s1 || (!y_p[8] && (y_p[7:0] < {1'b0, h_s1}))) && (gp < b_phases);
      assign need[gp*4+:4] = {1'b0, b_words_ok & {3{rows_ok[gp]}}};
    end
  endgenerate

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup_count <= 3'd0;
      ktrans_start <= 1'b0;
      pre_start <= 1'b0;
      discard_second <= 1'b0;
      grp_valid <= 1'b0;
    end else begin
      ktrans_start <= 1'b0;
      pre_start <= 1'b0;
      if (grp_valid && grp_ready) grp_valid <= 1'b0;
      case (state)
        S_IDLE: begin
          if (start) begin
            state <= S_SETUP;
            setup_count <= 3'd0;
          end
        end
        S_SETUP: begin
          setup_count <= setup_count + 3'd1;
          if (setup_count == SETUP_LAST) begin
            state <= f_acc ? S_DISCARD : S_BLK0;
            ktrans_start <= f_bwd;
            pre_start <= f_acc;
            discard_second <= 1'b0;
          end
        end
        // two swap groups that only move the first preloads into the accumulators
        S_DISCARD: begin
          if (emit_discard) begin
            grp_valid <= 1'b1;
            discard_second <= 1'b1;
            if (discard_second) state <= S_BLK0;
          end
        end
        S_BLK0:  state <= S_BLK1;
        S_BLK1:  state <= S_BLK2;
        S_BLK2:  state <= S_GRP;
        S_GRP: begin
          if (emit) begin
            grp_valid <= 1'b1;
            if (last_ky && last_ci) state <= b_last ? S_IDLE : S_BLK0;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // command latch
  always @(posedge clk) begin
    if (start && state == S_IDLE) begin
      cmd_q <= start_cmd;
      tag_q <= start_tag;
    end
  end

  // block values
  wire [10:0] ct_lane = {{(11 - TILE_W) {1'b0}}, ct} << NW;
  wire [3:0] co_next = ct_lane[3:0] + N_CH[3:0];
  wire [6:0] xt_col = xt << NW;
  // The writeback merges the column tiles of a word and needs them as consecutive blocks, which
  // holds because the column tile is the innermost block loop.
  wire [3:0] col_in_word = f_fp32 ? {1'b0, xt_col[2:0]} : xt_col[3:0];
  wire [4:0] tile_end = {1'b0, col_in_word} + N_CH[4:0];
  wire [4:0] word_lanes = f_fp32 ? FP32_LANES : BF16_LANES;
  wire [1:0] lane_tile = col_in_word[3:2] >> (NW - 2);
  // verilator lint_off UNUSEDSIGNAL
  // the last window lane only matters by the word it falls in
  wire [5:0] shift_span = {2'b00, b_xs[3:0]} + N_LANES + {1'b0, k_s1} - 6'd2;
  // verilator lint_on UNUSEDSIGNAL
  wire [N-1:0] row_therm;
  wire [N-1:0] col_therm;
  wire [2:0] wb_ok;
  wire [2:0] wb_last;
  wire [AW-1:0] wb_ext = {{(AW - 4) {b_wb[3]}}, b_wb};

  generate
    for (gp = 0; gp < N; gp = gp + 1) begin : g_therm
      assign row_therm[gp] = (gp < b_row_cnt);
      assign col_therm[gp] = (gp < b_cols);
    end
    for (gj = 0; gj < 3; gj = gj + 1) begin : g_wb
      wire [4:0] wbj = {b_wb[3], b_wb} + gj;
      wire in_span = ({1'b0, b_jlim} + 3'd1 > gj);
      assign wb_ok[gj]   = !wbj[4] && (wbj < {2'b00, rin_s1}) && in_span;
      assign wb_last[gj] = (wbj == {2'b00, rin_s1} - 5'd1);
    end
  endgenerate

  // block walk
  always @(posedge clk) begin
    if (state == S_SETUP) begin
      ct <= {TILE_W{1'b0}};
      slice <= {SLICE_W{1'b0}};
      gy <= 5'd0;
      xt <= 7'd0;
      in_partial <= (full_s1 == 7'd0);
      kbase <= f_outer ? f_a : f_b;
      dct <= f_c;
      dg <= f_c;
      ay <= a_off_s2;
    end else if (emit && last_ky && last_ci && outer_s1 && !last_slice) begin
      slice <= slice + 1'b1;
    end else if (emit && last_ky && last_ci && outer_s1) begin
      // outer product, column tiles in blocks of four and a block of its own for a partial tile
      slice <= {SLICE_W{1'b0}};
      if (last_itile) begin
        xt <= 7'd0;
        in_partial <= (full_s1 == 7'd0);
        ct <= ct + 1'b1;
        dct <= dct + rc_tile_s2;
        dg <= dct + rc_tile_s2;
        if (co_next == 4'd0) kbase <= kbase + 1'b1;
      end else if (!in_partial && xt_next4 < full_s1) begin
        xt <= xt_next4;
      end else begin
        xt <= full_s1;
        in_partial <= 1'b1;
      end
    end else if (emit && last_ky && last_ci) begin
      if (last_xt) begin
        xt <= 7'd0;
        if (last_gy) begin
          gy  <= 5'd0;
          ct  <= ct + 1'b1;
          ay  <= a_off_s2;
          dct <= dct + cstep_s5;
          dg  <= dct + cstep_s5;
          if (co_next == 4'd0) kbase <= kbase + kct_s2;
        end else begin
          gy <= gy + 5'd1;
          ay <= ay + {{(AW - 5) {1'b0}}, rin4_s3};
          dg <= dg + {{(AW - 6) {1'b0}}, rout4_s4};
        end
      end else begin
        xt <= xt + 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (state == S_BLK0) begin
      b_rem_rows <= co_s1 - ct_lane[6:0];
      b_rem_phases <= oh_s2 - {gy, 2'b00};
      b_rem_cols <= ow_s2 - xt_col;
      b_xs <= outer_s1 ? {4'd0, slice_first} : {1'b0, xt_col} - {5'd0, pl_s1};
      b_ys <= {1'b0, gy, 2'b00} - {5'd0, pt_s1};
      b_xword <= outer_s1 ? {xt, slice_first[3]} :
          f_fp32 ? {4'd0, xt_col[6:3]} : {5'd0, xt_col[6:4]};
      b_klane <= ct_lane[3:0];
      b_last <= outer_s1 ? last_ct && last_itile && last_slice : last_ct && last_gy && last_xt;
      b_lane_tile <= outer_s1 ? slice_lane_tile : lane_tile;
      b_complete <= outer_s1 ? slice_complete : last_xt || (tile_end >= word_lanes);
      b_rem_neurons <= nout_s1 - ct_lane;
      b_rem_slice <= rem_s1 - slice_first;
      b_rem_tiles <= full_s1 - xt;
    end
    if (state == S_BLK1) begin
      if (outer_s1) begin
        b_row_cnt <= (b_rem_neurons >= {4'd0, N_CH}) ? N_CNT : b_rem_neurons[CNT_W-1:0];
        b_phases <= in_partial ? 3'd1 : (b_rem_tiles >= PHASE_CNT) ? PHASE_CNT[2:0] :
            b_rem_tiles[2:0];
        b_cols <= (in_partial && {1'b0, b_rem_slice} < N_CH[4:0]) ? {1'b0, b_rem_slice} : N_CH[4:0];
      end else begin
        b_row_cnt <= (b_rem_rows >= N_CH) ? N_CNT : b_rem_rows[CNT_W-1:0];
        b_phases <= (b_rem_phases >= PHASE_CNT) ? PHASE_CNT[2:0] : b_rem_phases[2:0];
        b_cols <= (b_rem_cols >= N_CH) ? N_CH[4:0] : b_rem_cols[4:0];
      end
      b_wb <= b_xs[7:4];
      b_shift <= b_xs[3:0];
      b_jlim <= shift_span[5:4];
    end
    if (state == S_BLK2) begin
      b_row_act <= row_therm;
      b_out_mask <= col_therm;
      b_words_ok <= outer_s1 ? 3'b001 : wb_ok;
      b_last_word <= outer_s1 ? 3'b000 : wb_last;
      b_desc_base <= dg + {{(AW - 8) {1'b0}}, b_xword};
      b_words <= ((f_fp32 || outer_s1) && b_cols > 5'd8) ? 2'd2 : 2'd1;
      b_ys_start <= b_ys;
    end
  end

  // group walk
  always @(posedge clk) begin
    if (state == S_BLK2) begin
      ci <= 7'd0;
      ky <= 4'd0;
      ci_base <= ay + wb_ext;
      row_addr <= outer_s1 ? f_b + {{(AW - 7) {1'b0}}, xt} : ay + wb_ext;
      kern_addr <= kbase;
      ys <= b_ys;
    end else if (emit && outer_s1) begin
      ci <= ci + 7'd1;
      row_addr <= row_addr + {{(AW - 7) {1'b0}}, rx_s1};
      kern_addr <= kern_addr + {{(AW - 7) {1'b0}}, rs_s1};
    end else if (emit) begin
      kern_addr <= kern_addr + {{(AW - 5) {1'b0}}, k_s1};
      if (last_ky) begin
        ky <= 4'd0;
        ci <= ci + 7'd1;
        ys <= b_ys_start;
        ci_base <= ci_base + {{(AW - 9) {1'b0}}, plane_in_s2};
        row_addr <= ci_base + {{(AW - 9) {1'b0}}, plane_in_s2};
      end else begin
        ky <= ky + 4'd1;
        ys <= ys + 8'd1;
        row_addr <= row_addr + {{(AW - 3) {1'b0}}, rin_s1};
      end
    end
  end

  // group record
  wire [3:0] kmax = k_s1[3:0] - 4'd1;

  always @(posedge clk) begin
    if (emit) begin
      grp_row_addr <= row_addr;
      grp_kern_addr <= kern_addr;
      grp_need <= need;
      grp_last_word <= b_last_word;
      grp_shift <= b_shift;
      grp_kern_words <= f_bwd ? 5'd0 : k_s1;
      grp_row_act <= b_row_act;
      grp_row_cnt <= b_row_cnt;
      grp_out_mask <= b_out_mask;
      grp_kmax <= kmax;
      grp_klane <= f_bwd ? 4'd0 : b_klane;
      grp_blk_last <= last_ky && last_ci;
      grp_cmd_last <= b_last;
      grp_desc_base <= b_desc_base;
      grp_desc_row_stride <= outer_s1 ? {{(AW - 8) {1'b0}}, rc_s1} : {{(AW - 10) {1'b0}}, plane_out_s4};
      grp_desc_phase_stride <= outer_s1 ? {{(AW - 2) {1'b0}}, 2'd2} : {{(AW - 4) {1'b0}}, rout_s3};
      grp_desc_fp32 <= f_fp32 || outer_s1;
      grp_desc_words <= b_words;
      grp_desc_rows <= {{(5 - CNT_W) {1'b0}}, b_row_cnt};
      grp_desc_phases <= b_phases;
      grp_desc_cols <= b_cols;
      grp_desc_lane_tile <= b_lane_tile;
      grp_desc_complete <= b_complete;
      grp_desc_grad <= f_bwd || outer_s1;
      grp_desc_tag <= tag_q;
      grp_desc_discard <= 1'b0;
      grp_no_kern <= 1'b0;
      grp_pre_arm <= 1'b0;
    end else if (emit_discard) begin
      grp_need <= 16'd0;
      grp_kern_words <= 5'd0;
      grp_row_act <= {N{1'b0}};
      grp_row_cnt <= {CNT_W{1'b0}};
      grp_out_mask <= {N{1'b0}};
      grp_kmax <= 4'd0;
      grp_blk_last <= 1'b1;
      grp_cmd_last <= 1'b0;
      grp_desc_fp32 <= 1'b1;
      grp_desc_lane_tile <= 2'd0;
      grp_desc_complete <= 1'b1;
      grp_desc_grad <= 1'b1;
      grp_desc_tag <= tag_q;
      grp_desc_discard <= 1'b1;
      grp_no_kern <= 1'b1;
      grp_pre_arm <= !discard_second;
    end
  end

endmodule
