// Block walker of the weight-gradient sequencer.
// We decode CONV_WGRAD in a four-stage setup and walk its blocks (output-channel tile, pass, row
// tile). For each pass a group walk finds the slot mask and the start of the next pass, and each
// block goes out as one record to the fetchers, the preload transposer and the slot issue.
module qn_dist_wgrad_walk #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 4 * N + 41 + 3 * AW
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,
    input wire             port_idle,

    // command constants
    output wire [      4:0] cst_k,
    output wire [      6:0] cst_h,
    output wire [      6:0] cst_w,
    output wire             cst_acc,
    output reg  [TAG_W-1:0] cst_tag,
    output reg  [      2:0] cst_pl,
    output reg  [      2:0] cst_pr,
    output reg  [      6:0] cst_oh,
    output reg  [      6:0] cst_ow,
    output reg  [      2:0] cst_r,
    output reg  [      2:0] cst_ro,
    output reg  [   AW-1:0] cst_wrap,
    output reg  [   AW-1:0] cst_ohro,

    // block records
    output wire [REC_W-1:0] rec,
    input  wire             fetch_ready,
    input  wire             pre_ready,
    input  wire             issue_ready,
    output wire             fetch_push,
    output wire             pre_push,
    output wire             issue_push,

    output wire restart,
    output wire busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer NW = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam [6:0] SLOT_CNT = SLOTS[6:0];
  localparam [14:0] SLOT_CNT15 = SLOTS[14:0];
  localparam [14:0] N_CNT15 = N[14:0];
  localparam [6:0] N_ROWS = N[6:0];

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_SETUP = 3'd1;
  localparam [2:0] S_DISCARD = 3'd2;
  localparam [2:0] S_PASS = 3'd3;
  localparam [2:0] S_EMIT = 3'd4;
  localparam [2:0] S_START = 3'd5;
  localparam [2:0] S_ZERO = 3'd6;

  // command fields
  reg [CMD_W-1:0] cmd_q;
  wire [3:0] f_edge = cmd_q[QN_F_ARR_EDGE_LSB+:QN_F_ARR_EDGE_W];
  wire [2:0] f_pad = cmd_q[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  wire [AW-1:0] f_a = cmd_q[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] f_b = cmd_q[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] f_c = cmd_q[QN_F_ARR_C_LSB+:AW];
  wire f_acc = cmd_q[QN_F_ARR_ACC];
  wire [6:0] f_cin = {1'b0, cmd_q[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W]} + 7'd1;
  wire [6:0] f_cout = {1'b0, cmd_q[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W]} + 7'd1;
  wire [6:0] f_h = {1'b0, cmd_q[QN_F_CONV_H_LSB+:QN_F_CONV_H_W]} + 7'd1;
  wire [6:0] f_w = {1'b0, cmd_q[QN_F_CONV_W_LSB+:QN_F_CONV_W_W]} + 7'd1;
  wire [4:0] f_k = {1'b0, cmd_q[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]} + 5'd1;

  // setup, one stage a cycle
  reg [2:0] cst_pt;
  reg [8:0] k2;
  reg [14:0] cst_s;
  reg [AW-1:0] arow_first;
  reg [1:0] setup_count;

  wire [2:0] pb = f_edge[QN_EDGE_BOTTOM] ? f_pad : 3'd0;
  wire [6:0] oh_full = f_h + {4'd0, cst_pt} + {4'd0, pb} - {2'd0, f_k} + 7'd1;
  wire [6:0] ow_full = f_w + {4'd0, cst_pl} + {4'd0, cst_pr} - {2'd0, f_k} + 7'd1;
  wire [AW-1:0] r_ext = {{(AW - 3) {1'b0}}, cst_r};
  wire [AW-1:0] hk_rows = {{(AW - 7) {1'b0}}, f_h} - {{(AW - 5) {1'b0}}, f_k} + 1'b1;

  always @(posedge clk) begin
    if (start) begin
      cmd_q   <= start_cmd;
      cst_tag <= start_tag;
    end
    case (setup_count)
      2'd0: begin
        cst_pt <= f_edge[QN_EDGE_TOP] ? f_pad : 3'd0;
        cst_pl <= f_edge[QN_EDGE_LEFT] ? f_pad : 3'd0;
        cst_pr <= f_edge[QN_EDGE_RIGHT] ? f_pad : 3'd0;
        cst_r <= f_w[6:4] + {2'd0, f_w[3:0] != 4'd0};
        k2 <= {4'd0, f_k} * {4'd0, f_k};
      end
      2'd1: begin
        cst_oh <= oh_full;
        cst_ow <= ow_full;
        cst_s <= {8'd0, f_cin} * {6'd0, k2};
        cst_wrap <= hk_rows * r_ext;
        arow_first <= f_a - {{(AW - 3) {1'b0}}, cst_pt} * r_ext;
      end
      2'd2: begin
        cst_ro <= cst_ow[6:4] + {2'd0, cst_ow[3:0] != 4'd0};
      end
      default: begin
        cst_ohro <= {{(AW - 7) {1'b0}}, cst_oh} * {{(AW - 3) {1'b0}}, cst_ro};
      end
    endcase
  end

  // block walk
  reg [2:0] state;
  reg discard_second;
  reg [2:0] cot;
  reg [2:0] cot_last;
  reg [6:0] cot_rows;
  reg [14:0] rem;
  reg [AW-1:0] c_cot;
  reg [AW-1:0] c_pass;
  reg [AW-1:0] e_cot;
  reg [AW-1:0] e_tile;
  reg [1:0] rt;
  reg [6:0] rt_rows;

  // pass start and the group walk that finds the next one
  reg [3:0] p_kx0;
  reg [3:0] p_ky0;
  reg [AW-1:0] p_arow;
  reg signed [7:0] p_iy0;
  reg [6:0] g_j;
  reg [3:0] g_ky;
  reg [AW-1:0] g_arow;
  reg signed [7:0] g_iy;
  reg [SLOTS-1:0] g_mask;
  reg g_tail;
  reg [3:0] g_tail_off;
  reg [3:0] n_kx0;

  wire [3:0] k_last = f_k[3:0] - 4'd1;
  wire signed [7:0] iy_top = -$signed({5'd0, cst_pt});
  wire [6:0] g_first = g_j - {2'd0, f_k} + 7'd1;
  // A last pass of more than N slots that are not a multiple of N goes as two blocks, the whole
  // phases and then the rest, because a transposed descriptor writes the same columns in every
  // phase. Both keep the sequential order of a full pass.
  reg tail_part;
  wire rem_small = (rem <= SLOT_CNT15);
  wire [NW-1:0] rem_low = rem[NW-1:0];
  wire ragged = rem_small && (rem > N_CNT15) && (rem_low != {NW{1'b0}}) && !tail_part;
  wire [6:0] pass_len = !rem_small ? SLOT_CNT : ragged ? rem[6:0] - {{(7 - NW) {1'b0}}, rem_low} :
      rem[6:0];
  wire walk_end = (g_j >= pass_len);
  wire last_pass = rem_small && !ragged;
  wire rt_last = (rt_rows <= N_ROWS);
  wire [6:0] slots = pass_len;

  // block records
  wire rec_discard = (state == S_DISCARD);
  wire emit = (state == S_EMIT) && fetch_ready && (pre_ready || !f_acc) && issue_ready;
  wire emit_discard = rec_discard && issue_ready;
  wire final_pass = last_pass && (cot == cot_last);

  // At N = 4 an output-channel tile of at most eight channels never reaches its second FP32
  // word, so we close the pass with a block that has no rows and only writes that word as +0.
  wire need_zero = (N == 4) && !rt[1];
  wire rec_zero = (state == S_ZERO);
  wire emit_zero = rec_zero && issue_ready && (pre_ready || !f_acc);
  wire pass_done = (emit && rt_last && !need_zero) || emit_zero;

  assign rec[R_FMASK+:SLOTS] = g_mask;
  assign rec[R_TAIL] = g_tail;
  assign rec[R_TAIL_OFF+:4] = g_tail_off;
  assign rec[R_SLOTS+:7] = slots;
  assign rec[R_SPLIT] = (rem <= N_CNT15) && !tail_part;
  assign rec[R_ROWS+:5] = rec_zero ? 5'd0 : rt_last ? rt_rows[4:0] : N_ROWS[4:0];
  assign rec[R_DISCARD] = rec_discard;
  assign rec[R_ARM] = rec_discard && !discard_second;
  assign rec[R_LAST] = !rec_discard && final_pass && (rec_zero || (rt_last && !need_zero));
  assign rec[R_CBASE+:AW] = c_pass;
  assign rec[R_TILE+:2] = rec_zero ? 2'd2 : rt;
  assign rec[R_COMPLETE] = rec_discard || rec_zero || rt_last || ((N == 4) && rt[0]);
  assign rec[R_KX0+:4] = p_kx0;
  assign rec[R_AROW+:AW] = p_arow;
  assign rec[R_IY0+:8] = p_iy0;
  assign rec[R_EBASE+:AW] = e_tile;
  assign rec[R_KY0+:4] = p_ky0;
  assign rec[R_STREAM_LAST] = (state == S_EMIT) && final_pass && rt_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup_count <= 2'd0;
      discard_second <= 1'b0;
    end else begin
      case (state)
        S_IDLE: begin
          setup_count <= 2'd0;
          if (start) state <= S_SETUP;
        end
        S_SETUP: begin
          if (setup_count != 2'd3) setup_count <= setup_count + 2'd1;
          else if (port_idle) begin
            state <= f_acc ? S_DISCARD : S_START;
            discard_second <= 1'b0;
          end
        end
        S_DISCARD: begin
          if (emit_discard) begin
            discard_second <= 1'b1;
            if (discard_second) state <= S_START;
          end
        end
        S_START: begin
          state <= S_PASS;
        end
        S_PASS: begin
          if (walk_end) state <= S_EMIT;
        end
        S_ZERO: begin
          if (emit_zero) state <= final_pass ? S_IDLE : S_START;
        end
        default: begin
          if (emit && rt_last) state <= need_zero ? S_ZERO : final_pass ? S_IDLE : S_START;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      cot <= 3'd0;
      cot_last <= f_cout[6:4] - {2'd0, f_cout[3:0] == 4'd0};
      cot_rows <= f_cout;
      rt_rows <= (f_cout > 7'd16) ? 7'd16 : f_cout;
      rt <= 2'd0;
      rem <= cst_s;
      tail_part <= 1'b0;
      c_cot <= f_c;
      c_pass <= f_c;
      e_cot <= f_b;
      e_tile <= f_b;
      p_kx0 <= 4'd0;
      p_ky0 <= 4'd0;
      p_arow <= arow_first;
      p_iy0 <= iy_top;
    end

    // group walk from the pass start
    if (state == S_SETUP || pass_done) begin
      g_mask <= {SLOTS{1'b0}};
      g_tail <= 1'b0;
    end
    if (state == S_PASS) begin
      if (!walk_end) begin
        g_mask[g_j[NW+1:0]] <= 1'b1;
        g_j <= g_j + {2'd0, f_k};
        if (g_ky == k_last) begin
          g_ky   <= 4'd0;
          g_arow <= g_arow + cst_wrap;
          g_iy   <= iy_top;
        end else begin
          g_ky   <= g_ky + 4'd1;
          g_arow <= g_arow + r_ext;
          g_iy   <= g_iy + 8'sd1;
        end
      end else begin
        if (g_j < SLOT_CNT) g_mask[g_j[NW+1:0]] <= 1'b1;
        g_tail <= (g_j >= SLOT_CNT) && (g_first < SLOT_CNT);
        g_tail_off <= g_j[3:0] - SLOT_CNT[3:0];
        n_kx0 <= pass_len[3:0] - g_first[3:0];
      end
    end else if (state == S_START) begin
      g_j <= {3'd0, k_last} - {3'd0, p_kx0};
      g_ky <= p_ky0;
      g_arow <= p_arow;
      g_iy <= p_iy0;
    end

    // row tiles, passes and output-channel tiles
    if (emit && !rt_last) begin
      rt <= rt + 2'd1;
      rt_rows <= rt_rows - N_ROWS;
      e_tile <= e_tile + (cst_ohro << NW);
    end
    if (pass_done) begin
      rt <= 2'd0;
      if (!last_pass) begin
        rt_rows <= (cot_rows > 7'd16) ? 7'd16 : cot_rows;
        e_tile <= e_cot;
        rem <= rem - {8'd0, pass_len};
        c_pass <= c_pass + {{(AW - 8) {1'b0}}, pass_len, 1'b0};
        tail_part <= ragged;
        p_kx0 <= n_kx0;
        p_ky0 <= g_ky;
        p_arow <= g_arow;
        p_iy0 <= g_iy;
      end else begin
        tail_part <= 1'b0;
        cot <= cot + 3'd1;
        cot_rows <= cot_rows - 7'd16;
        rt_rows <= (cot_rows > 7'd32) ? 7'd16 : cot_rows - 7'd16;
        e_cot <= e_cot + (cst_ohro << 4);
        e_tile <= e_cot + (cst_ohro << 4);
        rem <= cst_s;
        c_cot <= c_cot + {cst_s[AW-2:0], 1'b0};
        c_pass <= c_cot + {cst_s[AW-2:0], 1'b0};
        p_kx0 <= 4'd0;
        p_ky0 <= 4'd0;
        p_arow <= arow_first;
        p_iy0 <= iy_top;
      end
    end
  end

  assign cst_k = f_k;
  assign cst_h = f_h;
  assign cst_w = f_w;
  assign cst_acc = f_acc;

  assign fetch_push = emit;
  assign pre_push = (emit || emit_zero) && f_acc;
  assign issue_push = emit || emit_discard || emit_zero;
  assign restart = (state == S_SETUP) && (setup_count == 2'd3) && port_idle;
  assign busy = (state != S_IDLE);

endmodule
