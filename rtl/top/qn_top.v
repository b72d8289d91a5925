// Quadrant-NPU top level: the eight units, the register file and the reset controller.
// The command processor feeds four in-order unit queues. The array path runs from the distributor
// through the PE array into the writeback, the vector path from the vector sequencer through the
// vector unit into the writeback, and every unit meets the others only in the scratchpad.
module qn_top #(
    parameter integer ARRAY_DIM = 16
) (
    input  wire         clk,
    input  wire         rst_n,

    // APB subordinate
    input  wire [ 11:0] apb_paddr,
    input  wire         apb_psel,
    input  wire         apb_penable,
    input  wire         apb_pwrite,
    input  wire [ 31:0] apb_pwdata,
    output wire [ 31:0] apb_prdata,
    output wire         apb_pready,
    output wire         apb_pslverr,

    // AXI4 manager
    output wire [  5:0] axi_arid,
    output wire [ 39:0] axi_araddr,
    output wire [  7:0] axi_arlen,
    output wire [  2:0] axi_arsize,
    output wire [  1:0] axi_arburst,
    output wire         axi_arvalid,
    input  wire         axi_arready,
    input  wire [  5:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output wire         axi_rready,
    output wire [  5:0] axi_awid,
    output wire [ 39:0] axi_awaddr,
    output wire [  7:0] axi_awlen,
    output wire [  2:0] axi_awsize,
    output wire [  1:0] axi_awburst,
    output wire         axi_awvalid,
    input  wire         axi_awready,
    output wire [255:0] axi_wdata,
    output wire [ 31:0] axi_wstrb,
    output wire         axi_wlast,
    output wire         axi_wvalid,
    input  wire         axi_wready,
    input  wire [  5:0] axi_bid,
    input  wire [  1:0] axi_bresp,
    input  wire         axi_bvalid,
    // BREADY is the unit reset itself, high exactly while the DMA is out of reset
    /* verilator lint_off SYNCASYNCNET */
    output wire         axi_bready,
    /* verilator lint_on SYNCASYNCNET */

    output wire         irq
);

  `include "qn_params.vh"

  localparam integer N = ARRAY_DIM;
  localparam integer MAC_W = $clog2(N * N + 1);
  localparam integer AW = QN_SPAD_AW;
  localparam integer DW = QN_WORD_W;

  // resets
  wire core_rst_n;
  wire unit_rst_n;
  wire cmd_regs_soft_reset_done;

  qn_rst_ctrl u_rst_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .soft_reset_done(cmd_regs_soft_reset_done),
      .core_rst_n     (core_rst_n),
      .unit_rst_n     (unit_rst_n)
  );

  // register file signals
  wire                    regs_cmd_enable;
  wire [            39:8] regs_cmd_ring_base;
  wire [             4:0] regs_cmd_ring_log2;
  wire [            15:0] regs_cmd_head;
  wire                    regs_cmd_tail_wr;
  wire [            15:0] regs_cmd_tail_wdata;
  wire                    regs_cmd_abort;
  wire                    regs_cmd_halt_clear;
  wire                    regs_cmd_soft_reset;
  wire [            15:0] cmd_regs_tail;
  wire                    cmd_regs_err_valid;
  wire [            15:0] cmd_regs_err_index;
  wire [             7:0] cmd_regs_err_cause;
  wire                    cmd_regs_fetch_halt;
  wire                    cmd_regs_halted;
  wire                    cmd_regs_busy;
  wire                    dma_regs_fetch_busy;
  wire                    cmd_regs_soft_reset_busy;
  wire                    cmd_regs_tail_load;
  wire [            15:0] cmd_regs_tail_value;
  wire                    cmd_regs_enable_clear;
  wire                    regs_upd_exp_held;
  wire [             7:0] regs_upd_exp_value;
  wire [             7:0] regs_upd_exp_min;
  wire [             7:0] regs_upd_exp_max;
  wire [            15:0] regs_upd_interval;
  wire [            31:0] regs_upd_clip;
  wire [            39:5] regs_upd_rec_base;
  wire [             3:0] regs_upd_rec_log2;
  wire                    regs_upd_pend_clear;
  wire [             7:0] regs_upd_err_cause;
  wire                    upd_regs_exp_taken;
  wire [             7:0] upd_regs_exp;
  wire [            15:0] upd_regs_clean;
  wire [            31:0] upd_regs_step;
  wire                    upd_regs_pending;
  wire                    upd_regs_in_step;
  wire                    upd_regs_step_faulted;
  wire                    upd_regs_committing;
  wire                    upd_regs_step_skipped;
  wire                    upd_regs_step_done;
  wire [            31:0] upd_regs_h_step;
  wire [            31:0] upd_regs_h_norm;
  wire [            31:0] upd_regs_h_nonfinite;
  wire [            31:0] upd_regs_h_flags;
  wire                    upd_regs_err_valid;
  wire [            15:0] upd_regs_err_index;
  wire [             7:0] upd_regs_err_cause;
  wire [       MAC_W-1:0] dist_regs_macs;
  wire                    dist_regs_busy;

  // unit queues and completions
  wire                    cmd_dma_valid;
  wire                    dma_cmd_ready;
  wire [     QN_CMD_W-1:0] cmd_dma_cmd;
  wire [     QN_TAG_W-1:0] cmd_dma_tag;
  wire                    cmd_dist_valid;
  wire                    dist_cmd_ready;
  wire [     QN_CMD_W-1:0] cmd_dist_cmd;
  wire [     QN_TAG_W-1:0] cmd_dist_tag;
  wire                    cmd_vseq_valid;
  wire                    vseq_cmd_ready;
  wire [     QN_CMD_W-1:0] cmd_vseq_cmd;
  wire [     QN_TAG_W-1:0] cmd_vseq_tag;
  wire                    cmd_upd_valid;
  wire                    upd_cmd_ready;
  wire [     QN_CMD_W-1:0] cmd_upd_cmd;
  wire [     QN_TAG_W-1:0] cmd_upd_tag;
  wire                    cmd_upd_skip;
  wire [            15:0] cmd_upd_index;
  wire                    cmd_upd_fault;
  wire                    cmd_upd_set_pending;
  wire                    dma_cmd_rd_done;
  wire [     QN_TAG_W-1:0] dma_cmd_rd_tag;
  wire [             1:0] dma_cmd_rd_err;
  wire                    dma_cmd_wr_done;
  wire [     QN_TAG_W-1:0] dma_cmd_wr_tag;
  wire [             1:0] dma_cmd_wr_err;
  wire                    wb_cmd_arr_done;
  wire [     QN_TAG_W-1:0] wb_cmd_arr_tag;
  wire                    wb_cmd_vec_done;
  wire [     QN_TAG_W-1:0] wb_cmd_vec_tag;
  wire                    upd_cmd_done;
  wire [     QN_TAG_W-1:0] upd_cmd_tag;
  wire                    dma_idle;
  wire                    upd_idle;

  // ring fetch and health record
  wire                    cmd_dma_fetch_valid;
  wire                    dma_cmd_fetch_ready;
  wire [   QN_AXI_AW-1:0] cmd_dma_fetch_addr;
  wire [             3:0] cmd_dma_fetch_beats;
  wire                    cmd_dma_fetch_run;
  wire                    dma_cmd_fetch_withdraw;
  wire                    dma_cmd_fetch_valid;
  wire [            DW-1:0] dma_cmd_fetch_data;
  wire [             1:0] dma_cmd_fetch_resp;
  wire                    dma_cmd_fetch_last;
  wire                    upd_dma_rec_valid;
  wire                    dma_upd_rec_ready;
  wire [   QN_AXI_AW-1:0] upd_dma_rec_addr;
  wire [            DW-1:0] upd_dma_rec_data;
  wire                    dma_upd_rec_done;
  wire [             1:0] dma_upd_rec_err;

  // screening
  wire                    dma_upd_scr_word;
  wire [             4:0] dma_upd_scr_nonfinite;
  wire [             1:0] wb_upd_scr_words;
  wire [             5:0] wb_upd_scr_nonfinite;
  wire                    wb_upd_scr_overflow;
  wire [             7:0] upd_wb_ls_exp;
  wire [             7:0] upd_vec_ls_exp;

  // scratchpad ports
  wire [ QN_SPRD_PORTS-1:0] spad_rd_req;
  wire [QN_SPRD_PORTS*AW-1:0] spad_rd_addr;
  wire [ QN_SPRD_PORTS-1:0] spad_rd_gnt;
  wire [ QN_SPRD_PORTS-1:0] spad_rd_valid;
  wire [QN_SPRD_PORTS*DW-1:0] spad_rd_data;
  wire [ QN_SPWR_PORTS-1:0] spad_wr_req;
  wire [QN_SPWR_PORTS*AW-1:0] spad_wr_addr;
  wire [QN_SPWR_PORTS*DW-1:0] spad_wr_data;
  wire [ QN_SPWR_PORTS-1:0] spad_wr_gnt;

  // array path
  wire                    dist_arr_valid;
  wire                    dist_arr_mode;
  wire                    dist_arr_last;
  wire [          N*16-1:0] dist_arr_row_data;
  wire [             N-1:0] dist_arr_row_act;
  wire [          N*16-1:0] dist_arr_col_data;
  wire [             N-1:0] dist_arr_col_act;
  wire                    dist_arr_stat_load;
  wire [   $clog2(N)-1:0] dist_arr_stat_row;
  wire                    dist_arr_pre_valid;
  wire [          N*32-1:0] dist_arr_pre_data;
  wire [             N-1:0] dist_arr_pre_full;
  wire                    arr_dist_pre_ready;
  wire                    arr_dist_chain_credit;
  wire                    arr_wb_valid;
  wire [          N*32-1:0] arr_wb_data;
  wire [             N-1:0] arr_wb_full;
  wire                    wb_arr_ready;
  wire                    arr_wb_b_valid;
  wire [          N*32-1:0] arr_wb_b_data;
  wire                    dist_wb_b_valid;
  wire                    dist_wb_b_head;
  wire [            AW-1:0] dist_wb_b_base;
  wire [               7:0] dist_wb_b_stride;
  wire [               4:0] dist_wb_b_feats;
  wire [               4:0] dist_wb_b_cols;
  wire [               1:0] dist_wb_b_groups;
  wire                    dist_wb_b_fp32;
  wire                    dist_wb_b_acc;
  wire                    dist_wb_b_last;
  wire [      QN_TAG_W-1:0] dist_wb_b_tag;
  wire [     QN_WORD_W-1:0] dist_wb_b_data;
  wire                    wb_dist_b_credit;
  wire                    wb_dist_b_word_credit;
  wire                    dist_wb_desc_valid;
  wire                    wb_dist_desc_ready;
  wire [            AW-1:0] dist_wb_desc_base;
  wire [            AW-1:0] dist_wb_desc_row_stride;
  wire [            AW-1:0] dist_wb_desc_phase_stride;
  wire                    dist_wb_desc_fp32;
  wire [             1:0] dist_wb_desc_words;
  wire [             4:0] dist_wb_desc_rows;
  wire [             2:0] dist_wb_desc_phases;
  wire [             4:0] dist_wb_desc_cols;
  wire [             1:0] dist_wb_desc_lane_tile;
  wire                    dist_wb_desc_complete;
  wire                    dist_wb_desc_combine;
  wire                    dist_wb_desc_transpose;
  wire                    dist_wb_desc_discard;
  wire                    dist_wb_desc_grad;
  wire                    dist_wb_desc_last;
  wire [     QN_TAG_W-1:0] dist_wb_desc_tag;

  // vector path
  wire                    vseq_vec_valid;
  wire                    vec_vseq_ready;
  wire [             7:0] vseq_vec_op;
  wire [     QN_TAG_W-1:0] vseq_vec_tag;
  wire [            31:0] vseq_vec_imm;
  wire [           511:0] vseq_vec_a;
  wire [           511:0] vseq_vec_b;
  wire [            15:0] vseq_vec_act;
  wire [            AW-1:0] vseq_vec_c_addr;
  wire                    vseq_vec_c_fp32;
  wire [             3:0] vseq_vec_c_lane;
  wire [             1:0] vseq_vec_sum_base;
  wire                    vseq_vec_group_first;
  wire                    vseq_vec_group_last;
  wire                    vseq_vec_cmd_last;
  wire                    vec_wb_valid;
  wire                    wb_vec_ready;
  wire [            AW-1:0] vec_wb_addr;
  wire [            DW-1:0] vec_wb_data;
  wire [             1:0] vec_wb_fmt;
  wire                    vec_wb_grad;
  wire                    vec_wb_last;
  wire [     QN_TAG_W-1:0] vec_wb_tag;

  // update path
  wire                    upd_wb_valid;
  wire                    wb_upd_ready;
  wire [            AW-1:0] upd_wb_addr;
  wire [            DW-1:0] upd_wb_data;
  wire [             1:0] upd_wb_fmt;
  wire                    wb_upd_written;

  // register file
  qn_regs #(
      .MAC_W(MAC_W)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (core_rst_n),
      .apb_paddr               (apb_paddr),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_pwdata              (apb_pwdata),
      .apb_prdata              (apb_prdata),
      .apb_pready              (apb_pready),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .regs_cmd_enable         (regs_cmd_enable),
      .regs_cmd_ring_base      (regs_cmd_ring_base),
      .regs_cmd_ring_log2      (regs_cmd_ring_log2),
      .regs_cmd_head           (regs_cmd_head),
      .regs_cmd_tail_wr        (regs_cmd_tail_wr),
      .regs_cmd_tail_wdata     (regs_cmd_tail_wdata),
      .regs_cmd_abort          (regs_cmd_abort),
      .regs_cmd_halt_clear     (regs_cmd_halt_clear),
      .regs_cmd_soft_reset     (regs_cmd_soft_reset),
      .cmd_regs_tail           (cmd_regs_tail),
      .cmd_regs_err_valid      (cmd_regs_err_valid),
      .cmd_regs_err_index      (cmd_regs_err_index),
      .cmd_regs_err_cause      (cmd_regs_err_cause),
      .cmd_regs_fetch_halt     (cmd_regs_fetch_halt),
      .cmd_regs_halted         (cmd_regs_halted),
      .cmd_regs_busy           (cmd_regs_busy),
      .cmd_regs_soft_reset_busy(cmd_regs_soft_reset_busy),
      .cmd_regs_tail_load      (cmd_regs_tail_load),
      .cmd_regs_tail_value     (cmd_regs_tail_value),
      .cmd_regs_enable_clear   (cmd_regs_enable_clear),
      .unit_rst_n              (unit_rst_n),
      .dma_regs_fetch_busy     (dma_regs_fetch_busy),
      .regs_upd_exp_held       (regs_upd_exp_held),
      .regs_upd_exp_value      (regs_upd_exp_value),
      .regs_upd_exp_min        (regs_upd_exp_min),
      .regs_upd_exp_max        (regs_upd_exp_max),
      .regs_upd_interval       (regs_upd_interval),
      .regs_upd_clip           (regs_upd_clip),
      .regs_upd_rec_base       (regs_upd_rec_base),
      .regs_upd_rec_log2       (regs_upd_rec_log2),
      .regs_upd_pend_clear     (regs_upd_pend_clear),
      .regs_upd_err_cause      (regs_upd_err_cause),
      .upd_regs_exp_taken      (upd_regs_exp_taken),
      .upd_regs_exp            (upd_regs_exp),
      .upd_regs_clean          (upd_regs_clean),
      .upd_regs_step           (upd_regs_step),
      .upd_regs_pending        (upd_regs_pending),
      .upd_regs_in_step        (upd_regs_in_step),
      .upd_regs_step_faulted   (upd_regs_step_faulted),
      .upd_regs_committing     (upd_regs_committing),
      .upd_regs_step_skipped   (upd_regs_step_skipped),
      .upd_regs_step_done      (upd_regs_step_done),
      .upd_regs_h_step         (upd_regs_h_step),
      .upd_regs_h_norm         (upd_regs_h_norm),
      .upd_regs_h_nonfinite    (upd_regs_h_nonfinite),
      .upd_regs_h_flags        (upd_regs_h_flags),
      .upd_regs_err_valid      (upd_regs_err_valid),
      .upd_regs_err_index      (upd_regs_err_index),
      .upd_regs_err_cause      (upd_regs_err_cause),
      .dist_regs_macs          (dist_regs_macs),
      .dist_regs_busy          (dist_regs_busy)
  );

  // command processor
  qn_cmd u_cmd (
      .clk                     (clk),
      .rst_n                   (unit_rst_n),
      .regs_cmd_enable         (regs_cmd_enable),
      .regs_cmd_ring_base      (regs_cmd_ring_base),
      .regs_cmd_ring_log2      (regs_cmd_ring_log2),
      .regs_cmd_head           (regs_cmd_head),
      .regs_cmd_tail_wr        (regs_cmd_tail_wr),
      .regs_cmd_tail_wdata     (regs_cmd_tail_wdata),
      .regs_cmd_abort          (regs_cmd_abort),
      .regs_cmd_halt_clear     (regs_cmd_halt_clear),
      .regs_cmd_soft_reset     (regs_cmd_soft_reset),
      .cmd_regs_tail           (cmd_regs_tail),
      .cmd_regs_err_valid      (cmd_regs_err_valid),
      .cmd_regs_err_index      (cmd_regs_err_index),
      .cmd_regs_err_cause      (cmd_regs_err_cause),
      .cmd_regs_fetch_halt     (cmd_regs_fetch_halt),
      .cmd_regs_halted         (cmd_regs_halted),
      .cmd_regs_busy           (cmd_regs_busy),
      .cmd_regs_soft_reset_busy(cmd_regs_soft_reset_busy),
      .cmd_regs_soft_reset_done(cmd_regs_soft_reset_done),
      .cmd_regs_tail_load      (cmd_regs_tail_load),
      .cmd_regs_tail_value     (cmd_regs_tail_value),
      .cmd_regs_enable_clear   (cmd_regs_enable_clear),
      .cmd_dma_fetch_valid     (cmd_dma_fetch_valid),
      .dma_cmd_fetch_ready     (dma_cmd_fetch_ready),
      .cmd_dma_fetch_addr      (cmd_dma_fetch_addr),
      .cmd_dma_fetch_beats     (cmd_dma_fetch_beats),
      .cmd_dma_fetch_run       (cmd_dma_fetch_run),
      .dma_cmd_fetch_withdraw  (dma_cmd_fetch_withdraw),
      .dma_cmd_fetch_valid     (dma_cmd_fetch_valid),
      .dma_cmd_fetch_data      (dma_cmd_fetch_data),
      .dma_cmd_fetch_resp      (dma_cmd_fetch_resp),
      .dma_cmd_fetch_last      (dma_cmd_fetch_last),
      .cmd_dma_valid           (cmd_dma_valid),
      .dma_cmd_ready           (dma_cmd_ready),
      .cmd_dma_cmd             (cmd_dma_cmd),
      .cmd_dma_tag             (cmd_dma_tag),
      .cmd_dist_valid          (cmd_dist_valid),
      .dist_cmd_ready          (dist_cmd_ready),
      .cmd_dist_cmd            (cmd_dist_cmd),
      .cmd_dist_tag            (cmd_dist_tag),
      .cmd_vseq_valid          (cmd_vseq_valid),
      .vseq_cmd_ready          (vseq_cmd_ready),
      .cmd_vseq_cmd            (cmd_vseq_cmd),
      .cmd_vseq_tag            (cmd_vseq_tag),
      .cmd_upd_valid           (cmd_upd_valid),
      .upd_cmd_ready           (upd_cmd_ready),
      .cmd_upd_cmd             (cmd_upd_cmd),
      .cmd_upd_tag             (cmd_upd_tag),
      .cmd_upd_skip            (cmd_upd_skip),
      .cmd_upd_index           (cmd_upd_index),
      .dma_cmd_rd_done         (dma_cmd_rd_done),
      .dma_cmd_rd_tag          (dma_cmd_rd_tag),
      .dma_cmd_rd_err          (dma_cmd_rd_err),
      .dma_cmd_wr_done         (dma_cmd_wr_done),
      .dma_cmd_wr_tag          (dma_cmd_wr_tag),
      .dma_cmd_wr_err          (dma_cmd_wr_err),
      .wb_cmd_arr_done         (wb_cmd_arr_done),
      .wb_cmd_arr_tag          (wb_cmd_arr_tag),
      .wb_cmd_vec_done         (wb_cmd_vec_done),
      .wb_cmd_vec_tag          (wb_cmd_vec_tag),
      .upd_cmd_done            (upd_cmd_done),
      .upd_cmd_tag             (upd_cmd_tag),
      .cmd_upd_fault           (cmd_upd_fault),
      .cmd_upd_set_pending     (cmd_upd_set_pending),
      .dma_idle                (dma_idle),
      .upd_idle                (upd_idle)
  );

  // DMA
  qn_dma u_dma (
      .clk                   (clk),
      .rst_n                 (unit_rst_n),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (axi_arready),
      .axi_rid               (axi_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (axi_rresp),
      .axi_rlast             (axi_rlast),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .axi_awid              (axi_awid),
      .axi_awaddr            (axi_awaddr),
      .axi_awlen             (axi_awlen),
      .axi_awsize            (axi_awsize),
      .axi_awburst           (axi_awburst),
      .axi_awvalid           (axi_awvalid),
      .axi_awready           (axi_awready),
      .axi_wdata             (axi_wdata),
      .axi_wstrb             (axi_wstrb),
      .axi_wlast             (axi_wlast),
      .axi_wvalid            (axi_wvalid),
      .axi_wready            (axi_wready),
      .axi_bid               (axi_bid),
      .axi_bresp             (axi_bresp),
      .axi_bvalid            (axi_bvalid),
      .axi_bready            (axi_bready),
      .cmd_dma_valid         (cmd_dma_valid),
      .dma_cmd_ready         (dma_cmd_ready),
      .cmd_dma_cmd           (cmd_dma_cmd),
      .cmd_dma_tag           (cmd_dma_tag),
      .dma_cmd_rd_done       (dma_cmd_rd_done),
      .dma_cmd_rd_tag        (dma_cmd_rd_tag),
      .dma_cmd_rd_err        (dma_cmd_rd_err),
      .dma_cmd_wr_done       (dma_cmd_wr_done),
      .dma_cmd_wr_tag        (dma_cmd_wr_tag),
      .dma_cmd_wr_err        (dma_cmd_wr_err),
      .cmd_dma_fetch_valid   (cmd_dma_fetch_valid),
      .dma_cmd_fetch_ready   (dma_cmd_fetch_ready),
      .cmd_dma_fetch_addr    (cmd_dma_fetch_addr),
      .cmd_dma_fetch_beats   (cmd_dma_fetch_beats),
      .regs_dma_enable       (regs_cmd_enable),
      .cmd_dma_fetch_run     (cmd_dma_fetch_run),
      .dma_cmd_fetch_withdraw(dma_cmd_fetch_withdraw),
      .dma_regs_fetch_busy   (dma_regs_fetch_busy),
      .dma_cmd_fetch_valid   (dma_cmd_fetch_valid),
      .dma_cmd_fetch_data    (dma_cmd_fetch_data),
      .dma_cmd_fetch_resp    (dma_cmd_fetch_resp),
      .dma_cmd_fetch_last    (dma_cmd_fetch_last),
      .upd_dma_rec_valid     (upd_dma_rec_valid),
      .dma_upd_rec_ready     (dma_upd_rec_ready),
      .upd_dma_rec_addr      (upd_dma_rec_addr),
      .upd_dma_rec_data      (upd_dma_rec_data),
      .dma_upd_rec_done      (dma_upd_rec_done),
      .dma_upd_rec_err       (dma_upd_rec_err),
      .dma_spad_rd_req       (spad_rd_req[QN_SPRD_DMA]),
      .dma_spad_rd_addr      (spad_rd_addr[QN_SPRD_DMA*AW+:AW]),
      .spad_dma_rd_gnt       (spad_rd_gnt[QN_SPRD_DMA]),
      .spad_dma_rd_valid     (spad_rd_valid[QN_SPRD_DMA]),
      .spad_dma_rd_data      (spad_rd_data[QN_SPRD_DMA*DW+:DW]),
      .dma_spad_wr_req       (spad_wr_req[QN_SPWR_DMA]),
      .dma_spad_wr_addr      (spad_wr_addr[QN_SPWR_DMA*AW+:AW]),
      .dma_spad_wr_data      (spad_wr_data[QN_SPWR_DMA*DW+:DW]),
      .spad_dma_wr_gnt       (spad_wr_gnt[QN_SPWR_DMA]),
      .dma_upd_scr_word      (dma_upd_scr_word),
      .dma_upd_scr_nonfinite (dma_upd_scr_nonfinite),
      .dma_idle              (dma_idle)
  );

  // scratchpad
  qn_spad u_spad (
      .clk     (clk),
      .rst_n   (unit_rst_n),
      .rd_req  (spad_rd_req),
      .rd_addr (spad_rd_addr),
      .rd_gnt  (spad_rd_gnt),
      .rd_valid(spad_rd_valid),
      .rd_data (spad_rd_data),
      .wr_req  (spad_wr_req),
      .wr_addr (spad_wr_addr),
      .wr_data (spad_wr_data),
      .wr_gnt  (spad_wr_gnt)
  );

  // distributor
  qn_dist #(
      .N(N)
  ) u_dist (
      .clk                      (clk),
      .rst_n                    (unit_rst_n),
      .cmd_dist_valid           (cmd_dist_valid),
      .dist_cmd_ready           (dist_cmd_ready),
      .cmd_dist_cmd             (cmd_dist_cmd),
      .cmd_dist_tag             (cmd_dist_tag),
      .dist_spad_rd_req         (spad_rd_req[QN_SPRD_DIST_A1:QN_SPRD_DIST_A0]),
      .dist_spad_rd_addr        (spad_rd_addr[QN_SPRD_DIST_A0*AW+:2*AW]),
      .spad_dist_rd_gnt         (spad_rd_gnt[QN_SPRD_DIST_A1:QN_SPRD_DIST_A0]),
      .spad_dist_rd_valid       (spad_rd_valid[QN_SPRD_DIST_A1:QN_SPRD_DIST_A0]),
      .spad_dist_rd_data        (spad_rd_data[QN_SPRD_DIST_A0*DW+:2*DW]),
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
      .arr_dist_chain_credit    (arr_dist_chain_credit),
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
      .dist_wb_b_valid          (dist_wb_b_valid),
      .dist_wb_b_head           (dist_wb_b_head),
      .dist_wb_b_base           (dist_wb_b_base),
      .dist_wb_b_stride         (dist_wb_b_stride),
      .dist_wb_b_feats          (dist_wb_b_feats),
      .dist_wb_b_cols           (dist_wb_b_cols),
      .dist_wb_b_groups         (dist_wb_b_groups),
      .dist_wb_b_fp32           (dist_wb_b_fp32),
      .dist_wb_b_acc            (dist_wb_b_acc),
      .dist_wb_b_last           (dist_wb_b_last),
      .dist_wb_b_tag            (dist_wb_b_tag),
      .dist_wb_b_data           (dist_wb_b_data),
      .wb_dist_b_credit         (wb_dist_b_credit),
      .wb_dist_b_word_credit    (wb_dist_b_word_credit),
      .dist_regs_macs           (dist_regs_macs),
      .dist_regs_busy           (dist_regs_busy)
  );

  // PE array
  qn_array #(
      .N(N)
  ) u_array (
      .clk                  (clk),
      .rst_n                (unit_rst_n),
      .dist_arr_valid       (dist_arr_valid),
      .dist_arr_mode        (dist_arr_mode),
      .dist_arr_last        (dist_arr_last),
      .dist_arr_row_data    (dist_arr_row_data),
      .dist_arr_row_act     (dist_arr_row_act),
      .dist_arr_col_data    (dist_arr_col_data),
      .dist_arr_col_act     (dist_arr_col_act),
      .dist_arr_stat_load   (dist_arr_stat_load),
      .dist_arr_stat_row    (dist_arr_stat_row),
      .dist_arr_pre_valid   (dist_arr_pre_valid),
      .dist_arr_pre_data    (dist_arr_pre_data),
      .dist_arr_pre_full    (dist_arr_pre_full),
      .arr_dist_pre_ready   (arr_dist_pre_ready),
      .arr_dist_chain_credit(arr_dist_chain_credit),
      .arr_wb_valid         (arr_wb_valid),
      .arr_wb_data          (arr_wb_data),
      .arr_wb_full          (arr_wb_full),
      .wb_arr_ready         (wb_arr_ready),
      .arr_wb_b_valid       (arr_wb_b_valid),
      .arr_wb_b_data        (arr_wb_b_data)
  );

  // writeback
  qn_wb #(
      .N(N)
  ) u_wb (
      .clk                      (clk),
      .rst_n                    (unit_rst_n),
      .arr_wb_valid             (arr_wb_valid),
      .arr_wb_data              (arr_wb_data),
      .arr_wb_full              (arr_wb_full),
      .wb_arr_ready             (wb_arr_ready),
      .arr_wb_b_valid           (arr_wb_b_valid),
      .arr_wb_b_data            (arr_wb_b_data),
      .dist_wb_b_valid          (dist_wb_b_valid),
      .dist_wb_b_head           (dist_wb_b_head),
      .dist_wb_b_base           (dist_wb_b_base),
      .dist_wb_b_stride         (dist_wb_b_stride),
      .dist_wb_b_feats          (dist_wb_b_feats),
      .dist_wb_b_cols           (dist_wb_b_cols),
      .dist_wb_b_groups         (dist_wb_b_groups),
      .dist_wb_b_fp32           (dist_wb_b_fp32),
      .dist_wb_b_acc            (dist_wb_b_acc),
      .dist_wb_b_last           (dist_wb_b_last),
      .dist_wb_b_tag            (dist_wb_b_tag),
      .dist_wb_b_data           (dist_wb_b_data),
      .wb_dist_b_credit         (wb_dist_b_credit),
      .wb_dist_b_word_credit    (wb_dist_b_word_credit),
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
      .vec_wb_valid             (vec_wb_valid),
      .wb_vec_ready             (wb_vec_ready),
      .vec_wb_addr              (vec_wb_addr),
      .vec_wb_data              (vec_wb_data),
      .vec_wb_fmt               (vec_wb_fmt),
      .vec_wb_grad              (vec_wb_grad),
      .vec_wb_last              (vec_wb_last),
      .vec_wb_tag               (vec_wb_tag),
      .upd_wb_valid             (upd_wb_valid),
      .wb_upd_ready             (wb_upd_ready),
      .upd_wb_addr              (upd_wb_addr),
      .upd_wb_data              (upd_wb_data),
      .upd_wb_fmt               (upd_wb_fmt),
      .wb_upd_written           (wb_upd_written),
      .wb_cmd_arr_done          (wb_cmd_arr_done),
      .wb_cmd_arr_tag           (wb_cmd_arr_tag),
      .wb_cmd_vec_done          (wb_cmd_vec_done),
      .wb_cmd_vec_tag           (wb_cmd_vec_tag),
      .wb_upd_scr_words         (wb_upd_scr_words),
      .wb_upd_scr_nonfinite     (wb_upd_scr_nonfinite),
      .wb_upd_scr_overflow      (wb_upd_scr_overflow),
      .upd_wb_ls_exp            (upd_wb_ls_exp),
      .wb_spad_wr_req           (spad_wr_req[QN_SPWR_WB_V:QN_SPWR_WB_A0]),
      .wb_spad_wr_addr          (spad_wr_addr[QN_SPWR_WB_A0*AW+:3*AW]),
      .wb_spad_wr_data          (spad_wr_data[QN_SPWR_WB_A0*DW+:3*DW]),
      .spad_wb_wr_gnt           (spad_wr_gnt[QN_SPWR_WB_V:QN_SPWR_WB_A0])
  );

  // vector sequencer and vector unit
  qn_vseq u_vseq (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .cmd_vseq_valid      (cmd_vseq_valid),
      .vseq_cmd_ready      (vseq_cmd_ready),
      .cmd_vseq_cmd        (cmd_vseq_cmd),
      .cmd_vseq_tag        (cmd_vseq_tag),
      .vseq_spad_rd_req    (spad_rd_req[QN_SPRD_DIST_V1:QN_SPRD_DIST_V0]),
      .vseq_spad_rd_addr   (spad_rd_addr[QN_SPRD_DIST_V0*AW+:2*AW]),
      .spad_vseq_rd_gnt    (spad_rd_gnt[QN_SPRD_DIST_V1:QN_SPRD_DIST_V0]),
      .spad_vseq_rd_valid  (spad_rd_valid[QN_SPRD_DIST_V1:QN_SPRD_DIST_V0]),
      .spad_vseq_rd_data   (spad_rd_data[QN_SPRD_DIST_V0*DW+:2*DW]),
      .vseq_vec_valid      (vseq_vec_valid),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vseq_vec_op),
      .vseq_vec_tag        (vseq_vec_tag),
      .vseq_vec_imm        (vseq_vec_imm),
      .vseq_vec_a          (vseq_vec_a),
      .vseq_vec_b          (vseq_vec_b),
      .vseq_vec_act        (vseq_vec_act),
      .vseq_vec_c_addr     (vseq_vec_c_addr),
      .vseq_vec_c_fp32     (vseq_vec_c_fp32),
      .vseq_vec_c_lane     (vseq_vec_c_lane),
      .vseq_vec_sum_base   (vseq_vec_sum_base),
      .vseq_vec_group_first(vseq_vec_group_first),
      .vseq_vec_group_last (vseq_vec_group_last),
      .vseq_vec_cmd_last   (vseq_vec_cmd_last)
  );

  qn_vec u_vec (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .vseq_vec_valid      (vseq_vec_valid),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vseq_vec_op),
      .vseq_vec_tag        (vseq_vec_tag),
      .vseq_vec_imm        (vseq_vec_imm),
      .vseq_vec_a          (vseq_vec_a),
      .vseq_vec_b          (vseq_vec_b),
      .vseq_vec_act        (vseq_vec_act),
      .vseq_vec_c_addr     (vseq_vec_c_addr),
      .vseq_vec_c_fp32     (vseq_vec_c_fp32),
      .vseq_vec_c_lane     (vseq_vec_c_lane),
      .vseq_vec_sum_base   (vseq_vec_sum_base),
      .vseq_vec_group_first(vseq_vec_group_first),
      .vseq_vec_group_last (vseq_vec_group_last),
      .vseq_vec_cmd_last   (vseq_vec_cmd_last),
      .upd_vec_ls_exp      (upd_vec_ls_exp),
      .vec_wb_valid        (vec_wb_valid),
      .wb_vec_ready        (wb_vec_ready),
      .vec_wb_addr         (vec_wb_addr),
      .vec_wb_data         (vec_wb_data),
      .vec_wb_fmt          (vec_wb_fmt),
      .vec_wb_grad         (vec_wb_grad),
      .vec_wb_last         (vec_wb_last),
      .vec_wb_tag          (vec_wb_tag)
  );

  // update and health unit
  qn_upd u_upd (
      .clk                  (clk),
      .rst_n                (core_rst_n),
      .unit_rst_n           (unit_rst_n),
      .cmd_upd_valid        (cmd_upd_valid),
      .upd_cmd_ready        (upd_cmd_ready),
      .cmd_upd_cmd          (cmd_upd_cmd),
      .cmd_upd_tag          (cmd_upd_tag),
      .cmd_upd_skip         (cmd_upd_skip),
      .cmd_upd_index        (cmd_upd_index),
      .upd_cmd_done         (upd_cmd_done),
      .upd_cmd_tag          (upd_cmd_tag),
      .cmd_upd_fault        (cmd_upd_fault),
      .cmd_upd_set_pending  (cmd_upd_set_pending),
      .wb_upd_scr_words     (wb_upd_scr_words),
      .wb_upd_scr_nonfinite (wb_upd_scr_nonfinite),
      .wb_upd_scr_overflow  (wb_upd_scr_overflow),
      .dma_upd_scr_word     (dma_upd_scr_word),
      .dma_upd_scr_nonfinite(dma_upd_scr_nonfinite),
      .upd_wb_ls_exp        (upd_wb_ls_exp),
      .upd_vec_ls_exp       (upd_vec_ls_exp),
      .regs_upd_exp_held    (regs_upd_exp_held),
      .regs_upd_exp_value   (regs_upd_exp_value),
      .regs_upd_exp_min     (regs_upd_exp_min),
      .regs_upd_exp_max     (regs_upd_exp_max),
      .regs_upd_interval    (regs_upd_interval),
      .regs_upd_clip        (regs_upd_clip),
      .regs_upd_rec_base    (regs_upd_rec_base),
      .regs_upd_rec_log2    (regs_upd_rec_log2),
      .regs_upd_pend_clear  (regs_upd_pend_clear),
      .regs_upd_err_cause   (regs_upd_err_cause),
      .upd_regs_exp_taken   (upd_regs_exp_taken),
      .upd_regs_exp         (upd_regs_exp),
      .upd_regs_clean       (upd_regs_clean),
      .upd_regs_step        (upd_regs_step),
      .upd_regs_pending     (upd_regs_pending),
      .upd_regs_in_step     (upd_regs_in_step),
      .upd_regs_step_faulted(upd_regs_step_faulted),
      .upd_regs_committing  (upd_regs_committing),
      .upd_regs_step_skipped(upd_regs_step_skipped),
      .upd_regs_step_done   (upd_regs_step_done),
      .upd_regs_h_step      (upd_regs_h_step),
      .upd_regs_h_norm      (upd_regs_h_norm),
      .upd_regs_h_nonfinite (upd_regs_h_nonfinite),
      .upd_regs_h_flags     (upd_regs_h_flags),
      .upd_regs_err_valid   (upd_regs_err_valid),
      .upd_regs_err_index   (upd_regs_err_index),
      .upd_regs_err_cause   (upd_regs_err_cause),
      .upd_spad_rd_req      (spad_rd_req[QN_SPRD_UPD]),
      .upd_spad_rd_addr     (spad_rd_addr[QN_SPRD_UPD*AW+:AW]),
      .spad_upd_rd_gnt      (spad_rd_gnt[QN_SPRD_UPD]),
      .spad_upd_rd_valid    (spad_rd_valid[QN_SPRD_UPD]),
      .spad_upd_rd_data     (spad_rd_data[QN_SPRD_UPD*DW+:DW]),
      .upd_wb_valid         (upd_wb_valid),
      .wb_upd_ready         (wb_upd_ready),
      .upd_wb_addr          (upd_wb_addr),
      .upd_wb_data          (upd_wb_data),
      .upd_wb_fmt           (upd_wb_fmt),
      .wb_upd_written       (wb_upd_written),
      .upd_dma_rec_valid    (upd_dma_rec_valid),
      .dma_upd_rec_ready    (dma_upd_rec_ready),
      .upd_dma_rec_addr     (upd_dma_rec_addr),
      .upd_dma_rec_data     (upd_dma_rec_data),
      .dma_upd_rec_done     (dma_upd_rec_done),
      .dma_upd_rec_err      (dma_upd_rec_err),
      .upd_idle             (upd_idle)
  );

endmodule
