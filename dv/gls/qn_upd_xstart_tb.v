// X-start reset check of the synthesized update unit
`timescale 1ns / 1ps
module qn_upd_xstart_tb;

  `include "qn_regmap.vh"
  `include "qn_isa.vh"

  localparam integer RESET_CYCLES = 5;
  localparam integer CHECK_CYCLES = 64;
  localparam integer BEGIN_CYCLES = 16;
  localparam [2:0] BEGIN_TAG = 3'd5;
  localparam real HALF_PERIOD = 1.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg unit_rst_n = 1'b0;
  reg skip_reset;
  reg cmd_upd_valid = 1'b0;
  reg [127:0] cmd_upd_cmd = 128'd0;
  reg [2:0] cmd_upd_tag = 3'd0;

  // command queue
  wire upd_cmd_ready;
  wire upd_cmd_done;
  wire [2:0] upd_cmd_tag;

  // screening
  wire [7:0] upd_wb_ls_exp;
  wire [7:0] upd_vec_ls_exp;

  // registers
  wire upd_regs_exp_taken;
  wire [7:0] upd_regs_exp;
  wire [15:0] upd_regs_clean;
  wire [31:0] upd_regs_step;
  wire upd_regs_pending;
  wire upd_regs_in_step;
  wire upd_regs_step_faulted;
  wire upd_regs_committing;
  wire upd_regs_step_skipped;
  wire upd_regs_step_done;
  wire [31:0] upd_regs_h_step;
  wire [31:0] upd_regs_h_norm;
  wire [31:0] upd_regs_h_nonfinite;
  wire [31:0] upd_regs_h_flags;
  wire upd_regs_err_valid;
  wire [15:0] upd_regs_err_index;
  wire [7:0] upd_regs_err_cause;

  // scratchpad, writeback and health record
  wire upd_spad_rd_req;
  wire [12:0] upd_spad_rd_addr;
  wire upd_wb_valid;
  wire [12:0] upd_wb_addr;
  wire [255:0] upd_wb_data;
  wire [1:0] upd_wb_fmt;
  wire upd_dma_rec_valid;
  wire [39:0] upd_dma_rec_addr;
  wire [255:0] upd_dma_rec_data;
  wire upd_idle;

  always #(HALF_PERIOD) clk = ~clk;

  // Inputs sit at the values the register file and the other units drive out of reset.
  qn_upd u_upd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unit_rst_n           (unit_rst_n),
      .cmd_upd_valid        (cmd_upd_valid),
      .upd_cmd_ready        (upd_cmd_ready),
      .cmd_upd_cmd          (cmd_upd_cmd),
      .cmd_upd_tag          (cmd_upd_tag),
      .cmd_upd_skip         (1'b0),
      .cmd_upd_index        (16'd0),
      .upd_cmd_done         (upd_cmd_done),
      .upd_cmd_tag          (upd_cmd_tag),
      .cmd_upd_fault        (1'b0),
      .cmd_upd_set_pending  (1'b0),
      .wb_upd_scr_words     (2'd0),
      .wb_upd_scr_nonfinite (6'd0),
      .wb_upd_scr_overflow  (1'b0),
      .dma_upd_scr_word     (1'b0),
      .dma_upd_scr_nonfinite(5'd0),
      .upd_wb_ls_exp        (upd_wb_ls_exp),
      .upd_vec_ls_exp       (upd_vec_ls_exp),
      .regs_upd_exp_held    (1'b0),
      .regs_upd_exp_value   (QN_LS_EXP_RESET),
      .regs_upd_exp_min     (QN_LS_MIN_RESET),
      .regs_upd_exp_max     (QN_LS_MAX_RESET),
      .regs_upd_interval    (QN_LS_INTERVAL_RESET),
      .regs_upd_clip        (QN_CLIP_RESET),
      .regs_upd_rec_base    (35'd0),
      .regs_upd_rec_log2    (4'd0),
      .regs_upd_pend_clear  (1'b0),
      .regs_upd_err_cause   (8'd0),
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
      .upd_spad_rd_req      (upd_spad_rd_req),
      .upd_spad_rd_addr     (upd_spad_rd_addr),
      .spad_upd_rd_gnt      (1'b0),
      .spad_upd_rd_valid    (1'b0),
      .spad_upd_rd_data     (256'd0),
      .upd_wb_valid         (upd_wb_valid),
      .wb_upd_ready         (1'b0),
      .upd_wb_addr          (upd_wb_addr),
      .upd_wb_data          (upd_wb_data),
      .upd_wb_fmt           (upd_wb_fmt),
      .wb_upd_written       (1'b0),
      .upd_dma_rec_valid    (upd_dma_rec_valid),
      .dma_upd_rec_ready    (1'b0),
      .upd_dma_rec_addr     (upd_dma_rec_addr),
      .upd_dma_rec_data     (upd_dma_rec_data),
      .dma_upd_rec_done     (1'b0),
      .dma_upd_rec_err      (2'd0),
      .upd_idle             (upd_idle)
  );

  integer cycle;
  integer unknown;
  integer errors;
  reg begin_done;

  task check;
    input value;
    input [8*24-1:0] name;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        unknown = unknown + 1;
        $display("cycle %0d: %0s is not known", cycle, name);
      end
    end
  endtask

  // Control and register-visible outputs must be known. Data buses are checked only while the
  // valid that qualifies them is high.
  task check_outputs;
    begin
      check(^upd_cmd_ready, "upd_cmd_ready");
      check(^upd_cmd_done, "upd_cmd_done");
      check(^upd_wb_ls_exp, "upd_wb_ls_exp");
      check(^upd_vec_ls_exp, "upd_vec_ls_exp");
      check(^upd_regs_exp_taken, "upd_regs_exp_taken");
      check(^upd_regs_exp, "upd_regs_exp");
      check(^upd_regs_clean, "upd_regs_clean");
      check(^upd_regs_step, "upd_regs_step");
      check(^upd_regs_pending, "upd_regs_pending");
      check(^upd_regs_in_step, "upd_regs_in_step");
      check(^upd_regs_step_faulted, "upd_regs_step_faulted");
      check(^upd_regs_committing, "upd_regs_committing");
      check(^upd_regs_step_skipped, "upd_regs_step_skipped");
      check(^upd_regs_step_done, "upd_regs_step_done");
      check(^upd_regs_h_step, "upd_regs_h_step");
      check(^upd_regs_h_norm, "upd_regs_h_norm");
      check(^upd_regs_h_nonfinite, "upd_regs_h_nonfinite");
      check(^upd_regs_h_flags, "upd_regs_h_flags");
      check(^upd_regs_err_valid, "upd_regs_err_valid");
      check(^upd_spad_rd_req, "upd_spad_rd_req");
      check(^upd_wb_valid, "upd_wb_valid");
      check(^upd_dma_rec_valid, "upd_dma_rec_valid");
      check(^upd_idle, "upd_idle");

      if (upd_cmd_done === 1'b1) check(^upd_cmd_tag, "upd_cmd_tag");
      if (upd_regs_err_valid === 1'b1) begin
        check(^upd_regs_err_index, "upd_regs_err_index");
        check(^upd_regs_err_cause, "upd_regs_err_cause");
      end
      if (upd_spad_rd_req === 1'b1) check(^upd_spad_rd_addr, "upd_spad_rd_addr");
      if (upd_wb_valid === 1'b1) begin
        check(^upd_wb_addr, "upd_wb_addr");
        check(^upd_wb_data, "upd_wb_data");
        check(^upd_wb_fmt, "upd_wb_fmt");
      end
      if (upd_dma_rec_valid === 1'b1) begin
        check(^upd_dma_rec_addr, "upd_dma_rec_addr");
        check(^upd_dma_rec_data, "upd_dma_rec_data");
      end
    end
  endtask

  initial begin
    unknown = 0;
    cycle = 0;
    skip_reset = $test$plusargs("skip_reset");

    // reset
    if (skip_reset) begin
      rst_n = 1'b1;
      unit_rst_n = 1'b1;
    end
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    unit_rst_n = 1'b1;

    // every cycle after release, sampled away from the clock edge
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
    end

    // A STEP_BEGIN must come back done with its tag. This shows that the clock reaches the flops
    // and the pass above did not come from reset alone.
    errors = 0;
    begin_done = 1'b0;
    cmd_upd_cmd[QN_F_OP_LSB+:QN_F_OP_W] = QN_OP_STEP_BEGIN;
    cmd_upd_tag = BEGIN_TAG;
    cmd_upd_valid = 1'b1;
    for (cycle = CHECK_CYCLES + 1; cycle <= CHECK_CYCLES + BEGIN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      cmd_upd_valid = 1'b0;
      check_outputs;
      if (upd_cmd_done === 1'b1 && upd_cmd_tag === BEGIN_TAG) begin_done = 1'b1;
    end
    if (!begin_done) begin
      errors = errors + 1;
      $display("STEP_BEGIN with tag %0d never came back done", BEGIN_TAG);
    end
    if (upd_regs_in_step !== 1'b1) begin
      errors = errors + 1;
      $display("upd_regs_in_step is %b after STEP_BEGIN", upd_regs_in_step);
    end

    if (unknown == 0 && errors == 0) $display("PASS qn_upd x start");
    else $display("FAIL qn_upd x start: %0d unknown outputs, %0d other errors", unknown, errors);
    $finish;
  end

endmodule
