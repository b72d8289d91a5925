// Fully connected sequencer of the distributor (FC_FWD and FC_BWD).
// qn_dist_fc walks the command and reads the operands of each step into one of two buffer banks,
// and qn_dist_fc_slot turns the step records into slots, preloads and writeback transfers.
module qn_dist_fc_path #(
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
    input wire             owner,

    // scratchpad read ports DIST_A0 and DIST_A1
    input  wire                         may_read,
    output wire [                  1:0] rd_req,
    output wire [             2*AW-1:0] rd_addr,
    input  wire [                  1:0] rd_gnt,
    input  wire [                  1:0] rd_ret_valid,
    input  wire                         rd_in_flight,
    input  wire [         2*WORD_W-1:0] rd_data,
    output wire [2*($clog2(2*N)+2)-1:0] rd_tag,
    input  wire [2*($clog2(2*N)+2)-1:0] rd_ret_tag,
    output wire                         reader_idle,

    // slot rotation and chain credit
    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,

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

    // mode A descriptors
    output wire             dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output wire [   AW-1:0] dist_wb_desc_base,
    output wire [   AW-1:0] dist_wb_desc_row_stride,
    output wire             dist_wb_desc_fp32,
    output wire [      1:0] dist_wb_desc_words,
    output wire [      4:0] dist_wb_desc_rows,
    output wire [      4:0] dist_wb_desc_cols,
    output wire [      1:0] dist_wb_desc_lane_tile,
    output wire             dist_wb_desc_complete,
    output wire             dist_wb_desc_discard,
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

    output wire [$clog2(N*N+1)-1:0] dist_regs_macs,
    output wire                     cmd_done,
    output wire                     idle
);

  localparam integer CNT_W = $clog2(N + 1);
  localparam integer REC_W = 42 + 2 * N + AW;
  localparam integer IDX_W = $clog2(2 * N);

  wire                cst_fwd;
  wire                cst_acc;
  wire                cst_fp32;
  wire [   TAG_W-1:0] cst_tag;
  wire                rec_push;
  wire                rec_ready;
  wire [   REC_W-1:0] rec_data;
  wire [         1:0] bank_ready;
  wire                ret_row_valid;
  wire [   IDX_W-1:0] ret_row_index;
  wire                ret_col_valid;
  wire [         1:0] ret_col_dest;
  wire [   IDX_W-1:0] ret_col_index;
  wire [2*WORD_W-1:0] ret_data;
  wire                pre_loaded;
  wire                pre_more;
  wire [   CNT_W-1:0] pre_rows;
  wire [   CNT_W-1:0] pre_cols;
  wire                pre_upper;
  wire                pre_release;

  qn_dist_fc #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W)
  ) u_fc (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .start_cmd     (start_cmd),
      .start_tag     (start_tag),
      .cst_fwd       (cst_fwd),
      .cst_acc       (cst_acc),
      .cst_fp32      (cst_fp32),
      .cst_tag       (cst_tag),
      .rec_push      (rec_push),
      .rec_ready     (rec_ready),
      .rec_data      (rec_data),
      .bank_ready    (bank_ready),
      .ret_row_valid (ret_row_valid),
      .ret_row_index (ret_row_index),
      .ret_col_valid (ret_col_valid),
      .ret_col_dest  (ret_col_dest),
      .ret_col_index (ret_col_index),
      .ret_data      (ret_data),
      .pre_loaded    (pre_loaded),
      .pre_more      (pre_more),
      .pre_rows      (pre_rows),
      .pre_cols      (pre_cols),
      .pre_upper     (pre_upper),
      .pre_release   (pre_release),
      .wb_word_credit(wb_dist_b_word_credit),
      .may_read      (may_read),
      .rd_req        (rd_req),
      .rd_addr       (rd_addr),
      .rd_gnt        (rd_gnt),
      .rd_ret_valid  (rd_ret_valid),
      .rd_in_flight  (rd_in_flight),
      .rd_data       (rd_data),
      .rd_tag        (rd_tag),
      .rd_ret_tag    (rd_ret_tag),
      .idle          (reader_idle)
  );

  qn_dist_fc_slot #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .TAG_W (TAG_W)
  ) u_fc_slot (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .owner                  (owner),
      .cst_fwd                (cst_fwd),
      .cst_acc                (cst_acc),
      .cst_fp32               (cst_fp32),
      .cst_tag                (cst_tag),
      .rec_push               (rec_push),
      .rec_ready              (rec_ready),
      .rec_data               (rec_data),
      .bank_ready             (bank_ready),
      .ret_row_valid          (ret_row_valid),
      .ret_row_index          (ret_row_index),
      .ret_col_valid          (ret_col_valid),
      .ret_col_dest           (ret_col_dest),
      .ret_col_index          (ret_col_index),
      .ret_data               (ret_data),
      .pre_loaded             (pre_loaded),
      .pre_more               (pre_more),
      .pre_rows               (pre_rows),
      .pre_cols               (pre_cols),
      .pre_upper              (pre_upper),
      .pre_release            (pre_release),
      .reader_idle            (reader_idle),
      .slot_phase             (slot_phase),
      .chain_credit           (chain_credit),
      .credit_spend           (credit_spend),
      .dist_arr_valid         (dist_arr_valid),
      .dist_arr_mode          (dist_arr_mode),
      .dist_arr_last          (dist_arr_last),
      .dist_arr_row_data      (dist_arr_row_data),
      .dist_arr_row_act       (dist_arr_row_act),
      .dist_arr_col_data      (dist_arr_col_data),
      .dist_arr_col_act       (dist_arr_col_act),
      .dist_arr_stat_load     (dist_arr_stat_load),
      .dist_arr_stat_row      (dist_arr_stat_row),
      .dist_arr_pre_valid     (dist_arr_pre_valid),
      .dist_arr_pre_data      (dist_arr_pre_data),
      .dist_arr_pre_full      (dist_arr_pre_full),
      .arr_dist_pre_ready     (arr_dist_pre_ready),
      .dist_wb_desc_valid     (dist_wb_desc_valid),
      .wb_dist_desc_ready     (wb_dist_desc_ready),
      .dist_wb_desc_base      (dist_wb_desc_base),
      .dist_wb_desc_row_stride(dist_wb_desc_row_stride),
      .dist_wb_desc_fp32      (dist_wb_desc_fp32),
      .dist_wb_desc_words     (dist_wb_desc_words),
      .dist_wb_desc_rows      (dist_wb_desc_rows),
      .dist_wb_desc_cols      (dist_wb_desc_cols),
      .dist_wb_desc_lane_tile (dist_wb_desc_lane_tile),
      .dist_wb_desc_complete  (dist_wb_desc_complete),
      .dist_wb_desc_discard   (dist_wb_desc_discard),
      .dist_wb_desc_last      (dist_wb_desc_last),
      .dist_wb_desc_tag       (dist_wb_desc_tag),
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
      .dist_regs_macs         (dist_regs_macs),
      .cmd_done               (cmd_done),
      .idle                   (idle)
  );

endmodule
