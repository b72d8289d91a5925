// Update and health unit: step barriers, sticky health flags, loss-scale control and COMMIT.
// STEP_BEGIN clears the step's flags and latches the loss-scale state. Screening reports and faults
// set sticky flags, and the first flag of a step raises STEP_SKIPPED. COMMIT checks the table, runs
// pass 1, takes its one decision, then either writes the masters in pass 2 or skips, updates e and
// the clean counter, writes the health record through the DMA and publishes it in one cycle.
module qn_upd (
    clk,
    rst_n,
    unit_rst_n,
    cmd_upd_valid,
    upd_cmd_ready,
    cmd_upd_cmd,
    cmd_upd_tag,
    cmd_upd_skip,
    cmd_upd_index,
    upd_cmd_done,
    upd_cmd_tag,
    cmd_upd_fault,
    cmd_upd_set_pending,
    wb_upd_scr_words,
    wb_upd_scr_nonfinite,
    wb_upd_scr_overflow,
    dma_upd_scr_word,
    dma_upd_scr_nonfinite,
    upd_wb_ls_exp,
    upd_vec_ls_exp,
    regs_upd_exp_held,
    regs_upd_exp_value,
    regs_upd_exp_min,
    regs_upd_exp_max,
    regs_upd_interval,
    regs_upd_clip,
    regs_upd_rec_base,
    regs_upd_rec_log2,
    regs_upd_pend_clear,
    regs_upd_err_cause,
    upd_regs_exp_taken,
    upd_regs_exp,
    upd_regs_clean,
    upd_regs_step,
    upd_regs_pending,
    upd_regs_in_step,
    upd_regs_step_faulted,
    upd_regs_committing,
    upd_regs_step_skipped,
    upd_regs_step_done,
    upd_regs_h_step,
    upd_regs_h_norm,
    upd_regs_h_nonfinite,
    upd_regs_h_flags,
    upd_regs_err_valid,
    upd_regs_err_index,
    upd_regs_err_cause,
    upd_spad_rd_req,
    upd_spad_rd_addr,
    spad_upd_rd_gnt,
    spad_upd_rd_valid,
    spad_upd_rd_data,
    upd_wb_valid,
    wb_upd_ready,
    upd_wb_addr,
    upd_wb_data,
    upd_wb_fmt,
    wb_upd_written,
    upd_dma_rec_valid,
    dma_upd_rec_ready,
    upd_dma_rec_addr,
    upd_dma_rec_data,
    dma_upd_rec_done,
    dma_upd_rec_err,
    upd_idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"
  `include "qn_regmap.vh"

  localparam integer STATE_W = 4;
  localparam integer SETTLE_W = 3;
  localparam integer SCREEN_WORDS_W = 2;
  localparam integer WB_NONFINITE_W = 6;
  localparam integer DMA_NONFINITE_W = 5;
  localparam integer SCREENED_W = WB_NONFINITE_W + 1;
  localparam integer FORMAT_W = 2;

  localparam [SETTLE_W-1:0] SETTLE_CYCLES = 4;
  localparam [SETTLE_W-1:0] SETTLE_ONE = 1;

  localparam [STATE_W-1:0] ST_IDLE = 0;
  localparam [STATE_W-1:0] ST_BEGIN = 1;
  localparam [STATE_W-1:0] ST_COMMIT = 2;
  localparam [STATE_W-1:0] ST_CHECK = 3;
  localparam [STATE_W-1:0] ST_PASS_ONE = 4;
  localparam [STATE_W-1:0] ST_NORM = 5;
  localparam [STATE_W-1:0] ST_PASS_TWO = 6;
  localparam [STATE_W-1:0] ST_SKIP = 7;
  localparam [STATE_W-1:0] ST_SCALE_DOWN = 8;
  localparam [STATE_W-1:0] ST_SCALE_UP = 9;
  localparam [STATE_W-1:0] ST_RECORD = 10;
  localparam [STATE_W-1:0] ST_RECORD_WAIT = 11;
  localparam [STATE_W-1:0] ST_PUBLISH = 12;

  input wire clk;
  input wire rst_n;
  input wire unit_rst_n;

  // command queue
  input wire cmd_upd_valid;
  output wire upd_cmd_ready;
  // whole commands travel on the queue, and COMMIT uses two of their fields
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QN_CMD_W-1:0] cmd_upd_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [QN_TAG_W-1:0] cmd_upd_tag;
  input wire cmd_upd_skip;
  input wire [QN_RING_IDX_W-1:0] cmd_upd_index;
  output reg upd_cmd_done;
  output reg [QN_TAG_W-1:0] upd_cmd_tag;
  input wire cmd_upd_fault;
  input wire cmd_upd_set_pending;

  // screening
  input wire [SCREEN_WORDS_W-1:0] wb_upd_scr_words;
  input wire [WB_NONFINITE_W-1:0] wb_upd_scr_nonfinite;
  input wire wb_upd_scr_overflow;
  input wire dma_upd_scr_word;
  input wire [DMA_NONFINITE_W-1:0] dma_upd_scr_nonfinite;
  output wire [QN_LS_EXP_W-1:0] upd_wb_ls_exp;
  output wire [QN_LS_EXP_W-1:0] upd_vec_ls_exp;

  // registers
  input wire regs_upd_exp_held;
  input wire [QN_LS_EXP_W-1:0] regs_upd_exp_value;
  input wire [QN_LS_EXP_W-1:0] regs_upd_exp_min;
  input wire [QN_LS_EXP_W-1:0] regs_upd_exp_max;
  input wire [QN_LS_CLEAN_W-1:0] regs_upd_interval;
  input wire [QN_FP32_W-1:0] regs_upd_clip;
  input wire [QN_AXI_AW-1:QN_REC_OFFSET_W] regs_upd_rec_base;
  input wire [QN_REC_LOG2_W-1:0] regs_upd_rec_log2;
  input wire regs_upd_pend_clear;
  input wire [QN_CAUSE_W-1:0] regs_upd_err_cause;
  output reg upd_regs_exp_taken;
  output wire [QN_LS_EXP_W-1:0] upd_regs_exp;
  output wire [QN_LS_CLEAN_W-1:0] upd_regs_clean;
  output wire [QN_STEP_W-1:0] upd_regs_step;
  output wire upd_regs_pending;
  output wire upd_regs_in_step;
  output wire upd_regs_step_faulted;
  output wire upd_regs_committing;
  output reg upd_regs_step_skipped;
  output wire upd_regs_step_done;
  output wire [QN_REC_FIELD_W-1:0] upd_regs_h_step;
  output wire [QN_REC_FIELD_W-1:0] upd_regs_h_norm;
  output wire [QN_REC_FIELD_W-1:0] upd_regs_h_nonfinite;
  output wire [QN_REC_FIELD_W-1:0] upd_regs_h_flags;
  output wire upd_regs_err_valid;
  output wire [QN_RING_IDX_W-1:0] upd_regs_err_index;
  output wire [QN_CAUSE_W-1:0] upd_regs_err_cause;

  // scratchpad read port
  output wire upd_spad_rd_req;
  output wire [QN_SPAD_AW-1:0] upd_spad_rd_addr;
  input wire spad_upd_rd_gnt;
  input wire spad_upd_rd_valid;
  input wire [QN_WORD_W-1:0] spad_upd_rd_data;

  // writeback words
  output wire upd_wb_valid;
  input wire wb_upd_ready;
  output wire [QN_SPAD_AW-1:0] upd_wb_addr;
  output wire [QN_WORD_W-1:0] upd_wb_data;
  output wire [FORMAT_W-1:0] upd_wb_fmt;
  input wire wb_upd_written;

  // health record
  output wire upd_dma_rec_valid;
  input wire dma_upd_rec_ready;
  output wire [QN_AXI_AW-1:0] upd_dma_rec_addr;
  output wire [QN_WORD_W-1:0] upd_dma_rec_data;
  input wire dma_upd_rec_done;
  input wire [QN_REC_ERR_W-1:0] dma_upd_rec_err;

  output wire upd_idle;

  // persistent state, kept over a soft reset
  wire [QN_LS_EXP_W-1:0] scale_exp;
  wire [QN_LS_CLEAN_W-1:0] clean_count;
  wire [QN_STEP_W-1:0] step_count;
  wire pending;
  wire fault_late;
  wire [QN_LS_EXP_W-1:0] written_exp;

  // step state
  reg [STATE_W-1:0] state;
  reg in_step;
  reg committing;
  reg decided;
  reg skip_reported;
  reg flag_nonfinite;
  reg flag_overflow;
  reg flag_fault;
  reg flag_pending;
  reg flag_table;
  reg flag_grad_read;
  reg [QN_NONFINITE_W-1:0] nonfinite_count;
  reg [QN_CAUSE_W-1:0] first_cause;
  reg first_cause_seen;
  reg capture_cause;
  reg [QN_LS_EXP_W-1:0] step_exp;
  reg [QN_LS_EXP_W-1:0] scale_exp_min;
  reg [QN_LS_EXP_W-1:0] scale_exp_max;
  reg [QN_LS_CLEAN_W-1:0] growth_interval;
  reg [QN_FP32_W-1:0] grad_norm;
  reg [QN_FP32_W-1:0] clip_factor;
  reg [QN_TAG_W-1:0] cmd_tag;
  reg [QN_RING_IDX_W-1:0] ring_index;
  reg skip_request;
  reg [SETTLE_W-1:0] settle_count;
  reg [QN_SPAD_AW-1:0] table_addr;
  reg [QN_F_COMMIT_CNT_W-1:0] table_last_entry;

  reg check_start;
  reg pass_one_start;
  reg pass_two_start;
  reg norm_start;
  wire check_done;
  wire table_bad;
  wire pass_one_done;
  wire gradient_bad;
  wire pass_two_done;
  wire [QN_FP32_W-1:0] partial_sum0;
  wire [QN_FP32_W-1:0] partial_sum1;
  wire [QN_FP32_W-1:0] partial_sum2;
  wire [QN_FP32_W-1:0] partial_sum3;
  wire norm_done;
  wire [QN_FP32_W-1:0] norm_value;
  wire [QN_FP32_W-1:0] norm_clip;
  wire norm_busy;
  wire [QN_FP32_W-1:0] norm_add_a;
  wire [QN_FP32_W-1:0] norm_add_b;
  wire [QN_FP32_W-1:0] norm_mul_a;
  wire [QN_FP32_W-1:0] norm_mul_b;
  wire [QN_FP32_W-1:0] add_sum;
  wire [QN_FP32_W-1:0] mul_product;

  // screening reports are registered first, because they arrive late from the ports
  reg [SCREEN_WORDS_W-1:0] screen_words_q;
  reg [WB_NONFINITE_W-1:0] screen_wb_nonfinite_q;
  reg screen_overflow_q;
  reg screen_dma_word_q;
  reg [DMA_NONFINITE_W-1:0] screen_dma_nonfinite_q;

  wire [QN_F_OP_W-1:0] opcode = cmd_upd_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire any_flag = flag_nonfinite || flag_overflow || flag_fault || flag_pending || flag_table ||
                  flag_grad_read;
  wire step_faulted = in_step && any_flag;
  wire screening = in_step && !decided;
  wire fault_in_step = fault_late && in_step && !decided;

  assign upd_cmd_ready         = (state == ST_IDLE);
  assign upd_idle              = (state == ST_IDLE);
  assign upd_wb_ls_exp         = scale_exp;
  assign upd_vec_ls_exp        = scale_exp;
  assign upd_regs_exp          = scale_exp;
  assign upd_regs_clean        = clean_count;
  assign upd_regs_step         = step_count;
  assign upd_regs_pending      = pending;
  assign upd_regs_in_step      = in_step;
  assign upd_regs_step_faulted = step_faulted;
  assign upd_regs_committing   = committing;

  // screening counts
  wire [SCREENED_W-1:0] screened_nonfinite =
      {1'b0, screen_wb_nonfinite_q} +
      {{(SCREENED_W - DMA_NONFINITE_W) {1'b0}}, screen_dma_nonfinite_q};
  wire [QN_NONFINITE_W:0] nonfinite_sum =
      {1'b0, nonfinite_count} + {{(QN_NONFINITE_W + 1 - SCREENED_W) {1'b0}}, screened_nonfinite};
  wire screened_any = (screen_words_q != {SCREEN_WORDS_W{1'b0}}) || screen_dma_word_q;

  // health record and registers
  wire record_failed = (state == ST_RECORD_WAIT) && dma_upd_rec_done &&
      (dma_upd_rec_err != {QN_REC_ERR_W{1'b0}});

  qn_upd_record u_record (
      .clk                 (clk),
      .rst_n               (unit_rst_n),
      .record_issue        (state == ST_RECORD),
      .record_waiting      (state == ST_RECORD_WAIT),
      .record_failed       (record_failed),
      .table_error         (state == ST_CHECK && check_done && table_bad),
      .publish             (state == ST_PUBLISH),
      .ring_index          (ring_index),
      .any_flag            (any_flag),
      .flag_nonfinite      (flag_nonfinite),
      .flag_overflow       (flag_overflow),
      .flag_fault          (flag_fault),
      .flag_pending        (flag_pending),
      .flag_table          (flag_table),
      .flag_grad_read      (flag_grad_read),
      .step_exp            (step_exp),
      .scale_exp           (scale_exp),
      .step_count          (step_count),
      .grad_norm           (grad_norm),
      .nonfinite_count     (nonfinite_count),
      .first_cause         (first_cause),
      .regs_upd_rec_base   (regs_upd_rec_base),
      .regs_upd_rec_log2   (regs_upd_rec_log2),
      .upd_regs_step_done  (upd_regs_step_done),
      .upd_regs_h_step     (upd_regs_h_step),
      .upd_regs_h_norm     (upd_regs_h_norm),
      .upd_regs_h_nonfinite(upd_regs_h_nonfinite),
      .upd_regs_h_flags    (upd_regs_h_flags),
      .upd_regs_err_valid  (upd_regs_err_valid),
      .upd_regs_err_index  (upd_regs_err_index),
      .upd_regs_err_cause  (upd_regs_err_cause),
      .upd_dma_rec_valid   (upd_dma_rec_valid),
      .dma_upd_rec_ready   (dma_upd_rec_ready),
      .upd_dma_rec_addr    (upd_dma_rec_addr),
      .upd_dma_rec_data    (upd_dma_rec_data)
  );

  qn_upd_pass u_pass (
      .clk              (clk),
      .rst_n            (unit_rst_n),
      .check_start      (check_start),
      .pass_one_start   (pass_one_start),
      .pass_two_start   (pass_two_start),
      .table_addr       (table_addr),
      .table_last_entry (table_last_entry),
      .scale_exp        (scale_exp),
      .clip_factor      (clip_factor),
      .check_done       (check_done),
      .table_bad        (table_bad),
      .pass_one_done    (pass_one_done),
      .gradient_bad     (gradient_bad),
      .partial_sum0     (partial_sum0),
      .partial_sum1     (partial_sum1),
      .partial_sum2     (partial_sum2),
      .partial_sum3     (partial_sum3),
      .pass_two_done    (pass_two_done),
      .norm_busy        (norm_busy),
      .norm_add_a       (norm_add_a),
      .norm_add_b       (norm_add_b),
      .norm_mul_a       (norm_mul_a),
      .norm_mul_b       (norm_mul_b),
      .add_sum          (add_sum),
      .mul_product      (mul_product),
      .upd_spad_rd_req  (upd_spad_rd_req),
      .upd_spad_rd_addr (upd_spad_rd_addr),
      .spad_upd_rd_gnt  (spad_upd_rd_gnt),
      .spad_upd_rd_valid(spad_upd_rd_valid),
      .spad_upd_rd_data (spad_upd_rd_data),
      .upd_wb_valid     (upd_wb_valid),
      .wb_upd_ready     (wb_upd_ready),
      .upd_wb_addr      (upd_wb_addr),
      .upd_wb_data      (upd_wb_data),
      .upd_wb_fmt       (upd_wb_fmt),
      .wb_upd_written   (wb_upd_written)
  );

  qn_upd_norm u_norm (
      .clk           (clk),
      .rst_n         (unit_rst_n),
      .start         (norm_start),
      .partial_sum0  (partial_sum0),
      .partial_sum1  (partial_sum1),
      .partial_sum2  (partial_sum2),
      .partial_sum3  (partial_sum3),
      .clip_threshold(regs_upd_clip),
      .done          (norm_done),
      .norm_value    (norm_value),
      .clip_factor   (norm_clip),
      .busy          (norm_busy),
      .add_in_a      (norm_add_a),
      .add_in_b      (norm_add_b),
      .add_sum       (add_sum),
      .mul_in_a      (norm_mul_a),
      .mul_in_b      (norm_mul_b),
      .mul_product   (mul_product)
  );

  // input registers
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      screen_words_q         <= {SCREEN_WORDS_W{1'b0}};
      screen_wb_nonfinite_q  <= {WB_NONFINITE_W{1'b0}};
      screen_overflow_q      <= 1'b0;
      screen_dma_word_q      <= 1'b0;
      screen_dma_nonfinite_q <= {DMA_NONFINITE_W{1'b0}};
    end else begin
      screen_words_q         <= wb_upd_scr_words;
      screen_wb_nonfinite_q  <= wb_upd_scr_nonfinite;
      screen_overflow_q      <= wb_upd_scr_overflow;
      screen_dma_word_q      <= dma_upd_scr_word;
      screen_dma_nonfinite_q <= dma_upd_scr_nonfinite;
    end
  end

  qn_upd_persistent u_persistent (
      .clk(clk),
      .rst_n(rst_n),
      .fault(cmd_upd_fault),
      .set_pending(cmd_upd_set_pending),
      .pending_clear(regs_upd_pend_clear),
      .fault_late(fault_late),
      .step_open(in_step && !decided),
      .record_failed(record_failed),
      .step_begin(state == ST_BEGIN && settle_count == {SETTLE_W{1'b0}}),
      .exp_held(regs_upd_exp_held),
      .exp_value(regs_upd_exp_value),
      .written_exp(written_exp),
      .scale_exp_min(scale_exp_min),
      .scale_exp_max(scale_exp_max),
      .growth_interval(growth_interval),
      .scale_down(state == ST_SCALE_DOWN),
      .scale_up(state == ST_SCALE_UP),
      .scale_exp(scale_exp),
      .clean_count(clean_count),
      .step_count(step_count),
      .pending(pending)
  );

  // step and commit sequence
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      state                 <= ST_IDLE;
      in_step               <= 1'b0;
      committing            <= 1'b0;
      decided               <= 1'b0;
      skip_reported         <= 1'b0;
      flag_nonfinite        <= 1'b0;
      flag_overflow         <= 1'b0;
      flag_fault            <= 1'b0;
      flag_pending          <= 1'b0;
      flag_table            <= 1'b0;
      flag_grad_read        <= 1'b0;
      nonfinite_count       <= {QN_NONFINITE_W{1'b0}};
      first_cause           <= {QN_CAUSE_W{1'b0}};
      first_cause_seen      <= 1'b0;
      capture_cause         <= 1'b0;
      step_exp              <= {QN_LS_EXP_W{1'b0}};
      scale_exp_min         <= {QN_LS_EXP_W{1'b0}};
      scale_exp_max         <= {QN_LS_EXP_W{1'b0}};
      growth_interval       <= {QN_LS_CLEAN_W{1'b0}};
      grad_norm             <= {QN_FP32_W{1'b0}};
      clip_factor           <= {QN_FP32_W{1'b0}};
      cmd_tag               <= {QN_TAG_W{1'b0}};
      ring_index            <= {QN_RING_IDX_W{1'b0}};
      skip_request          <= 1'b0;
      settle_count          <= {SETTLE_W{1'b0}};
      table_addr            <= {QN_SPAD_AW{1'b0}};
      table_last_entry      <= {QN_F_COMMIT_CNT_W{1'b0}};
      check_start           <= 1'b0;
      pass_one_start        <= 1'b0;
      pass_two_start        <= 1'b0;
      norm_start            <= 1'b0;
      upd_cmd_done          <= 1'b0;
      upd_cmd_tag           <= {QN_TAG_W{1'b0}};
      upd_regs_exp_taken    <= 1'b0;
      upd_regs_step_skipped <= 1'b0;
    end else begin
      check_start           <= 1'b0;
      pass_one_start        <= 1'b0;
      pass_two_start        <= 1'b0;
      norm_start            <= 1'b0;
      upd_cmd_done          <= 1'b0;
      upd_regs_exp_taken    <= 1'b0;
      upd_regs_step_skipped <= 1'b0;

      // screening and faults
      if (screening && screened_any) begin
        nonfinite_count <= nonfinite_sum[QN_NONFINITE_W] ? {QN_NONFINITE_W{1'b1}} :
                                                       nonfinite_sum[QN_NONFINITE_W-1:0];
        if (screened_nonfinite != {SCREENED_W{1'b0}}) begin
          flag_nonfinite <= 1'b1;
        end
      end
      if (screening && screen_overflow_q) begin
        flag_overflow <= 1'b1;
      end
      if (fault_in_step) begin
        flag_fault <= 1'b1;
        if (!first_cause_seen) begin
          first_cause_seen <= 1'b1;
          capture_cause    <= 1'b1;
        end
      end
      if (capture_cause) begin
        capture_cause <= 1'b0;
        first_cause   <= regs_upd_err_cause;
      end

      // first flag of the step
      if (step_faulted && !skip_reported) begin
        skip_reported         <= 1'b1;
        upd_regs_step_skipped <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (cmd_upd_valid) begin
            cmd_tag          <= cmd_upd_tag;
            ring_index       <= cmd_upd_index;
            skip_request     <= cmd_upd_skip;
            table_addr       <= cmd_upd_cmd[QN_F_COMMIT_TAB_LSB+:QN_SPAD_AW];
            table_last_entry <= cmd_upd_cmd[QN_F_COMMIT_CNT_LSB+:QN_F_COMMIT_CNT_W];
            settle_count     <= SETTLE_CYCLES;
            state            <= (opcode == QN_OP_STEP_BEGIN) ? ST_BEGIN : ST_COMMIT;
          end
        end

        // screening reports of the last writes before the barrier are still in flight
        ST_BEGIN:
        if (settle_count != {SETTLE_W{1'b0}}) begin
          settle_count <= settle_count - SETTLE_ONE;
        end else begin
          in_step            <= 1'b1;
          decided            <= 1'b0;
          skip_reported      <= 1'b0;
          flag_nonfinite     <= 1'b0;
          flag_overflow      <= 1'b0;
          flag_fault         <= 1'b0;
          flag_pending       <= pending;
          flag_table         <= 1'b0;
          flag_grad_read     <= 1'b0;
          nonfinite_count    <= {QN_NONFINITE_W{1'b0}};
          first_cause        <= {QN_CAUSE_W{1'b0}};
          first_cause_seen   <= 1'b0;
          capture_cause      <= 1'b0;
          step_exp           <= regs_upd_exp_held ? written_exp : scale_exp;
          upd_regs_exp_taken <= regs_upd_exp_held;
          scale_exp_min      <= regs_upd_exp_min;
          scale_exp_max      <= regs_upd_exp_max;
          growth_interval    <= regs_upd_interval;
          grad_norm          <= {QN_FP32_W{1'b0}};
          upd_cmd_done       <= 1'b1;
          upd_cmd_tag        <= cmd_tag;
          state              <= ST_IDLE;
        end

        ST_COMMIT:
        if (settle_count != {SETTLE_W{1'b0}}) begin
          settle_count <= settle_count - SETTLE_ONE;
          committing   <= 1'b1;
        end else begin
          committing <= 1'b1;
          if (skip_request) begin
            flag_fault <= 1'b1;
          end
          if (skip_request || any_flag) begin
            decided <= 1'b1;
            state   <= ST_SKIP;
          end else begin
            check_start <= 1'b1;
            state       <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          if (check_done) begin
            if (table_bad) begin
              flag_table <= 1'b1;
              decided    <= 1'b1;
              if (!first_cause_seen) begin
                first_cause_seen <= 1'b1;
                first_cause      <= QN_CAUSE_COMMIT_TABLE;
              end
              state <= ST_SKIP;
            end else begin
              pass_one_start <= 1'b1;
              state          <= ST_PASS_ONE;
            end
          end
        end

        // the one decision of the step
        ST_PASS_ONE: begin
          if (pass_one_done) begin
            decided <= 1'b1;
            if (gradient_bad) begin
              flag_grad_read <= 1'b1;
              state          <= ST_SKIP;
            end else begin
              norm_start <= 1'b1;
              state      <= ST_NORM;
            end
          end
        end

        ST_NORM: begin
          if (norm_done) begin
            grad_norm   <= norm_value;
            clip_factor <= norm_clip;
            if (any_flag) begin
              state <= ST_SCALE_DOWN;
            end else begin
              pass_two_start <= 1'b1;
              state          <= ST_PASS_TWO;
            end
          end
        end

        ST_PASS_TWO: begin
          if (pass_two_done) begin
            state <= ST_SCALE_UP;
          end
        end

        ST_SKIP: begin
          grad_norm <= {QN_FP32_W{1'b0}};
          state <= ST_SCALE_DOWN;
        end

        ST_SCALE_DOWN: begin
          state <= ST_RECORD;
        end

        ST_SCALE_UP: begin
          state <= ST_RECORD;
        end

        ST_RECORD: begin
          state <= ST_RECORD_WAIT;
        end

        ST_RECORD_WAIT: begin
          if (dma_upd_rec_done) begin
            state <= ST_PUBLISH;
          end
        end

        ST_PUBLISH: begin
          upd_cmd_done <= 1'b1;
          upd_cmd_tag  <= cmd_tag;
          in_step      <= 1'b0;
          committing   <= 1'b0;
          decided      <= 1'b0;
          state        <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
