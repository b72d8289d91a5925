// Writeback. Drained array vectors are matched with their descriptors, pass the combine adders,
// are packed into words and written through ports WB_A0 and WB_A1. The whole array path moves on
// one enable that drops while either array port queue is full. Vector and update words share WB_V.
module qn_wb #(
    parameter integer N = 16
) (
    clk,
    rst_n,
    arr_wb_valid,
    arr_wb_data,
    arr_wb_full,
    wb_arr_ready,
    arr_wb_b_valid,
    arr_wb_b_data,
    dist_wb_b_valid,
    dist_wb_b_head,
    dist_wb_b_base,
    dist_wb_b_stride,
    dist_wb_b_feats,
    dist_wb_b_cols,
    dist_wb_b_groups,
    dist_wb_b_fp32,
    dist_wb_b_acc,
    dist_wb_b_last,
    dist_wb_b_tag,
    dist_wb_b_data,
    wb_dist_b_credit,
    wb_dist_b_word_credit,
    dist_wb_desc_valid,
    wb_dist_desc_ready,
    dist_wb_desc_base,
    dist_wb_desc_row_stride,
    dist_wb_desc_phase_stride,
    dist_wb_desc_fp32,
    dist_wb_desc_words,
    dist_wb_desc_rows,
    dist_wb_desc_phases,
    dist_wb_desc_cols,
    dist_wb_desc_lane_tile,
    dist_wb_desc_complete,
    dist_wb_desc_combine,
    dist_wb_desc_transpose,
    dist_wb_desc_discard,
    dist_wb_desc_grad,
    dist_wb_desc_last,
    dist_wb_desc_tag,
    vec_wb_valid,
    wb_vec_ready,
    vec_wb_addr,
    vec_wb_data,
    vec_wb_fmt,
    vec_wb_grad,
    vec_wb_last,
    vec_wb_tag,
    upd_wb_valid,
    wb_upd_ready,
    upd_wb_addr,
    upd_wb_data,
    upd_wb_fmt,
    wb_upd_written,
    wb_cmd_arr_done,
    wb_cmd_arr_tag,
    wb_cmd_vec_done,
    wb_cmd_vec_tag,
    wb_upd_scr_words,
    wb_upd_scr_nonfinite,
    wb_upd_scr_overflow,
    upd_wb_ls_exp,
    wb_spad_wr_req,
    wb_spad_wr_addr,
    wb_spad_wr_data,
    spad_wb_wr_gnt
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 32;
  localparam integer VECTOR_W = N * VALUE_W;
  localparam integer LANES = QN_WORD_W / 16;
  localparam integer MIN_ARRAY_DIM = 4;
  localparam integer LANE_COUNT_W = $clog2(LANES + 1);
  localparam integer PHASE_COUNT_W = $clog2(QN_PHASES + 1);
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer WORDS_W = 2;
  localparam integer LANE_TILE_W = $clog2(LANES / MIN_ARRAY_DIM);
  localparam integer FORMAT_W = 2;
  localparam integer NONFINITE_W = $clog2(LANES + 1);
  localparam integer WB_PORTS = 3;
  localparam integer ARRAY_PORTS = 2;
  localparam integer PORT_A0 = QN_SPWR_WB_A0 - QN_SPWR_WB_A0;
  localparam integer PORT_V = QN_SPWR_WB_V - QN_SPWR_WB_A0;
  localparam integer REPORT_WORDS_W = $clog2(WB_PORTS + 1);
  localparam integer REPORT_NONFINITE_W = $clog2(WB_PORTS * LANES + 1);
  localparam integer EXP_W = 8;
  localparam integer BOUND_W = EXP_W + 2;
  localparam integer FP_BIAS = 127;
  localparam [31:0] OVERFLOW_BIASED_U = QN_OVF_EXP + FP_BIAS;
  localparam [BOUND_W-1:0] OVERFLOW_BIASED = OVERFLOW_BIASED_U[BOUND_W-1:0];
  localparam [31:0] EXP_FINITE_MAX_U = 254;
  localparam [BOUND_W-1:0] EXP_FINITE_MAX = EXP_FINITE_MAX_U[BOUND_W-1:0];
  localparam integer INDEX_W = $clog2(N) + PHASE_W;
  localparam integer WORD_META_W = QN_SPAD_AW + 1 + 1 + 1 + LANE_COUNT_W + LANE_TILE_W + 1 + 1 + 1
      + QN_TAG_W;
  localparam integer META_W = 1 + 1 + 1 + INDEX_W + WORD_META_W;

  input wire clk;
  input wire rst_n;
  input wire arr_wb_valid;
  input wire [VECTOR_W-1:0] arr_wb_data;
  input wire [N-1:0] arr_wb_full;
  output wire wb_arr_ready;
  input wire arr_wb_b_valid;
  input wire [VECTOR_W-1:0] arr_wb_b_data;
  input wire dist_wb_b_valid;
  input wire dist_wb_b_head;
  input wire [QN_SPAD_AW-1:0] dist_wb_b_base;
  input wire [7:0] dist_wb_b_stride;
  input wire [4:0] dist_wb_b_feats;
  input wire [4:0] dist_wb_b_cols;
  input wire [1:0] dist_wb_b_groups;
  input wire dist_wb_b_fp32;
  input wire dist_wb_b_acc;
  input wire dist_wb_b_last;
  input wire [QN_TAG_W-1:0] dist_wb_b_tag;
  input wire [QN_WORD_W-1:0] dist_wb_b_data;
  output wire wb_dist_b_credit;
  output wire wb_dist_b_word_credit;
  input wire dist_wb_desc_valid;
  output wire wb_dist_desc_ready;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_base;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_row_stride;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_phase_stride;
  input wire dist_wb_desc_fp32;
  input wire [WORDS_W-1:0] dist_wb_desc_words;
  input wire [LANE_COUNT_W-1:0] dist_wb_desc_rows;
  input wire [PHASE_COUNT_W-1:0] dist_wb_desc_phases;
  input wire [LANE_COUNT_W-1:0] dist_wb_desc_cols;
  input wire [LANE_TILE_W-1:0] dist_wb_desc_lane_tile;
  input wire dist_wb_desc_complete;
  input wire dist_wb_desc_combine;
  input wire dist_wb_desc_transpose;
  input wire dist_wb_desc_discard;
  input wire dist_wb_desc_grad;
  input wire dist_wb_desc_last;
  input wire [QN_TAG_W-1:0] dist_wb_desc_tag;
  input wire vec_wb_valid;
  output wire wb_vec_ready;
  input wire [QN_SPAD_AW-1:0] vec_wb_addr;
  input wire [QN_WORD_W-1:0] vec_wb_data;
  input wire [FORMAT_W-1:0] vec_wb_fmt;
  input wire vec_wb_grad;
  input wire vec_wb_last;
  input wire [QN_TAG_W-1:0] vec_wb_tag;
  input wire upd_wb_valid;
  output wire wb_upd_ready;
  input wire [QN_SPAD_AW-1:0] upd_wb_addr;
  input wire [QN_WORD_W-1:0] upd_wb_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Update words are masters and copies, which are not screened, so their format is not needed.
  input wire [FORMAT_W-1:0] upd_wb_fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire wb_upd_written;
  output reg wb_cmd_arr_done;
  output reg [QN_TAG_W-1:0] wb_cmd_arr_tag;
  output wire wb_cmd_vec_done;
  output wire [QN_TAG_W-1:0] wb_cmd_vec_tag;
  output reg [REPORT_WORDS_W-1:0] wb_upd_scr_words;
  output reg [REPORT_NONFINITE_W-1:0] wb_upd_scr_nonfinite;
  output reg wb_upd_scr_overflow;
  input wire [EXP_W-1:0] upd_wb_ls_exp;
  output wire [WB_PORTS-1:0] wb_spad_wr_req;
  output wire [WB_PORTS*QN_SPAD_AW-1:0] wb_spad_wr_addr;
  output wire [WB_PORTS*QN_WORD_W-1:0] wb_spad_wr_data;
  input wire [WB_PORTS-1:0] spad_wb_wr_gnt;

  // Overflow bound as a biased exponent field. A field at or above 56 + e + 127 is an overflow,
  // and past 254 no finite value can reach it.
  reg [EXP_W-1:0] overflow_exp;
  reg overflow_disabled;
  wire [BOUND_W-1:0] overflow_bound =
      OVERFLOW_BIASED + {{(BOUND_W - EXP_W) {upd_wb_ls_exp[EXP_W-1]}}, upd_wb_ls_exp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_exp      <= {EXP_W{1'b1}};
      overflow_disabled <= 1'b1;
    end else begin
      overflow_exp      <= overflow_bound[EXP_W-1:0];
      overflow_disabled <= overflow_bound > EXP_FINITE_MAX;
    end
  end

  // Everything from the tile store on moves with the array ports, and the stages ahead of it
  // also wait while the store cannot take their vector.
  wire [ ARRAY_PORTS-1:0] array_entry_ready;
  wire                    transpose_ready;
  wire                    en = &array_entry_ready;
  wire                    upstream_en = en && transpose_ready;

  // descriptors and drained vectors
  wire                    seq_valid_s0;
  wire                    seq_combine_s0;
  wire                    seq_transpose_s0;
  wire                    seq_group_end_s0;
  wire [     PHASE_W-1:0] seq_phase_s0;
  wire [    VECTOR_W-1:0] seq_data_s0;
  wire [           N-1:0] seq_full_s0;
  wire [  QN_SPAD_AW-1:0] seq_addr_s0;
  wire                    seq_write_s0;
  wire                    seq_fp32_s0;
  wire                    seq_two_words_s0;
  wire [LANE_COUNT_W-1:0] seq_lanes_s0;
  wire [ LANE_TILE_W-1:0] seq_lane_tile_s0;
  wire                    seq_complete_s0;
  wire [     INDEX_W-1:0] seq_index_s0;
  wire                    seq_grad_s0;
  wire                    seq_end_s0;
  wire [    QN_TAG_W-1:0] seq_tag_s0;

  qn_wb_seq #(
      .N(N)
  ) u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .en                       (upstream_en),
      .arr_wb_valid             (arr_wb_valid),
      .arr_wb_data              (arr_wb_data),
      .arr_wb_full              (arr_wb_full),
      .wb_arr_ready             (wb_arr_ready),
      .dist_wb_desc_valid       (dist_wb_desc_valid),
      .wb_dist_desc_ready       (wb_dist_desc_ready),
      .dist_wb_desc_base        (dist_wb_desc_base),
      .dist_wb_desc_row_stride  (dist_wb_desc_row_stride),
      .dist_wb_desc_phase_stride(dist_wb_desc_phase_stride),
      .dist_wb_desc_fp32        (dist_wb_desc_fp32),
      .dist_wb_desc_words       (dist_wb_desc_words),
      .dist_wb_desc_rows        (dist_wb_desc_rows),
      .dist_wb_desc_phases      (dist_wb_desc_phases),
      .dist_wb_desc_cols        (dist_wb_desc_cols),
      .dist_wb_desc_lane_tile   (dist_wb_desc_lane_tile),
      .dist_wb_desc_complete    (dist_wb_desc_complete),
      .dist_wb_desc_combine     (dist_wb_desc_combine),
      .dist_wb_desc_transpose   (dist_wb_desc_transpose),
      .dist_wb_desc_discard     (dist_wb_desc_discard),
      .dist_wb_desc_grad        (dist_wb_desc_grad),
      .dist_wb_desc_last        (dist_wb_desc_last),
      .dist_wb_desc_tag         (dist_wb_desc_tag),
      .seq_valid_s0             (seq_valid_s0),
      .seq_combine_s0           (seq_combine_s0),
      .seq_transpose_s0         (seq_transpose_s0),
      .seq_group_end_s0         (seq_group_end_s0),
      .seq_phase_s0             (seq_phase_s0),
      .seq_data_s0              (seq_data_s0),
      .seq_full_s0              (seq_full_s0),
      .seq_addr_s0              (seq_addr_s0),
      .seq_write_s0             (seq_write_s0),
      .seq_fp32_s0              (seq_fp32_s0),
      .seq_two_words_s0         (seq_two_words_s0),
      .seq_lanes_s0             (seq_lanes_s0),
      .seq_lane_tile_s0         (seq_lane_tile_s0),
      .seq_complete_s0          (seq_complete_s0),
      .seq_index_s0             (seq_index_s0),
      .seq_grad_s0              (seq_grad_s0),
      .seq_end_s0               (seq_end_s0),
      .seq_tag_s0               (seq_tag_s0)
  );

  // combine adders
  wire                   sum_valid;
  wire [   VECTOR_W-1:0] sum_data;
  wire [          N-1:0] sum_full;
  wire [     META_W-1:0] sum_meta;
  wire                   sum_transpose;
  wire                   sum_combine;
  wire                   sum_group_end;
  wire [    INDEX_W-1:0] sum_index;
  wire [WORD_META_W-1:0] sum_word_meta;

  qn_wb_combine #(
      .N     (N),
      .META_W(META_W)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .en(upstream_en),
      .in_valid(seq_valid_s0),
      .in_combine(seq_combine_s0),
      .in_phase(seq_phase_s0),
      .in_data(seq_data_s0),
      .in_full(seq_full_s0),
      .in_meta({
        seq_transpose_s0,
        seq_combine_s0,
        seq_group_end_s0,
        seq_index_s0,
        seq_addr_s0,
        seq_write_s0,
        seq_fp32_s0,
        seq_two_words_s0,
        seq_lanes_s0,
        seq_lane_tile_s0,
        seq_complete_s0,
        seq_grad_s0,
        seq_end_s0,
        seq_tag_s0
      }),
      .out_valid(sum_valid),
      .out_data(sum_data),
      .out_full(sum_full),
      .out_meta(sum_meta)
  );

  assign {sum_transpose, sum_combine, sum_group_end, sum_index, sum_word_meta} = sum_meta;

  // tile store for transposed groups
  wire                    tile_valid;
  wire [    VECTOR_W-1:0] tile_data;
  wire [           N-1:0] tile_full;
  wire [     INDEX_W-1:0] tile_index;
  wire [  QN_SPAD_AW-1:0] tile_addr;
  wire                    tile_write;
  wire                    tile_fp32;
  wire                    tile_two_words;
  wire [LANE_COUNT_W-1:0] tile_lanes;
  wire [ LANE_TILE_W-1:0] tile_lane_tile;
  wire                    tile_complete;
  wire                    tile_grad;
  wire                    tile_end;
  wire [    QN_TAG_W-1:0] tile_tag;

  qn_wb_transpose #(
      .N     (N),
      .META_W(WORD_META_W)
  ) u_transpose (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_ready(transpose_ready),
      .in_valid(sum_valid),
      .in_transpose(sum_transpose),
      .in_combine(sum_combine),
      .in_group_end(sum_group_end),
      .in_index(sum_index),
      .in_data(sum_data),
      .in_full(sum_full),
      .in_meta(sum_word_meta),
      .out_valid(tile_valid),
      .out_index(tile_index),
      .out_data(tile_data),
      .out_full(tile_full),
      .out_meta({
        tile_addr,
        tile_write,
        tile_fp32,
        tile_two_words,
        tile_lanes,
        tile_lane_tile,
        tile_complete,
        tile_grad,
        tile_end,
        tile_tag
      })
  );

  // words for the array ports
  wire [ARRAY_PORTS-1:0] entry_valid;
  wire [ARRAY_PORTS-1:0] entry_word;
  wire [ARRAY_PORTS-1:0] entry_fence;
  wire [  2*QN_TAG_W-1:0] entry_tag;
  wire [2*QN_SPAD_AW-1:0] entry_addr;
  wire [ 2*QN_WORD_W-1:0] entry_data;
  wire [ARRAY_PORTS-1:0] entry_numeric;
  wire [   2*NONFINITE_W-1:0] entry_nonfinite;
  wire [ARRAY_PORTS-1:0] entry_overflow;

  qn_wb_pack #(
      .N(N)
  ) u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .en               (en),
      .overflow_exp     (overflow_exp),
      .overflow_disabled(overflow_disabled),
      .in_valid         (tile_valid),
      .in_data          (tile_data),
      .in_full          (tile_full),
      .in_addr          (tile_addr),
      .in_write         (tile_write),
      .in_fp32          (tile_fp32),
      .in_two_words     (tile_two_words),
      .in_lanes         (tile_lanes),
      .in_lane_tile     (tile_lane_tile),
      .in_complete      (tile_complete),
      .in_index         (tile_index),
      .in_grad          (tile_grad),
      .in_end           (tile_end),
      .in_tag           (tile_tag),
      .entry_valid      (entry_valid),
      .entry_word       (entry_word),
      .entry_fence      (entry_fence),
      .entry_tag        (entry_tag),
      .entry_addr       (entry_addr),
      .entry_data       (entry_data),
      .entry_numeric    (entry_numeric),
      .entry_nonfinite  (entry_nonfinite),
      .entry_overflow   (entry_overflow)
  );

  // Mode B results share the array ports. A mode B fence waits until every mode A command before
  // it has pushed its own fence, so both ports hand out tokens in the same command order.
  wire [ARRAY_PORTS-1:0] b_push;
  wire                   b_word;
  wire                   b_fence;
  wire [   QN_TAG_W-1:0] b_tag;
  wire [ QN_SPAD_AW-1:0] b_addr;
  wire [  QN_WORD_W-1:0] b_data;
  wire                   b_numeric;
  wire [NONFINITE_W-1:0] b_nonfinite;
  wire                   b_overflow;
  reg  [            3:0] a_fences_owed;
  wire [ARRAY_PORTS-1:0] a_push = {ARRAY_PORTS{en}} & entry_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_fences_owed <= 4'd0;
    else
      a_fences_owed <= a_fences_owed +
          {3'd0, dist_wb_desc_valid && wb_dist_desc_ready && dist_wb_desc_last} -
          {3'd0, a_push[0] && entry_fence[0]};
  end

  qn_wb_b #(
      .N(N)
  ) u_b (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ovf_exp              (overflow_exp),
      .ovf_off              (overflow_disabled),
      .arr_wb_b_valid       (arr_wb_b_valid),
      .arr_wb_b_data        (arr_wb_b_data),
      .dist_wb_b_valid      (dist_wb_b_valid),
      .dist_wb_b_head       (dist_wb_b_head),
      .dist_wb_b_base       (dist_wb_b_base),
      .dist_wb_b_stride     (dist_wb_b_stride),
      .dist_wb_b_feats      (dist_wb_b_feats),
      .dist_wb_b_cols       (dist_wb_b_cols),
      .dist_wb_b_groups     (dist_wb_b_groups),
      .dist_wb_b_fp32       (dist_wb_b_fp32),
      .dist_wb_b_acc        (dist_wb_b_acc),
      .dist_wb_b_last       (dist_wb_b_last),
      .dist_wb_b_tag        (dist_wb_b_tag),
      .dist_wb_b_data       (dist_wb_b_data),
      .wb_dist_b_credit     (wb_dist_b_credit),
      .wb_dist_b_word_credit(wb_dist_b_word_credit),
      .port_ready           (array_entry_ready),
      .port_busy            (a_push),
      .fence_clear          (a_fences_owed == 4'd0),
      .ent_push             (b_push),
      .ent_word             (b_word),
      .ent_fence            (b_fence),
      .ent_tag              (b_tag),
      .ent_addr             (b_addr),
      .ent_data             (b_data),
      .ent_numeric          (b_numeric),
      .ent_nonfinite        (b_nonfinite),
      .ent_overflow         (b_overflow)
  );

  // array write ports
  wire [WB_PORTS-1:0] screen_numeric;
  wire [WB_PORTS*NONFINITE_W-1:0] screen_nonfinite;
  wire [WB_PORTS-1:0] screen_overflow;
  wire [ARRAY_PORTS-1:0] token_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both ports carry the same tag in a fence, so only port A0's copy is used.
  wire [ARRAY_PORTS*QN_TAG_W-1:0] token_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire token_pop = &token_valid;

  genvar g;
  generate
    for (g = 0; g < ARRAY_PORTS; g = g + 1) begin : g_array_port
      qn_wb_wport u_port (
          .clk             (clk),
          .rst_n           (rst_n),
          .entry_push      (a_push[g] || b_push[g]),
          .entry_ready     (array_entry_ready[g]),
          .entry_word      (b_push[g] ? b_word : entry_word[g]),
          .entry_fence     (b_push[g] ? b_fence : entry_fence[g]),
          .entry_tag       (b_push[g] ? b_tag : entry_tag[g*QN_TAG_W+:QN_TAG_W]),
          .entry_addr      (b_push[g] ? b_addr : entry_addr[g*QN_SPAD_AW+:QN_SPAD_AW]),
          .entry_data      (b_push[g] ? b_data : entry_data[g*QN_WORD_W+:QN_WORD_W]),
          .entry_numeric   (b_push[g] ? b_numeric : entry_numeric[g]),
          .entry_nonfinite (b_push[g] ? b_nonfinite : entry_nonfinite[g*NONFINITE_W+:NONFINITE_W]),
          .entry_overflow  (b_push[g] ? b_overflow : entry_overflow[g]),
          .wr_req          (wb_spad_wr_req[PORT_A0+g]),
          .wr_addr         (wb_spad_wr_addr[(PORT_A0+g)*QN_SPAD_AW+:QN_SPAD_AW]),
          .wr_data         (wb_spad_wr_data[(PORT_A0+g)*QN_WORD_W+:QN_WORD_W]),
          .wr_gnt          (spad_wb_wr_gnt[PORT_A0+g]),
          .screen_numeric  (screen_numeric[PORT_A0+g]),
          .screen_nonfinite(screen_nonfinite[(PORT_A0+g)*NONFINITE_W+:NONFINITE_W]),
          .screen_overflow (screen_overflow[PORT_A0+g]),
          .token_valid     (token_valid[g]),
          .token_tag       (token_tag[g*QN_TAG_W+:QN_TAG_W]),
          .token_pop       (token_pop)
      );
    end
  endgenerate

  // A command is done once both array ports have passed its fence.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_cmd_arr_done <= 1'b0;
      wb_cmd_arr_tag  <= {QN_TAG_W{1'b0}};
    end else begin
      wb_cmd_arr_done <= token_pop;
      wb_cmd_arr_tag  <= token_tag[0+:QN_TAG_W];
    end
  end

  // vector side port
  qn_wb_vport u_vport (
      .clk              (clk),
      .rst_n            (rst_n),
      .overflow_exp     (overflow_exp),
      .overflow_disabled(overflow_disabled),
      .vec_wb_valid     (vec_wb_valid),
      .wb_vec_ready     (wb_vec_ready),
      .vec_wb_addr      (vec_wb_addr),
      .vec_wb_data      (vec_wb_data),
      .vec_wb_fmt       (vec_wb_fmt),
      .vec_wb_grad      (vec_wb_grad),
      .vec_wb_last      (vec_wb_last),
      .vec_wb_tag       (vec_wb_tag),
      .upd_wb_valid     (upd_wb_valid),
      .wb_upd_ready     (wb_upd_ready),
      .upd_wb_addr      (upd_wb_addr),
      .upd_wb_data      (upd_wb_data),
      .wr_req           (wb_spad_wr_req[PORT_V]),
      .wr_addr          (wb_spad_wr_addr[PORT_V*QN_SPAD_AW+:QN_SPAD_AW]),
      .wr_data          (wb_spad_wr_data[PORT_V*QN_WORD_W+:QN_WORD_W]),
      .wr_gnt           (spad_wb_wr_gnt[PORT_V]),
      .screen_numeric   (screen_numeric[PORT_V]),
      .screen_nonfinite (screen_nonfinite[PORT_V*NONFINITE_W+:NONFINITE_W]),
      .screen_overflow  (screen_overflow[PORT_V]),
      .vector_done      (wb_cmd_vec_done),
      .vector_done_tag  (wb_cmd_vec_tag),
      .update_written   (wb_upd_written)
  );

  // screening report, one cycle after the grants
  reg [REPORT_WORDS_W-1:0] report_words;
  reg [REPORT_NONFINITE_W-1:0] report_nonfinite;
  integer port;

  always @(*) begin
    report_words = {REPORT_WORDS_W{1'b0}};
    report_nonfinite = {REPORT_NONFINITE_W{1'b0}};
    for (port = 0; port < WB_PORTS; port = port + 1) begin
      report_words = report_words + {{(REPORT_WORDS_W - 1) {1'b0}}, screen_numeric[port]};
      report_nonfinite = report_nonfinite + {{(REPORT_NONFINITE_W - NONFINITE_W) {1'b0}},
          screen_nonfinite[port*NONFINITE_W+:NONFINITE_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_upd_scr_words     <= {REPORT_WORDS_W{1'b0}};
      wb_upd_scr_nonfinite <= {REPORT_NONFINITE_W{1'b0}};
      wb_upd_scr_overflow  <= 1'b0;
    end else begin
      wb_upd_scr_words     <= report_words;
      wb_upd_scr_nonfinite <= report_nonfinite;
      wb_upd_scr_overflow  <= |screen_overflow;
    end
  end

endmodule
