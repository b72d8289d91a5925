// Convolution path of the distributor (CONV_FWD, CONV_BWD and OUTER).
// qn_dist_conv walks the command and its group records become scratchpad reads (qn_dist_rows) and
// slots (qn_dist_issue). Kernel words of CONV_FWD and error words of OUTER come straight from the
// scratchpad, those of CONV_BWD from the transposer (qn_dist_ktrans), and all of them pass through
// one kernel queue in reduction order.
module qn_dist_conv_path #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer RET_TAG_W = 13
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,

    // scratchpad read ports DIST_A0 and DIST_A1
    output wire [            1:0] dist_spad_rd_req,
    output wire [       2*AW-1:0] dist_spad_rd_addr,
    input  wire [            1:0] spad_dist_rd_gnt,
    input  wire [            1:0] spad_dist_rd_valid,
    input  wire [   2*WORD_W-1:0] spad_dist_rd_data,
    output wire [2*RET_TAG_W-1:0] dist_rd_tag,
    input  wire [2*RET_TAG_W-1:0] dist_rd_ret_tag,

    // array
    output wire                 dist_arr_valid,
    output wire                 dist_arr_mode,
    output wire                 dist_arr_last,
    output wire [     N*16-1:0] dist_arr_row_data,
    output wire [        N-1:0] dist_arr_row_act,
    output wire [     N*16-1:0] dist_arr_col_data,
    output wire [        N-1:0] dist_arr_col_act,
    output wire                 dist_arr_stat_load,
    output wire [$clog2(N)-1:0] dist_arr_stat_row,
    output wire                 dist_arr_pre_valid,
    output wire [     N*32-1:0] dist_arr_pre_data,
    output wire [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // writeback descriptors
    output wire             dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output wire [   AW-1:0] dist_wb_desc_base,
    output wire [   AW-1:0] dist_wb_desc_row_stride,
    output wire [   AW-1:0] dist_wb_desc_phase_stride,
    output wire             dist_wb_desc_fp32,
    output wire [      1:0] dist_wb_desc_words,
    output wire [      4:0] dist_wb_desc_rows,
    output wire [      2:0] dist_wb_desc_phases,
    output wire [      4:0] dist_wb_desc_cols,
    output wire [      1:0] dist_wb_desc_lane_tile,
    output wire             dist_wb_desc_complete,
    output wire             dist_wb_desc_combine,
    output wire             dist_wb_desc_transpose,
    output wire             dist_wb_desc_discard,
    output wire             dist_wb_desc_grad,
    output wire             dist_wb_desc_last,
    output wire [TAG_W-1:0] dist_wb_desc_tag,

    output wire [$clog2(N*N+1)-1:0] dist_regs_macs,

    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,
    output wire       cmd_done,

    // state seen by qn_dist and its bound checker
    output wire conv_busy,
    output wire rows_idle,
    output wire ktrans_idle,
    output wire issue_idle,
    output wire kq_push_ready,
    output wire rows_kern_push,
    output wire tr_kern_push
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer CNT_W = $clog2(N + 1);
  localparam integer KQ_DEPTH = 8;
  localparam integer KQ_CNT_W = $clog2(KQ_DEPTH + 1);
  localparam [KQ_CNT_W-1:0] KQ_FULL = KQ_DEPTH[KQ_CNT_W-1:0];
  localparam integer TILE_W = $clog2((1 << QN_F_FC_OUT_W) / N + 1);

  // verilator lint_off UNUSEDSIGNAL
  // kq_credit reserves the room at read time
  wire [KQ_CNT_W-1:0] kq_count;
  // verilator lint_on UNUSEDSIGNAL

  // loop generator
  wire [      AW-1:0] cst_kernel;
  wire [         4:0] cst_k;
  wire [         8:0] cst_taps;
  wire [      AW-1:0] cst_kernel_tile_words;
  wire [         6:0] cst_cin;
  wire [         6:0] cst_cout;
  wire [  TILE_W-1:0] cst_channel_tiles;
  wire [         8:0] cst_blocks;
  wire [         2:0] cst_row_words;
  wire [        15:0] cst_last_mask;
  wire                ktrans_start;
  wire                pre_start;
  wire [         7:0] cst_target_words;
  wire [        10:0] cst_neurons;
  wire [         6:0] cst_full_tiles;
  wire [         3:0] cst_partial_features;
  wire [      AW-1:0] cst_target;

  wire                grp_valid;
  wire                grp_ready;
  wire [      AW-1:0] grp_row_addr;
  wire [      AW-1:0] grp_kern_addr;
  wire [        15:0] grp_need;
  wire [         2:0] grp_last_word;
  wire [         3:0] grp_shift;
  wire [         4:0] grp_kern_words;
  wire [       N-1:0] grp_row_act;
  wire [   CNT_W-1:0] grp_row_cnt;
  wire [       N-1:0] grp_out_mask;
  wire [         3:0] grp_kmax;
  wire [         3:0] grp_klane;
  wire                grp_blk_last;
  wire                grp_cmd_last;
  wire [      AW-1:0] grp_desc_base;
  wire [      AW-1:0] grp_desc_row_stride;
  wire [      AW-1:0] grp_desc_phase_stride;
  wire                grp_desc_fp32;
  wire [         1:0] grp_desc_words;
  wire [         4:0] grp_desc_rows;
  wire [         2:0] grp_desc_phases;
  wire [         4:0] grp_desc_cols;
  wire [         1:0] grp_desc_lane_tile;
  wire                grp_desc_complete;
  wire                grp_desc_grad;
  wire [   TAG_W-1:0] grp_desc_tag;
  wire                grp_desc_discard;
  wire                grp_no_kern;
  wire                grp_pre_arm;

  qn_dist_conv #(
      .N     (N),
      .AW    (AW),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W),
      .TILE_W(TILE_W)
  ) u_conv (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (start),
      .start_cmd            (start_cmd),
      .start_tag            (start_tag),
      .cst_kernel           (cst_kernel),
      .cst_k                (cst_k),
      .cst_taps             (cst_taps),
      .cst_kernel_tile_words(cst_kernel_tile_words),
      .cst_cin              (cst_cin),
      .cst_cout             (cst_cout),
      .cst_channel_tiles    (cst_channel_tiles),
      .cst_blocks           (cst_blocks),
      .cst_row_words        (cst_row_words),
      .cst_last_mask        (cst_last_mask),
      .ktrans_start         (ktrans_start),
      .pre_start            (pre_start),
      .cst_target_words     (cst_target_words),
      .cst_neurons          (cst_neurons),
      .cst_full_tiles       (cst_full_tiles),
      .cst_partial_features (cst_partial_features),
      .cst_target           (cst_target),
      .grp_valid            (grp_valid),
      .grp_ready            (grp_ready),
      .grp_row_addr         (grp_row_addr),
      .grp_kern_addr        (grp_kern_addr),
      .grp_need             (grp_need),
      .grp_last_word        (grp_last_word),
      .grp_shift            (grp_shift),
      .grp_kern_words       (grp_kern_words),
      .grp_row_act          (grp_row_act),
      .grp_row_cnt          (grp_row_cnt),
      .grp_out_mask         (grp_out_mask),
      .grp_kmax             (grp_kmax),
      .grp_klane            (grp_klane),
      .grp_blk_last         (grp_blk_last),
      .grp_cmd_last         (grp_cmd_last),
      .grp_desc_base        (grp_desc_base),
      .grp_desc_row_stride  (grp_desc_row_stride),
      .grp_desc_phase_stride(grp_desc_phase_stride),
      .grp_desc_fp32        (grp_desc_fp32),
      .grp_desc_words       (grp_desc_words),
      .grp_desc_rows        (grp_desc_rows),
      .grp_desc_phases      (grp_desc_phases),
      .grp_desc_cols        (grp_desc_cols),
      .grp_desc_lane_tile   (grp_desc_lane_tile),
      .grp_desc_complete    (grp_desc_complete),
      .grp_desc_grad        (grp_desc_grad),
      .grp_desc_tag         (grp_desc_tag),
      .grp_desc_discard     (grp_desc_discard),
      .grp_no_kern          (grp_no_kern),
      .grp_pre_arm          (grp_pre_arm),
      .busy                 (conv_busy)
  );

  // a record goes to the fetcher and the issue queue together
  wire rows_ready;
  wire info_ready;
  assign grp_ready = rows_ready && info_ready;

  // kernel queue with read-time reservation
  reg  [KQ_CNT_W-1:0] kq_credit;
  wire                kq_avail = (kq_credit != {KQ_CNT_W{1'b0}});
  wire                rows_kern_take;
  wire                tr_kern_take;
  wire [  WORD_W-1:0] rows_kern_data;
  wire [    N*16-1:0] tr_kern_data;
  wire                kq_valid;
  wire                kq_pop;
  wire [  WORD_W-1:0] kq_data;
  wire                kq_take = rows_kern_take || tr_kern_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kq_credit <= KQ_FULL;
    else
      kq_credit <= kq_credit - {{(KQ_CNT_W - 1) {1'b0}}, kq_take} +
        {{(KQ_CNT_W - 1) {1'b0}}, kq_pop};
  end

  qn_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(KQ_DEPTH)
  ) u_kern_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rows_kern_push || tr_kern_push),
      .push_ready(kq_push_ready),
      .push_data (tr_kern_push ? {{(WORD_W - N * 16) {1'b0}}, tr_kern_data} : rows_kern_data),
      .pop_valid (kq_valid),
      .pop_ready (kq_pop),
      .pop_data  (kq_data),
      .count     (kq_count)
  );

  // preload stream
  wire                 pre_req;
  wire [       AW-1:0] pre_addr;
  wire                 pre_take;
  wire                 pre_ret_valid;
  wire                 pre_vec_valid;
  wire [     N*32-1:0] pre_vec_data;
  wire [        N-1:0] pre_vec_full;
  wire                 pre_vec_pop;
  wire                 pre_stream_left;

  // row fetch and staging
  wire [          1:0] tr_req;
  wire [     2*AW-1:0] tr_addr;
  wire [          7:0] tr_row;
  wire [          1:0] tr_take;
  wire [          1:0] tr_ret_valid;
  wire [          7:0] tr_ret_row;
  wire [ 2*WORD_W-1:0] ret_data;
  wire                 stg_release;
  wire [          1:0] stg_phase;
  wire                 stg_complete;
  wire [(N+16)*16-1:0] stg_win_data;
  wire [     N+16-1:0] stg_win_valid;

  qn_dist_rows #(
      .N        (N),
      .AW       (AW),
      .WORD_W   (WORD_W),
      .RET_TAG_W(RET_TAG_W)
  ) u_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .grp_valid         (grp_valid && info_ready),
      .grp_ready         (rows_ready),
      .grp_row_addr      (grp_row_addr),
      .grp_kern_addr     (grp_kern_addr),
      .grp_need          (grp_need),
      .grp_last_word     (grp_last_word),
      .grp_shift         (grp_shift),
      .grp_kern_words    (grp_kern_words),
      .cst_row_words     (cst_row_words),
      .cst_last_mask     (cst_last_mask),
      .kern_avail        (kq_avail),
      .kern_take         (rows_kern_take),
      .kern_push         (rows_kern_push),
      .kern_data         (rows_kern_data),
      .pre_req           (pre_req),
      .pre_addr          (pre_addr),
      .pre_take          (pre_take),
      .pre_ret_valid     (pre_ret_valid),
      .tr_req            (tr_req),
      .tr_addr           (tr_addr),
      .tr_row            (tr_row),
      .tr_take           (tr_take),
      .tr_ret_valid      (tr_ret_valid),
      .tr_ret_row        (tr_ret_row),
      .ret_data          (ret_data),
      .dist_spad_rd_req  (dist_spad_rd_req),
      .dist_spad_rd_addr (dist_spad_rd_addr),
      .spad_dist_rd_gnt  (spad_dist_rd_gnt),
      .spad_dist_rd_valid(spad_dist_rd_valid),
      .spad_dist_rd_data (spad_dist_rd_data),
      .rd_tag            (dist_rd_tag),
      .rd_ret_tag        (dist_rd_ret_tag),
      .stg_release       (stg_release),
      .stg_phase         (stg_phase),
      .stg_complete      (stg_complete),
      .stg_win_data      (stg_win_data),
      .stg_win_valid     (stg_win_valid),
      .idle              (rows_idle)
  );

  // backward kernel transposer
  qn_dist_ktrans #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .TILE_W(TILE_W)
  ) u_ktrans (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (ktrans_start),
      .cst_kernel           (cst_kernel),
      .cst_k                (cst_k),
      .cst_taps             (cst_taps),
      .cst_kernel_tile_words(cst_kernel_tile_words),
      .cst_cin              (cst_cin),
      .cst_cout             (cst_cout),
      .cst_channel_tiles    (cst_channel_tiles),
      .cst_blocks           (cst_blocks),
      .tr_req               (tr_req),
      .tr_addr              (tr_addr),
      .tr_row               (tr_row),
      .tr_take              (tr_take),
      .tr_ret_valid         (tr_ret_valid),
      .tr_ret_row           (tr_ret_row),
      .ret_data             (ret_data),
      .kern_avail           (kq_avail),
      .kern_take            (tr_kern_take),
      .kern_push            (tr_kern_push),
      .kern_data            (tr_kern_data),
      .idle                 (ktrans_idle)
  );

  // preload stream of accumulating commands

  qn_dist_pre #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .TILE_W(TILE_W)
  ) u_pre (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (pre_start),
      .cst_target          (cst_target),
      .cst_target_words    (cst_target_words),
      .cst_neurons         (cst_neurons),
      .cst_neuron_tiles    (cst_channel_tiles),
      .cst_full_tiles      (cst_full_tiles),
      .cst_partial_features(cst_partial_features),
      .pre_req             (pre_req),
      .pre_addr            (pre_addr),
      .pre_take            (pre_take),
      .pre_ret_valid       (pre_ret_valid),
      .pre_ret_data        (ret_data[0+:WORD_W]),
      .vec_valid           (pre_vec_valid),
      .vec_data            (pre_vec_data),
      .vec_full            (pre_vec_full),
      .vec_pop             (pre_vec_pop),
      .stream_left         (pre_stream_left)
  );

  // slot issue

  qn_dist_issue #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .TAG_W (TAG_W)
  ) u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .info_push                (grp_valid && grp_ready),
      .info_ready               (info_ready),
      .grp_row_act              (grp_row_act),
      .grp_row_cnt              (grp_row_cnt),
      .grp_out_mask             (grp_out_mask),
      .grp_kmax                 (grp_kmax),
      .grp_klane                (grp_klane),
      .grp_blk_last             (grp_blk_last),
      .grp_cmd_last             (grp_cmd_last),
      .grp_desc_base            (grp_desc_base),
      .grp_desc_row_stride      (grp_desc_row_stride),
      .grp_desc_phase_stride    (grp_desc_phase_stride),
      .grp_desc_fp32            (grp_desc_fp32),
      .grp_desc_words           (grp_desc_words),
      .grp_desc_rows            (grp_desc_rows),
      .grp_desc_phases          (grp_desc_phases),
      .grp_desc_cols            (grp_desc_cols),
      .grp_desc_lane_tile       (grp_desc_lane_tile),
      .grp_desc_complete        (grp_desc_complete),
      .grp_desc_grad            (grp_desc_grad),
      .grp_desc_tag             (grp_desc_tag),
      .grp_desc_discard         (grp_desc_discard),
      .grp_no_kern              (grp_no_kern),
      .grp_pre_arm              (grp_pre_arm),
      .stg_complete             (stg_complete),
      .stg_phase                (stg_phase),
      .stg_win_data             (stg_win_data),
      .stg_win_valid            (stg_win_valid),
      .stg_release              (stg_release),
      .kern_valid               (kq_valid),
      .kern_word                (kq_data),
      .kern_pop                 (kq_pop),
      .dist_arr_valid           (dist_arr_valid),
      .dist_arr_mode            (dist_arr_mode),
      .dist_arr_last            (dist_arr_last),
      .dist_arr_row_data        (dist_arr_row_data),
      .dist_arr_row_act         (dist_arr_row_act),
      .dist_arr_col_data        (dist_arr_col_data),
      .dist_arr_col_act         (dist_arr_col_act),
      .dist_arr_stat_load       (dist_arr_stat_load),
      .dist_arr_stat_row        (dist_arr_stat_row),
      .dist_arr_pre_valid       (dist_arr_pre_valid),
      .dist_arr_pre_data        (dist_arr_pre_data),
      .dist_arr_pre_full        (dist_arr_pre_full),
      .arr_dist_pre_ready       (arr_dist_pre_ready),
      .pre_vec_valid            (pre_vec_valid),
      .pre_vec_data             (pre_vec_data),
      .pre_vec_full             (pre_vec_full),
      .pre_vec_pop              (pre_vec_pop),
      .pre_stream_left          (pre_stream_left),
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
      .dist_regs_macs           (dist_regs_macs),
      .slot_phase               (slot_phase),
      .chain_credit             (chain_credit),
      .credit_spend             (credit_spend),
      .cmd_done                 (cmd_done),
      .idle                     (issue_idle)
  );

endmodule
