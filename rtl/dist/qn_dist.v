// Array sequencer of the distributor.
// We take one array command at a time, walk it in qn_dist_conv and turn its group records into
// scratchpad reads (qn_dist_rows) and slots (qn_dist_issue). Kernel words of CONV_FWD and error
// words of OUTER come straight from the scratchpad, those of CONV_BWD from the transposer
// (qn_dist_ktrans), and all of them pass through one kernel queue in reduction order. FC_FWD and
// FC_BWD run in their own sequencer (qn_dist_fc, qn_dist_fc_slot). CONV_WGRAD is not sequenced
// here, it is accepted and dropped.
module qn_dist #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3
) (
    input wire clk,
    input wire rst_n,

    // command queue
    input  wire             cmd_dist_valid,
    output wire             dist_cmd_ready,
    input  wire [CMD_W-1:0] cmd_dist_cmd,
    input  wire [TAG_W-1:0] cmd_dist_tag,

    // scratchpad read ports DIST_A0 and DIST_A1
    output wire [         1:0] dist_spad_rd_req,
    output wire [    2*AW-1:0] dist_spad_rd_addr,
    input  wire [         1:0] spad_dist_rd_gnt,
    input  wire [         1:0] spad_dist_rd_valid,
    input  wire [2*WORD_W-1:0] spad_dist_rd_data,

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
    input  wire                 arr_dist_chain_credit,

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

    // mode B word columns and partial sums
    output wire              dist_wb_b_valid,
    output wire              dist_wb_b_head,
    output wire [    AW-1:0] dist_wb_b_base,
    output wire [       7:0] dist_wb_b_stride,
    output wire [       4:0] dist_wb_b_feats,
    output wire [       4:0] dist_wb_b_cols,
    output wire [       1:0] dist_wb_b_groups,
    output wire              dist_wb_b_fp32,
    output wire              dist_wb_b_acc,
    output wire              dist_wb_b_last,
    output wire [ TAG_W-1:0] dist_wb_b_tag,
    output wire [WORD_W-1:0] dist_wb_b_data,
    input  wire              wb_dist_b_credit,
    input  wire              wb_dist_b_word_credit,

    // registers
    output wire [$clog2(N*N+1)-1:0] dist_regs_macs,
    output reg                      dist_regs_busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer CNT_W = $clog2(N + 1);
  localparam integer KQ_DEPTH = 8;
  localparam integer KQ_CNT_W = $clog2(KQ_DEPTH + 1);
  localparam [KQ_CNT_W-1:0] KQ_FULL = KQ_DEPTH[KQ_CNT_W-1:0];
  localparam integer STAGES = 3;
  localparam integer TILE_W = $clog2((1 << QN_F_FC_OUT_W) / N + 1);

  // verilator lint_off UNUSEDSIGNAL
  // observed by the bound checker only
  wire conv_busy;
  wire [KQ_CNT_W-1:0] kq_count;
  wire kq_push_ready;
  wire rows_idle;
  wire ktrans_idle;
  wire issue_idle;
  wire fc_idle;
  // verilator lint_on UNUSEDSIGNAL

  // command accept
  wire [QN_F_OP_W-1:0] opcode = cmd_dist_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire cmd_take = cmd_dist_valid && !dist_regs_busy;
  wire                 conv_known = (opcode == QN_OP_CONV_FWD) || (opcode == QN_OP_CONV_BWD) ||
      (opcode == QN_OP_OUTER);
  wire fc_known = (opcode == QN_OP_FC_FWD) || (opcode == QN_OP_FC_BWD);
  wire cmd_known = conv_known || fc_known;
  wire conv_done;
  wire fc_done;
  wire cmd_done = conv_done || fc_done;

  // The sequencer of the latest command owns the slot outputs, so idle slots keep its mode.
  reg fc_owner;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fc_owner <= 1'b0;
    else if (cmd_take && fc_known) fc_owner <= 1'b1;
    else if (cmd_take && conv_known) fc_owner <= 1'b0;
  end

  assign dist_cmd_ready = !dist_regs_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_regs_busy <= 1'b0;
    else if (cmd_take && cmd_known) dist_regs_busy <= 1'b1;
    else if (cmd_done) dist_regs_busy <= 1'b0;
  end

  // Slot rotation and chain credit, shared by every pattern sequencer. Slot t of the array is in
  // phase t mod 4 counted from reset, and one chain credit is held from reset until the first block
  // end spends it.
  reg  [1:0] slot_phase;
  reg        chain_credit;
  wire       credit_spend;
  wire       conv_spend;
  wire       fc_spend;

  assign credit_spend = conv_spend || fc_spend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase <= 2'd0;
      chain_credit <= 1'b1;
    end else begin
      slot_phase <= slot_phase + 2'd1;
      if (credit_spend) chain_credit <= 1'b0;
      else if (arr_dist_chain_credit) chain_credit <= 1'b1;
    end
  end

  // loop generator
  wire [   AW-1:0] cst_kernel;
  wire [      4:0] cst_k;
  wire [      8:0] cst_taps;
  wire [   AW-1:0] cst_kernel_tile_words;
  wire [      6:0] cst_cin;
  wire [      6:0] cst_cout;
  wire [TILE_W-1:0] cst_channel_tiles;
  wire [      8:0] cst_blocks;
  wire [      2:0] cst_row_words;
  wire [     15:0] cst_last_mask;
  wire             ktrans_start;
  wire             pre_start;
  wire [      7:0] cst_target_words;
  wire [     10:0] cst_neurons;
  wire [      6:0] cst_full_tiles;
  wire [      3:0] cst_partial_features;
  wire [   AW-1:0] cst_target;

  wire             grp_valid;
  wire             grp_ready;
  wire [   AW-1:0] grp_row_addr;
  wire [   AW-1:0] grp_kern_addr;
  wire [     15:0] grp_need;
  wire [      2:0] grp_last_word;
  wire [      3:0] grp_shift;
  wire [      4:0] grp_kern_words;
  wire [    N-1:0] grp_row_act;
  wire [CNT_W-1:0] grp_row_cnt;
  wire [    N-1:0] grp_out_mask;
  wire [      3:0] grp_kmax;
  wire [      3:0] grp_klane;
  wire             grp_blk_last;
  wire             grp_cmd_last;
  wire [   AW-1:0] grp_desc_base;
  wire [   AW-1:0] grp_desc_row_stride;
  wire [   AW-1:0] grp_desc_phase_stride;
  wire             grp_desc_fp32;
  wire [      1:0] grp_desc_words;
  wire [      4:0] grp_desc_rows;
  wire [      2:0] grp_desc_phases;
  wire [      4:0] grp_desc_cols;
  wire [      1:0] grp_desc_lane_tile;
  wire             grp_desc_complete;
  wire             grp_desc_grad;
  wire [TAG_W-1:0] grp_desc_tag;
  wire             grp_desc_discard;
  wire             grp_no_kern;
  wire             grp_pre_arm;

  qn_dist_conv #(
      .N     (N),
      .AW    (AW),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W),
      .TILE_W(TILE_W)
  ) u_conv (
      .clk                  (clk),
      .rst_n                (rst_n),
      .start                (cmd_take && conv_known),
      .start_cmd            (cmd_dist_cmd),
      .start_tag            (cmd_dist_tag),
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
  wire                rows_kern_push;
  wire [  WORD_W-1:0] rows_kern_data;
  wire                tr_kern_push;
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

  // convolution side outputs, muxed with the fully connected sequencer below
  wire [                 1:0] conv_rd_req;
  wire [            2*AW-1:0] conv_rd_addr;
  wire [                 1:0] fc_ret_due;
  wire                        conv_arr_valid;
  wire                        conv_arr_mode;
  wire                        conv_arr_last;
  wire [            N*16-1:0] conv_arr_row_data;
  wire [               N-1:0] conv_arr_row_act;
  wire [            N*16-1:0] conv_arr_col_data;
  wire [               N-1:0] conv_arr_col_act;
  wire                        conv_arr_stat_load;
  wire [         $clog2(N)-1:0] conv_arr_stat_row;
  wire                        conv_arr_pre_valid;
  wire [            N*32-1:0] conv_arr_pre_data;
  wire [               N-1:0] conv_arr_pre_full;
  wire                        conv_wb_desc_valid;
  wire [              AW-1:0] conv_wb_desc_base;
  wire [              AW-1:0] conv_wb_desc_row_stride;
  wire [              AW-1:0] conv_wb_desc_phase_stride;
  wire                        conv_wb_desc_fp32;
  wire [                 1:0] conv_wb_desc_words;
  wire [                 4:0] conv_wb_desc_rows;
  wire [                 2:0] conv_wb_desc_phases;
  wire [                 4:0] conv_wb_desc_cols;
  wire [                 1:0] conv_wb_desc_lane_tile;
  wire                        conv_wb_desc_complete;
  wire                        conv_wb_desc_combine;
  wire                        conv_wb_desc_transpose;
  wire                        conv_wb_desc_discard;
  wire                        conv_wb_desc_grad;
  wire                        conv_wb_desc_last;
  wire [             TAG_W-1:0] conv_wb_desc_tag;
  wire [$clog2(N*N+1)-1:0]    conv_macs;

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
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .STAGES(STAGES)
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
      .dist_spad_rd_req  (conv_rd_req),
      .dist_spad_rd_addr (conv_rd_addr),
      .spad_dist_rd_gnt  (spad_dist_rd_gnt & conv_rd_req),
      .spad_dist_rd_valid(spad_dist_rd_valid & ~fc_ret_due),
      .spad_dist_rd_data (spad_dist_rd_data),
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
      .dist_arr_valid           (conv_arr_valid),
      .dist_arr_mode            (conv_arr_mode),
      .dist_arr_last            (conv_arr_last),
      .dist_arr_row_data        (conv_arr_row_data),
      .dist_arr_row_act         (conv_arr_row_act),
      .dist_arr_col_data        (conv_arr_col_data),
      .dist_arr_col_act         (conv_arr_col_act),
      .dist_arr_stat_load       (conv_arr_stat_load),
      .dist_arr_stat_row        (conv_arr_stat_row),
      .dist_arr_pre_valid       (conv_arr_pre_valid),
      .dist_arr_pre_data        (conv_arr_pre_data),
      .dist_arr_pre_full        (conv_arr_pre_full),
      .arr_dist_pre_ready       (arr_dist_pre_ready),
      .pre_vec_valid            (pre_vec_valid),
      .pre_vec_data             (pre_vec_data),
      .pre_vec_full             (pre_vec_full),
      .pre_vec_pop              (pre_vec_pop),
      .pre_stream_left          (pre_stream_left),
      .dist_wb_desc_valid       (conv_wb_desc_valid),
      .wb_dist_desc_ready       (wb_dist_desc_ready),
      .dist_wb_desc_base        (conv_wb_desc_base),
      .dist_wb_desc_row_stride  (conv_wb_desc_row_stride),
      .dist_wb_desc_phase_stride(conv_wb_desc_phase_stride),
      .dist_wb_desc_fp32        (conv_wb_desc_fp32),
      .dist_wb_desc_words       (conv_wb_desc_words),
      .dist_wb_desc_rows        (conv_wb_desc_rows),
      .dist_wb_desc_phases      (conv_wb_desc_phases),
      .dist_wb_desc_cols        (conv_wb_desc_cols),
      .dist_wb_desc_lane_tile   (conv_wb_desc_lane_tile),
      .dist_wb_desc_complete    (conv_wb_desc_complete),
      .dist_wb_desc_combine     (conv_wb_desc_combine),
      .dist_wb_desc_transpose   (conv_wb_desc_transpose),
      .dist_wb_desc_discard     (conv_wb_desc_discard),
      .dist_wb_desc_grad        (conv_wb_desc_grad),
      .dist_wb_desc_last        (conv_wb_desc_last),
      .dist_wb_desc_tag         (conv_wb_desc_tag),
      .dist_regs_macs           (conv_macs),
      .slot_phase               (slot_phase),
      .chain_credit             (chain_credit),
      .credit_spend             (conv_spend),
      .cmd_done                 (conv_done),
      .idle                     (issue_idle)
  );

  // fully connected sequencer
  localparam integer FC_REC_W = 42 + 2 * N + AW;
  localparam integer FC_IDX_W = $clog2(2 * N);

  wire                        fc_fwd;
  wire                        fc_acc;
  wire                        fc_fp32;
  wire [           TAG_W-1:0] fc_tag;
  wire                        fc_rec_push;
  wire                        fc_rec_ready;
  wire [        FC_REC_W-1:0] fc_rec_data;
  wire [                 1:0] fc_bank_ready;
  wire                        fc_ret_row_valid;
  wire [        FC_IDX_W-1:0] fc_ret_row_index;
  wire                        fc_ret_col_valid;
  wire [                 1:0] fc_ret_col_dest;
  wire [        FC_IDX_W-1:0] fc_ret_col_index;
  wire [        2*WORD_W-1:0] fc_ret_data;
  wire                        fc_pre_loaded;
  wire                        fc_pre_more;
  wire [           CNT_W-1:0] fc_pre_rows;
  wire [           CNT_W-1:0] fc_pre_cols;
  wire                        fc_pre_upper;
  wire                        fc_pre_release;
  wire                        fc_reader_idle;
  wire [                 1:0] fc_rd_req;
  wire [            2*AW-1:0] fc_rd_addr;

  // The sequencer reads only once every convolution read has returned, and the returns are
  // steered by who was granted, at the fixed read latency.
  reg  [QN_SPAD_RD_LAT*2-1:0] conv_ret_pipe;
  reg  [QN_SPAD_RD_LAT*2-1:0] fc_ret_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_ret_pipe <= {(QN_SPAD_RD_LAT * 2) {1'b0}};
      fc_ret_pipe   <= {(QN_SPAD_RD_LAT * 2) {1'b0}};
    end else begin
      conv_ret_pipe <= {conv_ret_pipe[QN_SPAD_RD_LAT*2-3:0], conv_rd_req & spad_dist_rd_gnt};
      fc_ret_pipe   <= {fc_ret_pipe[QN_SPAD_RD_LAT*2-3:0], fc_rd_req & spad_dist_rd_gnt};
    end
  end

  assign fc_ret_due = fc_ret_pipe[QN_SPAD_RD_LAT*2-1-:2];
  wire fc_may_read = (conv_rd_req == 2'b00) && (conv_ret_pipe == {(QN_SPAD_RD_LAT * 2) {1'b0}});

  assign dist_spad_rd_req = conv_rd_req | fc_rd_req;
  assign dist_spad_rd_addr[0+:AW] = fc_rd_req[0] ? fc_rd_addr[0+:AW] : conv_rd_addr[0+:AW];
  assign dist_spad_rd_addr[AW+:AW] = fc_rd_req[1] ? fc_rd_addr[AW+:AW] : conv_rd_addr[AW+:AW];

  qn_dist_fc #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W)
  ) u_fc (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (cmd_take && fc_known),
      .start_cmd     (cmd_dist_cmd),
      .start_tag     (cmd_dist_tag),
      .cst_fwd       (fc_fwd),
      .cst_acc       (fc_acc),
      .cst_fp32      (fc_fp32),
      .cst_tag       (fc_tag),
      .rec_push      (fc_rec_push),
      .rec_ready     (fc_rec_ready),
      .rec_data      (fc_rec_data),
      .bank_ready    (fc_bank_ready),
      .ret_row_valid (fc_ret_row_valid),
      .ret_row_index (fc_ret_row_index),
      .ret_col_valid (fc_ret_col_valid),
      .ret_col_dest  (fc_ret_col_dest),
      .ret_col_index (fc_ret_col_index),
      .ret_data      (fc_ret_data),
      .pre_loaded    (fc_pre_loaded),
      .pre_more      (fc_pre_more),
      .pre_rows      (fc_pre_rows),
      .pre_cols      (fc_pre_cols),
      .pre_upper     (fc_pre_upper),
      .pre_release   (fc_pre_release),
      .wb_word_credit(wb_dist_b_word_credit),
      .may_read      (fc_may_read),
      .rd_req        (fc_rd_req),
      .rd_addr       (fc_rd_addr),
      .rd_gnt        (spad_dist_rd_gnt & fc_rd_req),
      .rd_data       (spad_dist_rd_data),
      .idle          (fc_reader_idle)
  );

  wire                        fc_arr_valid;
  wire                        fc_arr_mode;
  wire                        fc_arr_last;
  wire [            N*16-1:0] fc_arr_row_data;
  wire [               N-1:0] fc_arr_row_act;
  wire [            N*16-1:0] fc_arr_col_data;
  wire [               N-1:0] fc_arr_col_act;
  wire                        fc_arr_stat_load;
  wire [       $clog2(N)-1:0] fc_arr_stat_row;
  wire                        fc_arr_pre_valid;
  wire [            N*32-1:0] fc_arr_pre_data;
  wire [               N-1:0] fc_arr_pre_full;
  wire                        fc_desc_valid;
  wire [              AW-1:0] fc_desc_base;
  wire [              AW-1:0] fc_desc_row_stride;
  wire                        fc_desc_fp32;
  wire [                 1:0] fc_desc_words;
  wire [                 4:0] fc_desc_rows;
  wire [                 4:0] fc_desc_cols;
  wire [                 1:0] fc_desc_lane_tile;
  wire                        fc_desc_complete;
  wire                        fc_desc_discard;
  wire                        fc_desc_last;
  wire [           TAG_W-1:0] fc_desc_tag;
  wire [$clog2(N*N+1)-1:0]    fc_macs;

  qn_dist_fc_slot #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .TAG_W (TAG_W)
  ) u_fc_slot (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .owner                  (fc_owner),
      .cst_fwd                (fc_fwd),
      .cst_acc                (fc_acc),
      .cst_fp32               (fc_fp32),
      .cst_tag                (fc_tag),
      .rec_push               (fc_rec_push),
      .rec_ready              (fc_rec_ready),
      .rec_data               (fc_rec_data),
      .bank_ready             (fc_bank_ready),
      .ret_row_valid          (fc_ret_row_valid),
      .ret_row_index          (fc_ret_row_index),
      .ret_col_valid          (fc_ret_col_valid),
      .ret_col_dest           (fc_ret_col_dest),
      .ret_col_index          (fc_ret_col_index),
      .ret_data               (fc_ret_data),
      .pre_loaded             (fc_pre_loaded),
      .pre_more               (fc_pre_more),
      .pre_rows               (fc_pre_rows),
      .pre_cols               (fc_pre_cols),
      .pre_upper              (fc_pre_upper),
      .pre_release            (fc_pre_release),
      .reader_idle            (fc_reader_idle),
      .slot_phase             (slot_phase),
      .chain_credit           (chain_credit),
      .credit_spend           (fc_spend),
      .dist_arr_valid         (fc_arr_valid),
      .dist_arr_mode          (fc_arr_mode),
      .dist_arr_last          (fc_arr_last),
      .dist_arr_row_data      (fc_arr_row_data),
      .dist_arr_row_act       (fc_arr_row_act),
      .dist_arr_col_data      (fc_arr_col_data),
      .dist_arr_col_act       (fc_arr_col_act),
      .dist_arr_stat_load     (fc_arr_stat_load),
      .dist_arr_stat_row      (fc_arr_stat_row),
      .dist_arr_pre_valid     (fc_arr_pre_valid),
      .dist_arr_pre_data      (fc_arr_pre_data),
      .dist_arr_pre_full      (fc_arr_pre_full),
      .arr_dist_pre_ready     (arr_dist_pre_ready),
      .dist_wb_desc_valid     (fc_desc_valid),
      .wb_dist_desc_ready     (wb_dist_desc_ready && !conv_wb_desc_valid),
      .dist_wb_desc_base      (fc_desc_base),
      .dist_wb_desc_row_stride(fc_desc_row_stride),
      .dist_wb_desc_fp32      (fc_desc_fp32),
      .dist_wb_desc_words     (fc_desc_words),
      .dist_wb_desc_rows      (fc_desc_rows),
      .dist_wb_desc_cols      (fc_desc_cols),
      .dist_wb_desc_lane_tile (fc_desc_lane_tile),
      .dist_wb_desc_complete  (fc_desc_complete),
      .dist_wb_desc_discard   (fc_desc_discard),
      .dist_wb_desc_last      (fc_desc_last),
      .dist_wb_desc_tag       (fc_desc_tag),
      .dist_wb_b_valid        (dist_wb_b_valid),
      .dist_wb_b_head         (dist_wb_b_head),
      .dist_wb_b_base         (dist_wb_b_base),
      .dist_wb_b_stride       (dist_wb_b_stride),
      .dist_wb_b_feats        (dist_wb_b_feats),
      .dist_wb_b_cols         (dist_wb_b_cols),
      .dist_wb_b_groups       (dist_wb_b_groups),
      .dist_wb_b_fp32         (dist_wb_b_fp32),
      .dist_wb_b_acc          (dist_wb_b_acc),
      .dist_wb_b_last         (dist_wb_b_last),
      .dist_wb_b_tag          (dist_wb_b_tag),
      .dist_wb_b_data         (dist_wb_b_data),
      .wb_dist_b_credit       (wb_dist_b_credit),
      .dist_regs_macs         (fc_macs),
      .cmd_done               (fc_done),
      .idle                   (fc_idle)
  );

  // Slots follow the owner. Preloads and descriptors a sequencer still owes go out by their own
  // valid bits, the convolution side first.
  assign dist_arr_valid = fc_owner ? fc_arr_valid : conv_arr_valid;
  assign dist_arr_mode = fc_owner ? fc_arr_mode : conv_arr_mode;
  assign dist_arr_last = fc_owner ? fc_arr_last : conv_arr_last;
  assign dist_arr_row_data = fc_owner ? fc_arr_row_data : conv_arr_row_data;
  assign dist_arr_row_act = fc_owner ? fc_arr_row_act : conv_arr_row_act;
  assign dist_arr_col_data = fc_owner ? fc_arr_col_data : conv_arr_col_data;
  assign dist_arr_col_act = fc_owner ? fc_arr_col_act : conv_arr_col_act;
  assign dist_arr_stat_load = fc_owner ? fc_arr_stat_load : conv_arr_stat_load;
  assign dist_arr_stat_row = fc_owner ? fc_arr_stat_row : conv_arr_stat_row;
  assign dist_regs_macs = fc_owner ? fc_macs : conv_macs;

  assign dist_arr_pre_valid = conv_arr_pre_valid || fc_arr_pre_valid;
  assign dist_arr_pre_data = conv_arr_pre_valid ? conv_arr_pre_data : fc_arr_pre_data;
  assign dist_arr_pre_full = conv_arr_pre_valid ? conv_arr_pre_full : fc_arr_pre_full;

  wire fc_desc_on = !conv_wb_desc_valid;

  assign dist_wb_desc_valid = conv_wb_desc_valid || fc_desc_valid;
  assign dist_wb_desc_base = fc_desc_on ? fc_desc_base : conv_wb_desc_base;
  assign dist_wb_desc_row_stride = fc_desc_on ? fc_desc_row_stride : conv_wb_desc_row_stride;
  assign dist_wb_desc_phase_stride = fc_desc_on ? {AW{1'b0}} : conv_wb_desc_phase_stride;
  assign dist_wb_desc_fp32 = fc_desc_on ? fc_desc_fp32 : conv_wb_desc_fp32;
  assign dist_wb_desc_words = fc_desc_on ? fc_desc_words : conv_wb_desc_words;
  assign dist_wb_desc_rows = fc_desc_on ? fc_desc_rows : conv_wb_desc_rows;
  assign dist_wb_desc_phases = fc_desc_on ? 3'd4 : conv_wb_desc_phases;
  assign dist_wb_desc_cols = fc_desc_on ? fc_desc_cols : conv_wb_desc_cols;
  assign dist_wb_desc_lane_tile = fc_desc_on ? fc_desc_lane_tile : conv_wb_desc_lane_tile;
  assign dist_wb_desc_complete = fc_desc_on ? fc_desc_complete : conv_wb_desc_complete;
  assign dist_wb_desc_combine = fc_desc_on ? !fc_desc_discard : conv_wb_desc_combine;
  assign dist_wb_desc_transpose = fc_desc_on ? !fc_desc_discard : conv_wb_desc_transpose;
  assign dist_wb_desc_discard = fc_desc_on ? fc_desc_discard : conv_wb_desc_discard;
  assign dist_wb_desc_grad = fc_desc_on ? 1'b0 : conv_wb_desc_grad;
  assign dist_wb_desc_last = fc_desc_on ? fc_desc_last : conv_wb_desc_last;
  assign dist_wb_desc_tag = fc_desc_on ? fc_desc_tag : conv_wb_desc_tag;

endmodule
