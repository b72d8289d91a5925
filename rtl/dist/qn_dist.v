// Array sequencer of the distributor.
// We take one array command at a time and start one of three sequencers on it: the convolution
// path (CONV_FWD, CONV_BWD, OUTER), the weight-gradient sequencer (CONV_WGRAD) or the fully
// connected sequencer (FC_FWD, FC_BWD). They share the read ports through qn_dist_read, and their
// slots, preloads and descriptors are merged here.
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
  `include "qn_dist_wgrad_rec.vh"
  `include "qn_dist_conv_rec.vh"

  // verilator lint_off UNUSEDSIGNAL
  // observed by the bound checker only
  wire conv_busy;
  wire kq_push_ready;
  wire rows_kern_push;
  wire tr_kern_push;
  wire ktrans_idle;
  wire issue_idle;
  wire wg_idle;
  wire [1:0] wg_ret_expect;
  wire fc_idle;
  // verilator lint_on UNUSEDSIGNAL

  // command accept
  wire [QN_F_OP_W-1:0] opcode = cmd_dist_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire cmd_take = cmd_dist_valid && !dist_regs_busy;
  wire cmd_known = (opcode == QN_OP_CONV_FWD) || (opcode == QN_OP_CONV_BWD) ||
      (opcode == QN_OP_OUTER);
  wire cmd_wgrad = (opcode == QN_OP_CONV_WGRAD);
  wire cmd_fc = (opcode == QN_OP_FC_FWD) || (opcode == QN_OP_FC_BWD);
  wire cmd_done;
  wire wg_done;
  wire fc_done;

  // The fully connected sequencer owns the slot outputs from its command on, so idle slots keep
  // its mode. The other two sequencers hold their slot outputs at zero while idle.
  reg fc_owner;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fc_owner <= 1'b0;
    else if (cmd_take && cmd_fc) fc_owner <= 1'b1;
    else if (cmd_take && (cmd_known || cmd_wgrad)) fc_owner <= 1'b0;
  end

  assign dist_cmd_ready = !dist_regs_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_regs_busy <= 1'b0;
    else if (cmd_take && (cmd_known || cmd_wgrad || cmd_fc)) dist_regs_busy <= 1'b1;
    else if (cmd_done || wg_done || fc_done) dist_regs_busy <= 1'b0;
  end

  // Slot rotation and chain credit, shared by every pattern sequencer. Slot t of the array is in
  // phase t mod 4 counted from reset, and one chain credit is held from reset until the first block
  // end spends it.
  reg  [1:0] slot_phase;
  reg        chain_credit;
  wire       credit_spend;
  wire       fc_spend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_phase   <= 2'd0;
      chain_credit <= 1'b1;
    end else begin
      slot_phase <= slot_phase + 2'd1;
      if (credit_spend) chain_credit <= 1'b0;
      else if (arr_dist_chain_credit) chain_credit <= 1'b1;
    end
  end

  // read tags per port, a kind, flags and an index for the weight-gradient sequencer, a destination
  // and a buffer index for the fully connected one
  localparam integer WG_TAG_W = WG_DIM_W + WG_KIND_W + 2;
  localparam integer FC_TAG_W = 2 + $clog2(2 * N);

  // sequencer outputs
  wire [              1:0] cv_rd_req;
  wire [         2*AW-1:0] cv_rd_addr;
  wire [              1:0] cv_rd_gnt;
  wire [              1:0] cv_ret_valid;
  wire [ 2*CONV_TAG_W-1:0] cv_rd_tag;
  wire [ 2*CONV_TAG_W-1:0] cv_ret_tag;
  wire                     cv_arr_valid;
  wire                     cv_arr_mode;
  wire                     cv_arr_last;
  wire [         N*16-1:0] cv_arr_row_data;
  wire [            N-1:0] cv_arr_row_act;
  wire [         N*16-1:0] cv_arr_col_data;
  wire [            N-1:0] cv_arr_col_act;
  wire                     cv_arr_stat_load;
  wire [    $clog2(N)-1:0] cv_arr_stat_row;
  wire                     cv_arr_pre_valid;
  wire [         N*32-1:0] cv_arr_pre_data;
  wire [            N-1:0] cv_arr_pre_full;
  wire                     cv_desc_valid;
  wire [           AW-1:0] cv_desc_base;
  wire [           AW-1:0] cv_desc_row_stride;
  wire [           AW-1:0] cv_desc_phase_stride;
  wire                     cv_desc_fp32;
  wire [              1:0] cv_desc_words;
  wire [              4:0] cv_desc_rows;
  wire [              2:0] cv_desc_phases;
  wire [              4:0] cv_desc_cols;
  wire [              1:0] cv_desc_lane_tile;
  wire                     cv_desc_complete;
  wire                     cv_desc_combine;
  wire                     cv_desc_transpose;
  wire                     cv_desc_discard;
  wire                     cv_desc_grad;
  wire                     cv_desc_last;
  wire [        TAG_W-1:0] cv_desc_tag;
  wire [$clog2(N*N+1)-1:0] cv_macs;
  wire                     cv_credit_spend;
  wire                     rows_idle;

  wire [              1:0] wg_rd_req;
  wire [         2*AW-1:0] wg_rd_addr;
  wire [              1:0] wg_rd_gnt;
  wire [              1:0] wg_ret_valid;
  wire [              1:0] wg_rd_issue;
  wire [   2*WG_TAG_W-1:0] wg_rd_tag;
  wire [              1:0] wg_ret_item;
  wire [   2*WG_TAG_W-1:0] wg_ret_tag;
  wire                     wg_arr_valid;
  wire                     wg_arr_last;
  wire [         N*16-1:0] wg_arr_row_data;
  wire [            N-1:0] wg_arr_row_act;
  wire [         N*16-1:0] wg_arr_col_data;
  wire [            N-1:0] wg_arr_col_act;
  wire                     wg_arr_pre_valid;
  wire [         N*32-1:0] wg_arr_pre_data;
  wire [            N-1:0] wg_arr_pre_full;
  wire                     wg_desc_valid;
  wire [           AW-1:0] wg_desc_base;
  wire [              4:0] wg_desc_rows;
  wire [              2:0] wg_desc_phases;
  wire [              4:0] wg_desc_cols;
  wire [              1:0] wg_desc_lane_tile;
  wire                     wg_desc_complete;
  wire                     wg_desc_combine;
  wire                     wg_desc_discard;
  wire                     wg_desc_last;
  wire [        TAG_W-1:0] wg_desc_tag;
  wire [$clog2(N*N+1)-1:0] wg_macs;
  wire                     wg_spend;

  wire [              1:0] fc_rd_req;
  wire [         2*AW-1:0] fc_rd_addr;
  wire [              1:0] fc_rd_gnt;
  wire [              1:0] fc_ret_valid;
  wire [   2*FC_TAG_W-1:0] fc_rd_tag;
  wire [   2*FC_TAG_W-1:0] fc_ret_tag;
  wire                     fc_reader_idle;
  wire                     fc_arr_valid;
  wire                     fc_arr_mode;
  wire                     fc_arr_last;
  wire [         N*16-1:0] fc_arr_row_data;
  wire [            N-1:0] fc_arr_row_act;
  wire [         N*16-1:0] fc_arr_col_data;
  wire [            N-1:0] fc_arr_col_act;
  wire                     fc_arr_stat_load;
  wire [    $clog2(N)-1:0] fc_arr_stat_row;
  wire                     fc_arr_pre_valid;
  wire [         N*32-1:0] fc_arr_pre_data;
  wire [            N-1:0] fc_arr_pre_full;
  wire                     fc_desc_valid;
  wire [           AW-1:0] fc_desc_base;
  wire [           AW-1:0] fc_desc_row_stride;
  wire                     fc_desc_fp32;
  wire [              1:0] fc_desc_words;
  wire [              4:0] fc_desc_rows;
  wire [              4:0] fc_desc_cols;
  wire [              1:0] fc_desc_lane_tile;
  wire                     fc_desc_complete;
  wire                     fc_desc_discard;
  wire                     fc_desc_last;
  wire [        TAG_W-1:0] fc_desc_tag;
  wire [$clog2(N*N+1)-1:0] fc_macs;

  // read ports
  wire                     conv_in_flight;
  wire                     fc_in_flight;

  qn_dist_read #(
      .AW        (AW),
      .WG_TAG_W  (WG_TAG_W),
      .FC_TAG_W  (FC_TAG_W),
      .CONV_TAG_W(CONV_TAG_W)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .conv_rd_req       (cv_rd_req),
      .conv_rd_addr      (cv_rd_addr),
      .conv_rd_tag       (cv_rd_tag),
      .wgrad_rd_req      (wg_rd_req),
      .wgrad_rd_addr     (wg_rd_addr),
      .fc_rd_req         (fc_rd_req),
      .fc_rd_addr        (fc_rd_addr),
      .fc_rd_tag         (fc_rd_tag),
      .wgrad_issue       (wg_rd_issue),
      .wgrad_rd_tag      (wg_rd_tag),
      .dist_spad_rd_req  (dist_spad_rd_req),
      .dist_spad_rd_addr (dist_spad_rd_addr),
      .spad_dist_rd_gnt  (spad_dist_rd_gnt),
      .spad_dist_rd_valid(spad_dist_rd_valid),
      .conv_rd_gnt       (cv_rd_gnt),
      .wgrad_rd_gnt      (wg_rd_gnt),
      .fc_rd_gnt         (fc_rd_gnt),
      .conv_ret_valid    (cv_ret_valid),
      .conv_ret_tag      (cv_ret_tag),
      .wgrad_ret_valid   (wg_ret_valid),
      .fc_ret_valid      (fc_ret_valid),
      .fc_ret_tag        (fc_ret_tag),
      .wgrad_ret_item    (wg_ret_item),
      .wgrad_ret_tag     (wg_ret_tag),
      .conv_in_flight    (conv_in_flight),
      .fc_in_flight      (fc_in_flight)
  );

  // convolution path
  qn_dist_conv_path #(
      .N        (N),
      .AW       (AW),
      .WORD_W   (WORD_W),
      .CMD_W    (CMD_W),
      .TAG_W    (TAG_W),
      .RET_TAG_W(CONV_TAG_W)
  ) u_conv_path (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .start                    (cmd_take && cmd_known),
      .start_cmd                (cmd_dist_cmd),
      .start_tag                (cmd_dist_tag),
      .dist_spad_rd_req         (cv_rd_req),
      .dist_spad_rd_addr        (cv_rd_addr),
      .spad_dist_rd_gnt         (cv_rd_gnt),
      .spad_dist_rd_valid       (cv_ret_valid),
      .dist_rd_tag              (cv_rd_tag),
      .dist_rd_ret_tag          (cv_ret_tag),
      .spad_dist_rd_data        (spad_dist_rd_data),
      .dist_arr_valid           (cv_arr_valid),
      .dist_arr_mode            (cv_arr_mode),
      .dist_arr_last            (cv_arr_last),
      .dist_arr_row_data        (cv_arr_row_data),
      .dist_arr_row_act         (cv_arr_row_act),
      .dist_arr_col_data        (cv_arr_col_data),
      .dist_arr_col_act         (cv_arr_col_act),
      .dist_arr_stat_load       (cv_arr_stat_load),
      .dist_arr_stat_row        (cv_arr_stat_row),
      .dist_arr_pre_valid       (cv_arr_pre_valid),
      .dist_arr_pre_data        (cv_arr_pre_data),
      .dist_arr_pre_full        (cv_arr_pre_full),
      .arr_dist_pre_ready       (arr_dist_pre_ready),
      .dist_wb_desc_valid       (cv_desc_valid),
      .wb_dist_desc_ready       (wb_dist_desc_ready),
      .dist_wb_desc_base        (cv_desc_base),
      .dist_wb_desc_row_stride  (cv_desc_row_stride),
      .dist_wb_desc_phase_stride(cv_desc_phase_stride),
      .dist_wb_desc_fp32        (cv_desc_fp32),
      .dist_wb_desc_words       (cv_desc_words),
      .dist_wb_desc_rows        (cv_desc_rows),
      .dist_wb_desc_phases      (cv_desc_phases),
      .dist_wb_desc_cols        (cv_desc_cols),
      .dist_wb_desc_lane_tile   (cv_desc_lane_tile),
      .dist_wb_desc_complete    (cv_desc_complete),
      .dist_wb_desc_combine     (cv_desc_combine),
      .dist_wb_desc_transpose   (cv_desc_transpose),
      .dist_wb_desc_discard     (cv_desc_discard),
      .dist_wb_desc_grad        (cv_desc_grad),
      .dist_wb_desc_last        (cv_desc_last),
      .dist_wb_desc_tag         (cv_desc_tag),
      .dist_regs_macs           (cv_macs),
      .slot_phase               (slot_phase),
      .chain_credit             (chain_credit),
      .credit_spend             (cv_credit_spend),
      .cmd_done                 (cmd_done),
      .conv_busy                (conv_busy),
      .rows_idle                (rows_idle),
      .ktrans_idle              (ktrans_idle),
      .issue_idle               (issue_idle),
      .kq_push_ready            (kq_push_ready),
      .rows_kern_push           (rows_kern_push),
      .tr_kern_push             (tr_kern_push)
  );

  // weight-gradient sequencer
  qn_dist_wgrad #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W)
  ) u_wgrad (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .start                 (cmd_take && cmd_wgrad),
      .start_cmd             (cmd_dist_cmd),
      .start_tag             (cmd_dist_tag),
      .port_idle             (rows_idle && fc_reader_idle && !fc_in_flight),
      .dist_spad_rd_req      (wg_rd_req),
      .dist_spad_rd_addr     (wg_rd_addr),
      .spad_dist_rd_gnt      (wg_rd_gnt),
      .spad_dist_rd_valid    (wg_ret_valid),
      .spad_dist_rd_data     (spad_dist_rd_data),
      .ret_expect            (wg_ret_expect),
      .rd_issue              (wg_rd_issue),
      .rd_tag                (wg_rd_tag),
      .rd_ret_item           (wg_ret_item),
      .rd_ret_tag            (wg_ret_tag),
      .dist_arr_valid        (wg_arr_valid),
      .dist_arr_last         (wg_arr_last),
      .dist_arr_row_data     (wg_arr_row_data),
      .dist_arr_row_act      (wg_arr_row_act),
      .dist_arr_col_data     (wg_arr_col_data),
      .dist_arr_col_act      (wg_arr_col_act),
      .dist_arr_pre_valid    (wg_arr_pre_valid),
      .dist_arr_pre_data     (wg_arr_pre_data),
      .dist_arr_pre_full     (wg_arr_pre_full),
      .arr_dist_pre_ready    (arr_dist_pre_ready),
      .dist_wb_desc_valid    (wg_desc_valid),
      .wb_dist_desc_ready    (wb_dist_desc_ready && !cv_desc_valid),
      .dist_wb_desc_base     (wg_desc_base),
      .dist_wb_desc_rows     (wg_desc_rows),
      .dist_wb_desc_phases   (wg_desc_phases),
      .dist_wb_desc_cols     (wg_desc_cols),
      .dist_wb_desc_lane_tile(wg_desc_lane_tile),
      .dist_wb_desc_complete (wg_desc_complete),
      .dist_wb_desc_combine  (wg_desc_combine),
      .dist_wb_desc_discard  (wg_desc_discard),
      .dist_wb_desc_last     (wg_desc_last),
      .dist_wb_desc_tag      (wg_desc_tag),
      .dist_regs_macs        (wg_macs),
      .slot_phase            (slot_phase),
      .chain_credit          (chain_credit),
      .credit_spend          (wg_spend),
      .cmd_done              (wg_done),
      .idle                  (wg_idle)
  );

  // fully connected sequencer
  // It reads only once every convolution and weight-gradient read has returned.
  wire fc_may_read = (cv_rd_req == 2'b00) && !conv_in_flight && (wg_rd_req == 2'b00) && wg_idle;

  qn_dist_fc_path #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .CMD_W (CMD_W),
      .TAG_W (TAG_W)
  ) u_fc_path (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .start                  (cmd_take && cmd_fc),
      .start_cmd              (cmd_dist_cmd),
      .start_tag              (cmd_dist_tag),
      .owner                  (fc_owner),
      .may_read               (fc_may_read),
      .rd_req                 (fc_rd_req),
      .rd_addr                (fc_rd_addr),
      .rd_gnt                 (fc_rd_gnt),
      .rd_ret_valid           (fc_ret_valid),
      .rd_in_flight           (fc_in_flight),
      .rd_data                (spad_dist_rd_data),
      .rd_tag                 (fc_rd_tag),
      .rd_ret_tag             (fc_ret_tag),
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
      .wb_dist_desc_ready     (wb_dist_desc_ready && !cv_desc_valid && !wg_desc_valid),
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
      .wb_dist_b_word_credit  (wb_dist_b_word_credit),
      .dist_regs_macs         (fc_macs),
      .cmd_done               (fc_done),
      .idle                   (fc_idle)
  );

  // Output merge. Each sequencer drives its outputs from registers. The convolution and
  // weight-gradient sides hold theirs at zero while idle, so they are merged by their valid bits,
  // and the fully connected side takes the slots while it owns them. Preloads and descriptors a
  // sequencer still owes go out by their own valid bits, in a fixed priority.
  localparam [AW-1:0] WG_COL_STRIDE = 2;
  localparam [AW-1:0] WG_PHASE_STRIDE = N[AW-2:0] << 1;

  assign credit_spend = cv_credit_spend || wg_spend || fc_spend;

  wire [N*16-1:0] mode_a_row_data = wg_arr_valid ? wg_arr_row_data : cv_arr_row_data;
  wire [N*16-1:0] mode_a_col_data = wg_arr_valid ? wg_arr_col_data : cv_arr_col_data;

  assign dist_arr_valid = fc_owner ? fc_arr_valid : cv_arr_valid || wg_arr_valid;
  assign dist_arr_mode = fc_owner ? fc_arr_mode : cv_arr_mode;
  assign dist_arr_last = fc_owner ? fc_arr_last : cv_arr_last || wg_arr_last;
  assign dist_arr_row_data = fc_owner ? fc_arr_row_data : mode_a_row_data;
  assign dist_arr_row_act = fc_owner ? fc_arr_row_act : cv_arr_row_act | wg_arr_row_act;
  assign dist_arr_col_data = fc_owner ? fc_arr_col_data : mode_a_col_data;
  assign dist_arr_col_act = fc_owner ? fc_arr_col_act : cv_arr_col_act | wg_arr_col_act;
  assign dist_arr_stat_load = fc_owner ? fc_arr_stat_load : cv_arr_stat_load;
  assign dist_arr_stat_row = fc_owner ? fc_arr_stat_row : cv_arr_stat_row;
  assign dist_regs_macs = fc_owner ? fc_macs : cv_macs | wg_macs;

  assign dist_arr_pre_valid = cv_arr_pre_valid || wg_arr_pre_valid || fc_arr_pre_valid;
  assign dist_arr_pre_data = cv_arr_pre_valid ? cv_arr_pre_data :
      wg_arr_pre_valid ? wg_arr_pre_data : fc_arr_pre_data;
  assign dist_arr_pre_full = cv_arr_pre_valid ? cv_arr_pre_full :
      wg_arr_pre_valid ? wg_arr_pre_full : fc_arr_pre_full;

  // descriptor of the side that is not the convolution path
  wire             side_wg = wg_desc_valid;
  wire [   AW-1:0] side_base = side_wg ? wg_desc_base : fc_desc_base;
  wire [   AW-1:0] side_row_stride = side_wg ? WG_COL_STRIDE : fc_desc_row_stride;
  wire [   AW-1:0] side_phase_stride = side_wg ? WG_PHASE_STRIDE : {AW{1'b0}};
  wire             side_fp32 = side_wg || fc_desc_fp32;
  wire [      1:0] side_words = side_wg ? ((N == 16) ? 2'd2 : 2'd1) : fc_desc_words;
  wire [      4:0] side_rows = side_wg ? wg_desc_rows : fc_desc_rows;
  wire [      2:0] side_phases = side_wg ? wg_desc_phases : 3'd4;
  wire [      4:0] side_cols = side_wg ? wg_desc_cols : fc_desc_cols;
  wire [      1:0] side_lane_tile = side_wg ? wg_desc_lane_tile : fc_desc_lane_tile;
  wire             side_complete = side_wg ? wg_desc_complete : fc_desc_complete;
  wire             side_combine = side_wg ? wg_desc_combine : !fc_desc_discard;
  wire             side_transpose = side_wg || !fc_desc_discard;
  wire             side_discard = side_wg ? wg_desc_discard : fc_desc_discard;
  wire             side_last = side_wg ? wg_desc_last : fc_desc_last;
  wire [TAG_W-1:0] side_tag = side_wg ? wg_desc_tag : fc_desc_tag;

  assign dist_wb_desc_valid = cv_desc_valid || wg_desc_valid || fc_desc_valid;
  assign dist_wb_desc_base = cv_desc_valid ? cv_desc_base : side_base;
  assign dist_wb_desc_row_stride = cv_desc_valid ? cv_desc_row_stride : side_row_stride;
  assign dist_wb_desc_phase_stride = cv_desc_valid ? cv_desc_phase_stride : side_phase_stride;
  assign dist_wb_desc_fp32 = cv_desc_valid ? cv_desc_fp32 : side_fp32;
  assign dist_wb_desc_words = cv_desc_valid ? cv_desc_words : side_words;
  assign dist_wb_desc_rows = cv_desc_valid ? cv_desc_rows : side_rows;
  assign dist_wb_desc_phases = cv_desc_valid ? cv_desc_phases : side_phases;
  assign dist_wb_desc_cols = cv_desc_valid ? cv_desc_cols : side_cols;
  assign dist_wb_desc_lane_tile = cv_desc_valid ? cv_desc_lane_tile : side_lane_tile;
  assign dist_wb_desc_complete = cv_desc_valid ? cv_desc_complete : side_complete;
  assign dist_wb_desc_combine = cv_desc_valid ? cv_desc_combine : side_combine;
  assign dist_wb_desc_transpose = cv_desc_valid ? cv_desc_transpose : side_transpose;
  assign dist_wb_desc_discard = cv_desc_valid ? cv_desc_discard : side_discard;
  assign dist_wb_desc_grad = cv_desc_valid ? cv_desc_grad : side_wg;
  assign dist_wb_desc_last = cv_desc_valid ? cv_desc_last : side_last;
  assign dist_wb_desc_tag = cv_desc_valid ? cv_desc_tag : side_tag;

endmodule

