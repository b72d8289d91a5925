// Weight-gradient sequencer (CONV_WGRAD) of the distributor.
// PE rows take 16 output channels and the 4N slots of a pass sit on the columns and phases. We walk
// the blocks (output-channel tile, pass, row tile) and hand one record per block to the input row
// fetcher, the error row fetcher, the preload transposer and the slot issue, which run decoupled.
// Reads go out on DIST_A0 (input rows) and DIST_A1 (error rows and preloads).
module qn_dist_wgrad #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,
    input wire             port_idle,

    // scratchpad read ports DIST_A0 and DIST_A1
    output reg  [         1:0] dist_spad_rd_req,
    output reg  [    2*AW-1:0] dist_spad_rd_addr,
    input  wire [         1:0] spad_dist_rd_gnt,
    input  wire [         1:0] spad_dist_rd_valid,
    input  wire [2*WORD_W-1:0] spad_dist_rd_data,
    output wire [         1:0] rd_mine,

    // array
    output wire                 dist_arr_valid,
    output wire                 dist_arr_last,
    output wire [     N*16-1:0] dist_arr_row_data,
    output wire [        N-1:0] dist_arr_row_act,
    output wire [     N*16-1:0] dist_arr_col_data,
    output wire [        N-1:0] dist_arr_col_act,
    output wire                 dist_arr_pre_valid,
    output wire [     N*32-1:0] dist_arr_pre_data,
    output wire [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // writeback descriptors
    output wire             dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output wire [   AW-1:0] dist_wb_desc_base,
    output wire [      4:0] dist_wb_desc_rows,
    output wire [      2:0] dist_wb_desc_phases,
    output wire [      4:0] dist_wb_desc_cols,
    output wire [      1:0] dist_wb_desc_lane_tile,
    output wire             dist_wb_desc_complete,
    output wire             dist_wb_desc_combine,
    output wire             dist_wb_desc_discard,
    output wire             dist_wb_desc_last,
    output wire [TAG_W-1:0] dist_wb_desc_tag,

    output wire [$clog2(N*N+1)-1:0] dist_regs_macs,

    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,
    output wire       cmd_done,
    output wire       idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer NW = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam integer FEEDS = SLOTS + 1;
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
  reg [TAG_W-1:0] tag_q;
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
  reg [2:0] cst_pl;
  reg [2:0] cst_pr;
  reg [6:0] cst_oh;
  reg [6:0] cst_ow;
  reg [2:0] cst_r;
  reg [2:0] cst_ro;
  reg [8:0] k2;
  reg [14:0] cst_s;
  reg [AW-1:0] cst_ohro;
  reg [AW-1:0] cst_wrap;
  reg [AW-1:0] arow_first;
  reg [1:0] setup_count;

  wire [2:0] pb = f_edge[QN_EDGE_BOTTOM] ? f_pad : 3'd0;
  wire [6:0] oh_full = f_h + {4'd0, cst_pt} + {4'd0, pb} - {2'd0, f_k} + 7'd1;
  wire [6:0] ow_full = f_w + {4'd0, cst_pl} + {4'd0, cst_pr} - {2'd0, f_k} + 7'd1;
  wire [AW-1:0] r_ext = {{(AW - 3) {1'b0}}, cst_r};
  wire [AW-1:0] hk_rows = {{(AW - 7) {1'b0}}, f_h} - {{(AW - 5) {1'b0}}, f_k} + 1'b1;

  always @(posedge clk) begin
    if (start) begin
      cmd_q <= start_cmd;
      tag_q <= start_tag;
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

  // record FIFOs
  wire [R_WIDTH-1:0] rec_in;
  wire rec_discard = (state == S_DISCARD);
  wire feed_rec_ready;
  wire err_rec_ready;
  wire pre_rec_ready;
  wire iss_rec_ready;
  wire emit = (state == S_EMIT) && feed_rec_ready && err_rec_ready &&
      (pre_rec_ready || !f_acc) && iss_rec_ready;
  wire emit_discard = rec_discard && iss_rec_ready;
  wire final_pass = last_pass && (cot == cot_last);

  // At N = 4 an output-channel tile of at most eight channels never reaches its second FP32
  // word, so we close the pass with a block that has no rows and only writes that word as +0.
  wire need_zero = (N == 4) && !rt[1];
  wire rec_zero = (state == S_ZERO);
  wire emit_zero = rec_zero && iss_rec_ready && (pre_rec_ready || !f_acc);
  wire pass_done = (emit && rt_last && !need_zero) || emit_zero;

  assign rec_in[R_FMASK+:SLOTS] = g_mask;
  assign rec_in[R_TAIL] = g_tail;
  assign rec_in[R_TAIL_OFF+:4] = g_tail_off;
  assign rec_in[R_SLOTS+:7] = slots;
  assign rec_in[R_SPLIT] = (rem <= N_CNT15) && !tail_part;
  assign rec_in[R_ROWS+:5] = rec_zero ? 5'd0 : rt_last ? rt_rows[4:0] : N_ROWS[4:0];
  assign rec_in[R_DISCARD] = rec_discard;
  assign rec_in[R_ARM] = rec_discard && !discard_second;
  assign rec_in[R_LAST] = !rec_discard && final_pass && (rec_zero || (rt_last && !need_zero));
  assign rec_in[R_CBASE+:AW] = c_pass;
  assign rec_in[R_TILE+:2] = rec_zero ? 2'd2 : rt;
  assign rec_in[R_COMPLETE] = rec_discard || rec_zero || rt_last || ((N == 4) && rt[0]);
  assign rec_in[R_KX0+:4] = p_kx0;
  assign rec_in[R_AROW+:AW] = p_arow;
  assign rec_in[R_IY0+:8] = p_iy0;
  assign rec_in[R_EBASE+:AW] = e_tile;
  assign rec_in[R_KY0+:4] = p_ky0;
  assign rec_in[R_STREAM_LAST] = (state == S_EMIT) && final_pass && rt_last;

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
          g_ky <= 4'd0;
          g_arow <= g_arow + cst_wrap;
          g_iy <= iy_top;
        end else begin
          g_ky <= g_ky + 4'd1;
          g_arow <= g_arow + r_ext;
          g_iy <= g_iy + 8'sd1;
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

  wire [R_WIDTH-1:0] feed_rec;
  wire [R_WIDTH-1:0] err_rec;
  wire [R_WIDTH-1:0] pre_rec;
  wire [R_WIDTH-1:0] iss_rec;
  wire feed_rec_valid;
  wire err_rec_valid;
  wire pre_rec_valid;
  wire iss_rec_valid;
  wire feed_rec_pop;
  wire err_rec_pop;
  wire pre_rec_pop;
  wire iss_rec_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the record queues are never pushed without room
  wire [1:0] feed_rec_count;
  wire [1:0] err_rec_count;
  wire [2:0] pre_rec_count;
  wire [2:0] iss_rec_count;
  // verilator lint_on UNUSEDSIGNAL

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(2)
  ) u_feed_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(emit),
      .push_ready(feed_rec_ready),
      .push_data (rec_in),
      .pop_valid (feed_rec_valid),
      .pop_ready (feed_rec_pop),
      .pop_data  (feed_rec),
      .count     (feed_rec_count)
  );

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(2)
  ) u_err_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(emit),
      .push_ready(err_rec_ready),
      .push_data (rec_in),
      .pop_valid (err_rec_valid),
      .pop_ready (err_rec_pop),
      .pop_data  (err_rec),
      .count     (err_rec_count)
  );

  // The slot issue and the preloads lag the fetchers by a block and a zero block, and the record
  // that ends the stream of a block must reach the fetchers first, so their queues are deeper.
  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(4)
  ) u_pre_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid((emit || emit_zero) && f_acc),
      .push_ready(pre_rec_ready),
      .push_data (rec_in),
      .pop_valid (pre_rec_valid),
      .pop_ready (pre_rec_pop),
      .pop_data  (pre_rec),
      .count     (pre_rec_count)
  );

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(4)
  ) u_iss_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(emit || emit_discard || emit_zero),
      .push_ready(iss_rec_ready),
      .push_data (rec_in),
      .pop_valid (iss_rec_valid),
      .pop_ready (iss_rec_pop),
      .pop_data  (iss_rec),
      .count     (iss_rec_count)
  );

  // fetchers
  wire feed_adv;
  wire err_adv;
  wire feed_item_valid;
  wire feed_item_ready;
  wire [AW-1:0] feed_item_addr;
  wire [6:0] feed_item_index;
  wire feed_item_read;
  wire feed_item_iter_last;
  wire err_item_valid;
  wire err_item_ready;
  wire [AW-1:0] err_item_addr;
  wire [6:0] err_item_index;
  wire err_item_iter_last;
  wire pre_item_valid;
  wire pre_item_ready;
  wire [AW-1:0] pre_item_addr;
  wire [6:0] pre_item_index;
  wire pre_item_read;

  qn_dist_wgrad_feed #(
      .N    (N),
      .AW   (AW),
      .REC_W(R_WIDTH)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .cst_k         (f_k),
      .cst_r         (cst_r),
      .cst_h         (f_h),
      .cst_oh        (cst_oh),
      .cst_wrap      (cst_wrap),
      .rec_valid     (feed_rec_valid),
      .rec           (feed_rec),
      .rec_pop       (feed_rec_pop),
      .ahead_clear   (feed_adv),
      .item_valid    (feed_item_valid),
      .item_ready    (feed_item_ready),
      .item_addr     (feed_item_addr),
      .item_index    (feed_item_index),
      .item_read     (feed_item_read),
      .item_iter_last(feed_item_iter_last)
  );

  qn_dist_wgrad_err #(
      .N    (N),
      .AW   (AW),
      .REC_W(R_WIDTH)
  ) u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .cst_ro        (cst_ro),
      .cst_oh        (cst_oh),
      .cst_ohro      (cst_ohro),
      .rec_valid     (err_rec_valid),
      .rec           (err_rec),
      .rec_pop       (err_rec_pop),
      .ahead_clear   (err_adv),
      .item_valid    (err_item_valid),
      .item_ready    (err_item_ready),
      .item_addr     (err_item_addr),
      .item_index    (err_item_index),
      .item_iter_last(err_item_iter_last)
  );

  // Read ports. A port register holds one item, a read until its grant or an empty-word marker for
  // one cycle, so returns and markers leave the delay line in item order.
  localparam integer K_ERR = 1;
  localparam integer K_PRE = 2;
  localparam integer T_INDEX = 0;
  localparam integer T_READ = 7;
  localparam integer T_LAST = 8;
  localparam integer T_KIND = 9;
  localparam integer TAG_BITS = 11;

  reg [1:0] port_pend;
  reg [TAG_BITS-1:0] port_tag[0:1];
  reg pick_pre;
  wire [1:0] port_fire;
  wire [1:0] port_load;

  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_port
      assign port_fire[gp] = port_pend[gp] &&
          (port_tag[gp][T_READ] ? spad_dist_rd_gnt[gp] : 1'b1);
      assign port_load[gp] = !port_pend[gp] || port_fire[gp];
    end
  endgenerate

  wire take_pre = pre_item_valid && (!err_item_valid || pick_pre);
  assign feed_item_ready = port_load[0];
  assign err_item_ready = port_load[1] && !take_pre;
  assign pre_item_ready = port_load[1] && take_pre;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pend <= 2'b00;
      dist_spad_rd_req <= 2'b00;
      pick_pre <= 1'b0;
    end else begin
      if (port_load[0]) begin
        port_pend[0] <= feed_item_valid;
        dist_spad_rd_req[0] <= feed_item_valid && feed_item_read;
      end
      if (port_load[1]) begin
        port_pend[1] <= err_item_valid || pre_item_valid;
        dist_spad_rd_req[1] <= take_pre ? pre_item_read : err_item_valid;
        if (err_item_valid && pre_item_valid) pick_pre <= !take_pre;
      end
    end
  end

  always @(posedge clk) begin
    if (port_load[0]) begin
      dist_spad_rd_addr[0+:AW] <= feed_item_addr;
      port_tag[0] <= {2'd0, feed_item_iter_last, feed_item_read, feed_item_index};
    end
    if (port_load[1]) begin
      dist_spad_rd_addr[AW+:AW] <= take_pre ? pre_item_addr : err_item_addr;
      port_tag[1] <= take_pre ? {2'd2, 1'b0, pre_item_read, pre_item_index} :
          {2'd1, err_item_iter_last, 1'b1, err_item_index};
    end
  end

  // return delay lines
  reg [1:0] delay_vld[0:QN_SPAD_RD_LAT-1];
  reg [TAG_BITS-1:0] delay_tag[0:1][0:QN_SPAD_RD_LAT-1];
  reg [1:0] ret_vld;
  reg [TAG_BITS-1:0] ret_tag[0:1];
  reg [WORD_W-1:0] ret_word[0:1];
  integer d;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < QN_SPAD_RD_LAT; d = d + 1) delay_vld[d] <= 2'b00;
      ret_vld <= 2'b00;
    end else begin
      delay_vld[0] <= port_fire;
      for (d = 1; d < QN_SPAD_RD_LAT; d = d + 1) delay_vld[d] <= delay_vld[d-1];
      ret_vld <= delay_vld[QN_SPAD_RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 2; q = q + 1) begin
      delay_tag[q][0] <= port_tag[q];
      for (d = 1; d < QN_SPAD_RD_LAT; d = d + 1) delay_tag[q][d] <= delay_tag[q][d-1];
      ret_tag[q]  <= delay_tag[q][QN_SPAD_RD_LAT-1];
      ret_word[q] <= spad_dist_rd_data[q*WORD_W+:WORD_W];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // returns are placed by their tags, the valid bits only confirm them
  wire [1:0] unused_rd_valid = spad_dist_rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  assign rd_mine = delay_vld[QN_SPAD_RD_LAT-1] &
      {delay_tag[1][QN_SPAD_RD_LAT-1][T_READ], delay_tag[0][QN_SPAD_RD_LAT-1][T_READ]};

  wire feed_wr = ret_vld[0];
  wire err_wr = ret_vld[1] && (ret_tag[1][T_KIND+:2] == K_ERR[1:0]);
  wire pre_wr = ret_vld[1] && (ret_tag[1][T_KIND+:2] == K_PRE[1:0]);

  // streams
  wire restart = (state == S_SETUP) && (setup_count == 2'd3) && port_idle;
  wire [FEEDS*16-1:0] feed_head_data;
  wire [FEEDS-1:0] feed_head_valid;
  wire feed_next_full;
  wire feed_primed;
  wire feed_advance;
  wire feed_shift;
  wire [N*16-1:0] err_head_data;
  // verilator lint_off UNUSEDSIGNAL
  // row lanes take their activity from the row count of the block
  wire [N-1:0] err_head_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire err_next_full;
  wire err_primed;
  wire err_advance;
  wire err_shift;

  qn_dist_wgrad_stream #(
      .STREAMS(FEEDS),
      .WORD_W (WORD_W)
  ) u_feed_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (feed_wr),
      .wr_index    (ret_tag[0][T_INDEX+:$clog2(FEEDS)]),
      .wr_data     (ret_word[0]),
      .wr_row_valid(ret_tag[0][T_READ]),
      .wr_iter_last(ret_tag[0][T_LAST]),
      .next_full   (feed_next_full),
      .adv_pulse   (feed_adv),
      .advance     (feed_advance),
      .shift       (feed_shift),
      .primed_out  (feed_primed),
      .head_data   (feed_head_data),
      .head_valid  (feed_head_valid)
  );

  qn_dist_wgrad_stream #(
      .STREAMS(N),
      .WORD_W (WORD_W)
  ) u_err_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (err_wr),
      .wr_index    (ret_tag[1][T_INDEX+:NW]),
      .wr_data     (ret_word[1]),
      .wr_row_valid(1'b1),
      .wr_iter_last(ret_tag[1][T_LAST]),
      .next_full   (err_next_full),
      .adv_pulse   (err_adv),
      .advance     (err_advance),
      .shift       (err_shift),
      .primed_out  (err_primed),
      .head_data   (err_head_data),
      .head_valid  (err_head_valid)
  );

  // preloads
  wire pre_vec_valid;
  wire [N*32-1:0] pre_vec_data;
  wire [N-1:0] pre_vec_full;
  wire pre_vec_pop;
  wire pre_stream_left;

  qn_dist_wgrad_pre #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .REC_W (R_WIDTH)
  ) u_pre (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (pre_rec_valid),
      .rec          (pre_rec),
      .rec_pop      (pre_rec_pop),
      .item_valid   (pre_item_valid),
      .item_ready   (pre_item_ready),
      .item_addr    (pre_item_addr),
      .item_index   (pre_item_index),
      .item_read    (pre_item_read),
      .ret_valid    (pre_wr),
      .ret_index    (ret_tag[1][T_INDEX+:NW+2]),
      .ret_row_valid(ret_tag[1][T_READ]),
      .ret_data     (ret_word[1]),
      .vec_valid    (pre_vec_valid),
      .vec_data     (pre_vec_data),
      .vec_full     (pre_vec_full),
      .vec_pop      (pre_vec_pop),
      .walk_left    (f_acc && (state != S_IDLE)),
      .stream_left  (pre_stream_left)
  );

  // slot issue
  wire issue_idle;

  qn_dist_wgrad_issue #(
      .N    (N),
      .AW   (AW),
      .TAG_W(TAG_W),
      .REC_W(R_WIDTH)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .restart               (restart),
      .cst_k                 (f_k),
      .cst_oh                (cst_oh),
      .cst_ow                (cst_ow),
      .cst_w                 (f_w),
      .cst_r                 (cst_r),
      .cst_pl                (cst_pl),
      .cst_pr                (cst_pr),
      .cst_tag               (tag_q),
      .rec_valid             (iss_rec_valid),
      .rec                   (iss_rec),
      .rec_pop               (iss_rec_pop),
      .feed_head_data        (feed_head_data),
      .feed_head_valid       (feed_head_valid),
      .feed_next_full        (feed_next_full),
      .feed_primed           (feed_primed),
      .feed_advance          (feed_advance),
      .feed_shift            (feed_shift),
      .err_head_data         (err_head_data),
      .err_next_full         (err_next_full),
      .err_primed            (err_primed),
      .err_advance           (err_advance),
      .err_shift             (err_shift),
      .dist_arr_valid        (dist_arr_valid),
      .dist_arr_last         (dist_arr_last),
      .dist_arr_row_data     (dist_arr_row_data),
      .dist_arr_row_act      (dist_arr_row_act),
      .dist_arr_col_data     (dist_arr_col_data),
      .dist_arr_col_act      (dist_arr_col_act),
      .dist_arr_pre_valid    (dist_arr_pre_valid),
      .dist_arr_pre_data     (dist_arr_pre_data),
      .dist_arr_pre_full     (dist_arr_pre_full),
      .arr_dist_pre_ready    (arr_dist_pre_ready),
      .pre_vec_valid         (pre_vec_valid),
      .pre_vec_data          (pre_vec_data),
      .pre_vec_full          (pre_vec_full),
      .pre_vec_pop           (pre_vec_pop),
      .pre_stream_left       (pre_stream_left),
      .dist_wb_desc_valid    (dist_wb_desc_valid),
      .wb_dist_desc_ready    (wb_dist_desc_ready),
      .dist_wb_desc_base     (dist_wb_desc_base),
      .dist_wb_desc_rows     (dist_wb_desc_rows),
      .dist_wb_desc_phases   (dist_wb_desc_phases),
      .dist_wb_desc_cols     (dist_wb_desc_cols),
      .dist_wb_desc_lane_tile(dist_wb_desc_lane_tile),
      .dist_wb_desc_complete (dist_wb_desc_complete),
      .dist_wb_desc_combine  (dist_wb_desc_combine),
      .dist_wb_desc_discard  (dist_wb_desc_discard),
      .dist_wb_desc_last     (dist_wb_desc_last),
      .dist_wb_desc_tag      (dist_wb_desc_tag),
      .dist_regs_macs        (dist_regs_macs),
      .slot_phase            (slot_phase),
      .chain_credit          (chain_credit),
      .credit_spend          (credit_spend),
      .cmd_done              (cmd_done),
      .idle                  (issue_idle)
  );

  assign idle = (state == S_IDLE) && issue_idle && (port_pend == 2'b00);

endmodule
