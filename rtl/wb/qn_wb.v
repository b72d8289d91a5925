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

  localparam integer VEC_W = N * 32;
  localparam integer COLS_W = 5;
  localparam integer COUNT_W = 5;
  localparam integer WB_PORTS = 3;
  localparam integer PORT_A0 = QN_SPWR_WB_A0 - QN_SPWR_WB_A0;
  localparam integer PORT_A1 = QN_SPWR_WB_A1 - QN_SPWR_WB_A0;
  localparam integer PORT_V = QN_SPWR_WB_V - QN_SPWR_WB_A0;
  localparam integer FP_BIAS = 127;
  localparam [31:0] OVF_BIASED_U = QN_OVF_EXP + FP_BIAS;
  localparam [9:0] OVF_BIASED = OVF_BIASED_U[9:0];
  localparam [9:0] EXP_FINITE_MAX = 10'd254;
  localparam integer INDEX_W = $clog2(N) + 2;
  localparam integer META_W = QN_SPAD_AW + 1 + 1 + 1 + COLS_W + 2 + 1 + INDEX_W + 1 + 1 + QN_TAG_W;

  input wire clk;
  input wire rst_n;
  input wire arr_wb_valid;
  input wire [VEC_W-1:0] arr_wb_data;
  input wire [N-1:0] arr_wb_full;
  output wire wb_arr_ready;
  input wire arr_wb_b_valid;
  input wire [VEC_W-1:0] arr_wb_b_data;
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
  input wire [1:0] dist_wb_desc_words;
  input wire [4:0] dist_wb_desc_rows;
  input wire [2:0] dist_wb_desc_phases;
  input wire [COLS_W-1:0] dist_wb_desc_cols;
  input wire [1:0] dist_wb_desc_lane_tile;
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
  input wire [1:0] vec_wb_fmt;
  input wire vec_wb_grad;
  input wire vec_wb_last;
  input wire [QN_TAG_W-1:0] vec_wb_tag;
  input wire upd_wb_valid;
  output wire wb_upd_ready;
  input wire [QN_SPAD_AW-1:0] upd_wb_addr;
  input wire [QN_WORD_W-1:0] upd_wb_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // Update words are masters and copies, which are not screened, so their format is not needed.
  input wire [1:0] upd_wb_fmt;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire wb_upd_written;
  output reg wb_cmd_arr_done;
  output reg [QN_TAG_W-1:0] wb_cmd_arr_tag;
  output wire wb_cmd_vec_done;
  output wire [QN_TAG_W-1:0] wb_cmd_vec_tag;
  output reg [1:0] wb_upd_scr_words;
  output reg [5:0] wb_upd_scr_nonfinite;
  output reg wb_upd_scr_overflow;
  input wire [7:0] upd_wb_ls_exp;
  output wire [WB_PORTS-1:0] wb_spad_wr_req;
  output wire [WB_PORTS*QN_SPAD_AW-1:0] wb_spad_wr_addr;
  output wire [WB_PORTS*QN_WORD_W-1:0] wb_spad_wr_data;
  input wire [WB_PORTS-1:0] spad_wb_wr_gnt;

  // Overflow bound as a biased exponent field. A field at or above 56 + e + 127 is an overflow,
  // and past 254 no finite value can reach it.
  reg  [7:0] ovf_exp;
  reg        ovf_off;
  wire [9:0] ovf_bound = OVF_BIASED + {{2{upd_wb_ls_exp[7]}}, upd_wb_ls_exp};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_exp <= 8'hFF;
      ovf_off <= 1'b1;
    end else begin
      ovf_exp <= ovf_bound[7:0];
      ovf_off <= ovf_bound > EXP_FINITE_MAX;
    end
  end

  // array path enable
  wire [           1:0] arr_ent_ready;
  wire                  en = &arr_ent_ready;

  // descriptors and drained vectors
  wire                  seq_valid_s0;
  wire                  seq_combine_s0;
  wire [           1:0] seq_phase_s0;
  wire [     VEC_W-1:0] seq_data_s0;
  wire [         N-1:0] seq_full_s0;
  wire [QN_SPAD_AW-1:0] seq_addr_s0;
  wire                  seq_write_s0;
  wire                  seq_fp32_s0;
  wire                  seq_two_words_s0;
  wire [    COLS_W-1:0] seq_cols_s0;
  wire [           1:0] seq_lane_tile_s0;
  wire                  seq_complete_s0;
  wire [   INDEX_W-1:0] seq_index_s0;
  wire                  seq_grad_s0;
  wire                  seq_end_s0;
  wire [  QN_TAG_W-1:0] seq_tag_s0;

  qn_wb_seq #(
      .N(N)
  ) u_seq (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .en                       (en),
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
      .seq_phase_s0             (seq_phase_s0),
      .seq_data_s0              (seq_data_s0),
      .seq_full_s0              (seq_full_s0),
      .seq_addr_s0              (seq_addr_s0),
      .seq_write_s0             (seq_write_s0),
      .seq_fp32_s0              (seq_fp32_s0),
      .seq_two_words_s0         (seq_two_words_s0),
      .seq_cols_s0              (seq_cols_s0),
      .seq_lane_tile_s0         (seq_lane_tile_s0),
      .seq_complete_s0          (seq_complete_s0),
      .seq_index_s0             (seq_index_s0),
      .seq_grad_s0              (seq_grad_s0),
      .seq_end_s0               (seq_end_s0),
      .seq_tag_s0               (seq_tag_s0)
  );

  // combine adders
  wire                  sum_valid;
  wire [     VEC_W-1:0] sum_data;
  wire [         N-1:0] sum_full;
  wire [    META_W-1:0] sum_meta;
  wire [QN_SPAD_AW-1:0] sum_addr;
  wire                  sum_write;
  wire                  sum_fp32;
  wire                  sum_two_words;
  wire [    COLS_W-1:0] sum_cols;
  wire [           1:0] sum_lane_tile;
  wire                  sum_complete;
  wire [   INDEX_W-1:0] sum_index;
  wire                  sum_grad;
  wire                  sum_end;
  wire [  QN_TAG_W-1:0] sum_tag;

  qn_wb_combine #(
      .N     (N),
      .META_W(META_W)
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_valid(seq_valid_s0),
      .in_combine(seq_combine_s0),
      .in_phase(seq_phase_s0),
      .in_data(seq_data_s0),
      .in_full(seq_full_s0),
      .in_meta({
        seq_addr_s0,
        seq_write_s0,
        seq_fp32_s0,
        seq_two_words_s0,
        seq_cols_s0,
        seq_lane_tile_s0,
        seq_complete_s0,
        seq_index_s0,
        seq_grad_s0,
        seq_end_s0,
        seq_tag_s0
      }),
      .out_valid(sum_valid),
      .out_data(sum_data),
      .out_full(sum_full),
      .out_meta(sum_meta)
  );

  assign {sum_addr, sum_write, sum_fp32, sum_two_words, sum_cols, sum_lane_tile, sum_complete,
          sum_index, sum_grad, sum_end, sum_tag} = sum_meta;

  // words for the array ports
  wire [             1:0] ent_valid;
  wire [             1:0] ent_word;
  wire [             1:0] ent_fence;
  wire [  2*QN_TAG_W-1:0] ent_tag;
  wire [2*QN_SPAD_AW-1:0] ent_addr;
  wire [ 2*QN_WORD_W-1:0] ent_data;
  wire [             1:0] ent_numeric;
  wire [   2*COUNT_W-1:0] ent_nonfinite;
  wire [             1:0] ent_overflow;

  qn_wb_pack #(
      .N(N)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .ovf_exp      (ovf_exp),
      .ovf_off      (ovf_off),
      .in_valid     (sum_valid),
      .in_data      (sum_data),
      .in_full      (sum_full),
      .in_addr      (sum_addr),
      .in_write     (sum_write),
      .in_fp32      (sum_fp32),
      .in_two_words (sum_two_words),
      .in_cols      (sum_cols),
      .in_lane_tile (sum_lane_tile),
      .in_complete  (sum_complete),
      .in_index     (sum_index),
      .in_grad      (sum_grad),
      .in_end       (sum_end),
      .in_tag       (sum_tag),
      .ent_valid    (ent_valid),
      .ent_word     (ent_word),
      .ent_fence    (ent_fence),
      .ent_tag      (ent_tag),
      .ent_addr     (ent_addr),
      .ent_data     (ent_data),
      .ent_numeric  (ent_numeric),
      .ent_nonfinite(ent_nonfinite),
      .ent_overflow (ent_overflow)
  );

  // Mode B results share the array ports. A mode B fence waits until every mode A command before
  // it has pushed its own fence, so both ports hand out tokens in the same command order.
  wire [             1:0] b_push;
  wire                    b_word;
  wire                    b_fence;
  wire [    QN_TAG_W-1:0] b_tag;
  wire [  QN_SPAD_AW-1:0] b_addr;
  wire [   QN_WORD_W-1:0] b_data;
  wire                    b_numeric;
  wire [     COUNT_W-1:0] b_nonfinite;
  wire                    b_overflow;
  reg  [             3:0] a_fences_owed;
  wire [             1:0] a_push = {2{en}} & ent_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_fences_owed <= 4'd0;
    else
      a_fences_owed <= a_fences_owed +
          {3'd0, dist_wb_desc_valid && wb_dist_desc_ready && dist_wb_desc_last} -
          {3'd0, a_push[0] && ent_fence[0]};
  end

  qn_wb_b #(
      .N(N)
  ) u_b (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ovf_exp              (ovf_exp),
      .ovf_off              (ovf_off),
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
      .port_ready           (arr_ent_ready),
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
  wire [WB_PORTS-1:0] scr_numeric;
  wire [WB_PORTS*COUNT_W-1:0] scr_nonfinite;
  wire [WB_PORTS-1:0] scr_overflow;
  wire [1:0] token_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Both ports carry the same tag in a fence, so only port A0's copy is used.
  wire [2*QN_TAG_W-1:0] token_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire token_pop = &token_valid;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_arr_port
      qn_wb_wport u_port (
          .clk          (clk),
          .rst_n        (rst_n),
          .ent_push     (a_push[g] || b_push[g]),
          .ent_ready    (arr_ent_ready[g]),
          .ent_word     (b_push[g] ? b_word : ent_word[g]),
          .ent_fence    (b_push[g] ? b_fence : ent_fence[g]),
          .ent_tag      (b_push[g] ? b_tag : ent_tag[g*QN_TAG_W+:QN_TAG_W]),
          .ent_addr     (b_push[g] ? b_addr : ent_addr[g*QN_SPAD_AW+:QN_SPAD_AW]),
          .ent_data     (b_push[g] ? b_data : ent_data[g*QN_WORD_W+:QN_WORD_W]),
          .ent_numeric  (b_push[g] ? b_numeric : ent_numeric[g]),
          .ent_nonfinite(b_push[g] ? b_nonfinite : ent_nonfinite[g*COUNT_W+:COUNT_W]),
          .ent_overflow (b_push[g] ? b_overflow : ent_overflow[g]),
          .wr_req       (wb_spad_wr_req[PORT_A0+g]),
          .wr_addr      (wb_spad_wr_addr[(PORT_A0+g)*QN_SPAD_AW+:QN_SPAD_AW]),
          .wr_data      (wb_spad_wr_data[(PORT_A0+g)*QN_WORD_W+:QN_WORD_W]),
          .wr_gnt       (spad_wb_wr_gnt[PORT_A0+g]),
          .scr_numeric  (scr_numeric[PORT_A0+g]),
          .scr_nonfinite(scr_nonfinite[(PORT_A0+g)*COUNT_W+:COUNT_W]),
          .scr_overflow (scr_overflow[PORT_A0+g]),
          .token_valid  (token_valid[g]),
          .token_tag    (token_tag[g*QN_TAG_W+:QN_TAG_W]),
          .token_pop    (token_pop)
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
      .clk          (clk),
      .rst_n        (rst_n),
      .ovf_exp      (ovf_exp),
      .ovf_off      (ovf_off),
      .vec_wb_valid (vec_wb_valid),
      .wb_vec_ready (wb_vec_ready),
      .vec_wb_addr  (vec_wb_addr),
      .vec_wb_data  (vec_wb_data),
      .vec_wb_fmt   (vec_wb_fmt),
      .vec_wb_grad  (vec_wb_grad),
      .vec_wb_last  (vec_wb_last),
      .vec_wb_tag   (vec_wb_tag),
      .upd_wb_valid (upd_wb_valid),
      .wb_upd_ready (wb_upd_ready),
      .upd_wb_addr  (upd_wb_addr),
      .upd_wb_data  (upd_wb_data),
      .wr_req       (wb_spad_wr_req[PORT_V]),
      .wr_addr      (wb_spad_wr_addr[PORT_V*QN_SPAD_AW+:QN_SPAD_AW]),
      .wr_data      (wb_spad_wr_data[PORT_V*QN_WORD_W+:QN_WORD_W]),
      .wr_gnt       (spad_wb_wr_gnt[PORT_V]),
      .scr_numeric  (scr_numeric[PORT_V]),
      .scr_nonfinite(scr_nonfinite[PORT_V*COUNT_W+:COUNT_W]),
      .scr_overflow (scr_overflow[PORT_V]),
      .vec_done     (wb_cmd_vec_done),
      .vec_done_tag (wb_cmd_vec_tag),
      .upd_written  (wb_upd_written)
  );

  // screening report, one cycle after the grants
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_upd_scr_words     <= 2'd0;
      wb_upd_scr_nonfinite <= 6'd0;
      wb_upd_scr_overflow  <= 1'b0;
    end else begin
      wb_upd_scr_words <= {1'b0, scr_numeric[PORT_A0]} + {1'b0, scr_numeric[PORT_A1]}
          + {1'b0, scr_numeric[PORT_V]};
      wb_upd_scr_nonfinite <= {1'b0, scr_nonfinite[PORT_A0*COUNT_W+:COUNT_W]}
          + {1'b0, scr_nonfinite[PORT_A1*COUNT_W+:COUNT_W]}
          + {1'b0, scr_nonfinite[PORT_V*COUNT_W+:COUNT_W]};
      wb_upd_scr_overflow <= |scr_overflow;
    end
  end

endmodule
