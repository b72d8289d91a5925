// Update and health unit: step barriers, sticky health flags, loss-scale control and COMMIT.
// STEP_BEGIN clears the step's flags and latches the loss-scale state. Screening reports and faults
// set sticky flags, and the first flag of a step raises STEP_SKIPPED. COMMIT checks the table, runs
// pass 1, takes its one decision, then either writes the masters in pass 2 or skips, updates e and
// the clean counter, writes the health record through the DMA and publishes it in one cycle.
module qn_upd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         unit_rst_n,

    // command queue
    input  wire         cmd_upd_valid,
    output wire         upd_cmd_ready,
    // whole commands travel on the queue, and COMMIT uses two of their fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] cmd_upd_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  2:0] cmd_upd_tag,
    input  wire         cmd_upd_skip,
    input  wire [ 15:0] cmd_upd_index,
    output reg          upd_cmd_done,
    output reg  [  2:0] upd_cmd_tag,
    input  wire         cmd_upd_fault,
    input  wire         cmd_upd_set_pending,

    // screening
    input  wire [  1:0] wb_upd_scr_words,
    input  wire [  5:0] wb_upd_scr_nonfinite,
    input  wire         wb_upd_scr_overflow,
    input  wire         dma_upd_scr_word,
    input  wire [  4:0] dma_upd_scr_nonfinite,
    output wire [  7:0] upd_wb_ls_exp,
    output wire [  7:0] upd_vec_ls_exp,

    // registers
    input  wire         regs_upd_exp_held,
    input  wire [  7:0] regs_upd_exp_value,
    input  wire [  7:0] regs_upd_exp_min,
    input  wire [  7:0] regs_upd_exp_max,
    input  wire [ 15:0] regs_upd_interval,
    input  wire [ 31:0] regs_upd_clip,
    input  wire [ 39:5] regs_upd_rec_base,
    input  wire [  3:0] regs_upd_rec_log2,
    input  wire         regs_upd_pend_clear,
    input  wire [  7:0] regs_upd_err_cause,
    output reg          upd_regs_exp_taken,
    output wire [  7:0] upd_regs_exp,
    output wire [ 15:0] upd_regs_clean,
    output wire [ 31:0] upd_regs_step,
    output wire         upd_regs_pending,
    output wire         upd_regs_in_step,
    output wire         upd_regs_step_faulted,
    output wire         upd_regs_committing,
    output reg          upd_regs_step_skipped,
    output reg          upd_regs_step_done,
    output reg  [ 31:0] upd_regs_h_step,
    output reg  [ 31:0] upd_regs_h_norm,
    output reg  [ 31:0] upd_regs_h_nonfinite,
    output reg  [ 31:0] upd_regs_h_flags,
    output reg          upd_regs_err_valid,
    output reg  [ 15:0] upd_regs_err_index,
    output reg  [  7:0] upd_regs_err_cause,

    // scratchpad read port
    output wire         upd_spad_rd_req,
    output wire [ 12:0] upd_spad_rd_addr,
    input  wire         spad_upd_rd_gnt,
    input  wire         spad_upd_rd_valid,
    input  wire [255:0] spad_upd_rd_data,

    // writeback words
    output wire         upd_wb_valid,
    input  wire         wb_upd_ready,
    output wire [ 12:0] upd_wb_addr,
    output wire [255:0] upd_wb_data,
    output wire [  1:0] upd_wb_fmt,
    input  wire         wb_upd_written,

    // health record
    output reg          upd_dma_rec_valid,
    input  wire         dma_upd_rec_ready,
    output reg  [ 39:0] upd_dma_rec_addr,
    output reg  [255:0] upd_dma_rec_data,
    input  wire         dma_upd_rec_done,
    input  wire [  1:0] dma_upd_rec_err,

    output wire         upd_idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"

  localparam signed [7:0] EXP_FLOOR = -8'sd126;
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_BEGIN = 4'd1;
  localparam [3:0] ST_COMMIT = 4'd2;
  localparam [3:0] ST_CHECK = 4'd3;
  localparam [3:0] ST_PASS_ONE = 4'd4;
  localparam [3:0] ST_NORM = 4'd5;
  localparam [3:0] ST_PASS_TWO = 4'd6;
  localparam [3:0] ST_SKIP = 4'd7;
  localparam [3:0] ST_SCALE_DOWN = 4'd8;
  localparam [3:0] ST_SCALE_UP = 4'd9;
  localparam [3:0] ST_RECORD = 4'd10;
  localparam [3:0] ST_RECORD_WAIT = 4'd11;
  localparam [3:0] ST_PUBLISH = 4'd12;

  // persistent state, kept over a soft reset
  reg         [ 7:0] ls_exp;
  reg         [15:0] clean_count;
  reg         [31:0] step_count;
  reg                pending;

  // step state
  reg         [ 3:0] state;
  reg                in_step;
  reg                committing;
  reg                decided;
  reg                skip_reported;
  reg                flag_nonfinite;
  reg                flag_overflow;
  reg                flag_fault;
  reg                flag_pending;
  reg                flag_table;
  reg                flag_grad_read;
  reg         [31:0] nonfinite_count;
  reg         [ 7:0] first_cause;
  reg                first_cause_seen;
  reg                capture_cause;
  reg         [ 7:0] step_exp;
  reg         [ 7:0] exp_min;
  reg         [ 7:0] exp_max;
  reg         [15:0] interval;
  reg         [31:0] norm;
  reg         [31:0] clip;
  reg         [ 2:0] tag;
  reg         [15:0] ring_index;
  reg                skip_request;
  reg         [ 2:0] settle;
  reg         [12:0] table_addr;
  reg         [ 7:0] table_last;

  reg                check_start;
  reg                one_start;
  reg                two_start;
  reg                norm_start;
  wire               check_done;
  wire               check_bad;
  wire               one_done;
  wire               one_bad;
  wire               two_done;
  wire        [31:0] partial0;
  wire        [31:0] partial1;
  wire        [31:0] partial2;
  wire        [31:0] partial3;
  wire               norm_done;
  wire        [31:0] norm_value;
  wire        [31:0] norm_clip;

  // screening reports and faults are registered first, because they arrive late from the ports
  reg         [ 1:0] scr_words_q;
  reg         [ 5:0] scr_wb_nonfinite_q;
  reg                scr_overflow_q;
  reg                scr_dma_word_q;
  reg         [ 4:0] scr_dma_nonfinite_q;
  reg                fault_q;
  reg                set_pending_q;
  reg                pend_clear_q;

  wire        [ 7:0] opcode = cmd_upd_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire               any_flag = flag_nonfinite || flag_overflow || flag_fault || flag_pending ||
                                flag_table || flag_grad_read;
  wire               skip_decided = in_step && any_flag;
  wire               screening = in_step && !decided;
  wire               fault_in_step = fault_q && in_step && !decided;

  assign upd_cmd_ready         = (state == ST_IDLE);
  assign upd_idle              = (state == ST_IDLE);
  assign upd_wb_ls_exp         = ls_exp;
  assign upd_vec_ls_exp        = ls_exp;
  assign upd_regs_exp          = ls_exp;
  assign upd_regs_clean        = clean_count;
  assign upd_regs_step         = step_count;
  assign upd_regs_pending      = pending;
  assign upd_regs_in_step      = in_step;
  assign upd_regs_step_faulted = skip_decided;
  assign upd_regs_committing   = committing;

  // exponent limits
  function [7:0] exp_clamp;
    input [7:0] value;
    begin
      exp_clamp = ($signed(value) < EXP_FLOOR) ? EXP_FLOOR : value;
    end
  endfunction

  wire        [ 7:0] floor_min = exp_clamp(exp_min);
  wire        [ 7:0] written_exp = exp_clamp(regs_upd_exp_value);
  wire        [ 7:0] exp_down = ($signed(ls_exp) - 8'sd1 < $signed(floor_min)) ? floor_min :
                                ls_exp - 8'd1;
  wire        [ 7:0] exp_up = ($signed(ls_exp) >= $signed(exp_max)) ? exp_max : ls_exp + 8'd1;
  wire        [16:0] clean_next = {1'b0, clean_count} + 17'd1;
  wire               grow = (clean_next >= {1'b0, interval});

  // screening counts
  wire        [ 6:0] screened_nonfinite = {1'b0, scr_wb_nonfinite_q} +
                                          {2'b00, scr_dma_nonfinite_q};
  wire        [32:0] count_sum = {1'b0, nonfinite_count} + {26'd0, screened_nonfinite};
  wire               screened_any = (scr_words_q != 2'd0) || scr_dma_word_q;

  // record slot
  wire        [11:0] record_mask = ~(12'hFFF << regs_upd_rec_log2);
  wire        [11:0] record_slot = step_count[11:0] & record_mask;
  wire        [ 5:0] skip_causes = {
    flag_grad_read, flag_table, flag_pending, flag_fault, flag_overflow, flag_nonfinite
  };
  wire        [31:0] flags_word = {
    ls_exp, step_exp, 2'b00, skip_causes, 7'd0, any_flag
  };

  qn_upd_pass u_pass (
      .clk             (clk),
      .rst_n           (unit_rst_n),
      .pass_check_start(check_start),
      .pass_one_start  (one_start),
      .pass_two_start  (two_start),
      .pass_table_addr (table_addr),
      .pass_table_last (table_last),
      .pass_ls_exp     (ls_exp),
      .pass_clip       (clip),
      .pass_check_done (check_done),
      .pass_check_bad  (check_bad),
      .pass_one_done   (one_done),
      .pass_one_bad    (one_bad),
      .pass_partial0   (partial0),
      .pass_partial1   (partial1),
      .pass_partial2   (partial2),
      .pass_partial3   (partial3),
      .pass_two_done   (two_done),
      .upd_spad_rd_req (upd_spad_rd_req),
      .upd_spad_rd_addr(upd_spad_rd_addr),
      .spad_upd_rd_gnt (spad_upd_rd_gnt),
      .spad_upd_rd_valid(spad_upd_rd_valid),
      .spad_upd_rd_data(spad_upd_rd_data),
      .upd_wb_valid    (upd_wb_valid),
      .wb_upd_ready    (wb_upd_ready),
      .upd_wb_addr     (upd_wb_addr),
      .upd_wb_data     (upd_wb_data),
      .upd_wb_fmt      (upd_wb_fmt),
      .wb_upd_written  (wb_upd_written)
  );

  qn_upd_norm u_norm (
      .clk                (clk),
      .rst_n              (unit_rst_n),
      .norm_start         (norm_start),
      .norm_partial0      (partial0),
      .norm_partial1      (partial1),
      .norm_partial2      (partial2),
      .norm_partial3      (partial3),
      .norm_clip_threshold(regs_upd_clip),
      .norm_done          (norm_done),
      .norm_value         (norm_value),
      .norm_clip          (norm_clip)
  );

  // input registers
  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      scr_words_q         <= 2'd0;
      scr_wb_nonfinite_q  <= 6'd0;
      scr_overflow_q      <= 1'b0;
      scr_dma_word_q      <= 1'b0;
      scr_dma_nonfinite_q <= 5'd0;
    end else begin
      scr_words_q         <= wb_upd_scr_words;
      scr_wb_nonfinite_q  <= wb_upd_scr_nonfinite;
      scr_overflow_q      <= wb_upd_scr_overflow;
      scr_dma_word_q      <= dma_upd_scr_word;
      scr_dma_nonfinite_q <= dma_upd_scr_nonfinite;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q       <= 1'b0;
      set_pending_q <= 1'b0;
      pend_clear_q  <= 1'b0;
    end else begin
      fault_q       <= cmd_upd_fault;
      set_pending_q <= cmd_upd_set_pending;
      pend_clear_q  <= regs_upd_pend_clear;
    end
  end

  // persistent state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ls_exp      <= 8'd16;
      clean_count <= 16'd0;
      step_count  <= 32'd0;
      pending     <= 1'b0;
    end else begin
      if (state == ST_BEGIN && settle == 3'd0) begin
        step_count <= step_count + 32'd1;
        if (regs_upd_exp_held) begin
          ls_exp <= written_exp;
        end
      end

      if (state == ST_SCALE_DOWN) begin
        ls_exp      <= exp_down;
        clean_count <= 16'd0;
      end

      if (state == ST_SCALE_UP) begin
        if (grow) begin
          ls_exp      <= exp_up;
          clean_count <= 16'd0;
        end else begin
          clean_count <= clean_next[15:0];
        end
      end

      // a set in the cycle of a clear wins
      if (pend_clear_q) begin
        pending <= 1'b0;
      end
      if ((fault_q && !(in_step && !decided)) || set_pending_q ||
          (state == ST_RECORD_WAIT && dma_upd_rec_done && dma_upd_rec_err != 2'b00)) begin
        pending <= 1'b1;
      end
    end
  end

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
      nonfinite_count       <= 32'd0;
      first_cause           <= 8'd0;
      first_cause_seen      <= 1'b0;
      capture_cause         <= 1'b0;
      step_exp              <= 8'd0;
      exp_min               <= 8'd0;
      exp_max               <= 8'd0;
      interval              <= 16'd0;
      norm                  <= 32'd0;
      clip                  <= 32'd0;
      tag                   <= 3'd0;
      ring_index            <= 16'd0;
      skip_request          <= 1'b0;
      settle                <= 3'd0;
      table_addr            <= 13'd0;
      table_last            <= 8'd0;
      check_start           <= 1'b0;
      one_start             <= 1'b0;
      two_start             <= 1'b0;
      norm_start            <= 1'b0;
      upd_cmd_done          <= 1'b0;
      upd_cmd_tag           <= 3'd0;
      upd_regs_exp_taken    <= 1'b0;
      upd_regs_step_skipped <= 1'b0;
      upd_regs_step_done    <= 1'b0;
      upd_regs_h_step       <= 32'd0;
      upd_regs_h_norm       <= 32'd0;
      upd_regs_h_nonfinite  <= 32'd0;
      upd_regs_h_flags      <= 32'd0;
      upd_regs_err_valid    <= 1'b0;
      upd_regs_err_index    <= 16'd0;
      upd_regs_err_cause    <= 8'd0;
      upd_dma_rec_valid     <= 1'b0;
      upd_dma_rec_addr      <= 40'd0;
      upd_dma_rec_data      <= 256'd0;
    end else begin
      check_start           <= 1'b0;
      one_start             <= 1'b0;
      two_start             <= 1'b0;
      norm_start            <= 1'b0;
      upd_cmd_done          <= 1'b0;
      upd_regs_exp_taken    <= 1'b0;
      upd_regs_step_skipped <= 1'b0;
      upd_regs_step_done    <= 1'b0;
      upd_regs_err_valid    <= 1'b0;

      // screening and faults
      if (screening && screened_any) begin
        nonfinite_count <= count_sum[32] ? 32'hFFFF_FFFF : count_sum[31:0];
        if (screened_nonfinite != 7'd0) begin
          flag_nonfinite <= 1'b1;
        end
      end
      if (screening && scr_overflow_q) begin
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
      if (skip_decided && !skip_reported) begin
        skip_reported         <= 1'b1;
        upd_regs_step_skipped <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (cmd_upd_valid) begin
            tag          <= cmd_upd_tag;
            ring_index   <= cmd_upd_index;
            skip_request <= cmd_upd_skip;
            table_addr   <= cmd_upd_cmd[QN_F_COMMIT_TAB_LSB+:QN_SPAD_AW];
            table_last   <= cmd_upd_cmd[QN_F_COMMIT_CNT_LSB+:QN_F_COMMIT_CNT_W];
            settle       <= SETTLE_CYCLES;
            state        <= (opcode == QN_OP_STEP_BEGIN) ? ST_BEGIN : ST_COMMIT;
          end
        end

        // screening reports of the last writes before the barrier are still in flight
        ST_BEGIN: if (settle != 3'd0) begin
          settle <= settle - 3'd1;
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
          nonfinite_count    <= 32'd0;
          first_cause        <= 8'd0;
          first_cause_seen   <= 1'b0;
          capture_cause      <= 1'b0;
          step_exp           <= regs_upd_exp_held ? written_exp : ls_exp;
          upd_regs_exp_taken <= regs_upd_exp_held;
          exp_min            <= regs_upd_exp_min;
          exp_max            <= regs_upd_exp_max;
          interval           <= regs_upd_interval;
          norm               <= 32'd0;
          upd_cmd_done       <= 1'b1;
          upd_cmd_tag        <= tag;
          state              <= ST_IDLE;
        end

        ST_COMMIT: if (settle != 3'd0) begin
          settle     <= settle - 3'd1;
          committing <= 1'b1;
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
            if (check_bad) begin
              flag_table         <= 1'b1;
              decided            <= 1'b1;
              upd_regs_err_valid <= 1'b1;
              upd_regs_err_index <= ring_index;
              upd_regs_err_cause <= QN_CAUSE_COMMIT_TABLE;
              if (!first_cause_seen) begin
                first_cause_seen <= 1'b1;
                first_cause      <= QN_CAUSE_COMMIT_TABLE;
              end
              state <= ST_SKIP;
            end else begin
              one_start <= 1'b1;
              state     <= ST_PASS_ONE;
            end
          end
        end

        // the one decision of the step
        ST_PASS_ONE: begin
          if (one_done) begin
            decided <= 1'b1;
            if (one_bad) begin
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
            norm <= norm_value;
            clip <= norm_clip;
            if (any_flag) begin
              state <= ST_SCALE_DOWN;
            end else begin
              two_start <= 1'b1;
              state     <= ST_PASS_TWO;
            end
          end
        end

        ST_PASS_TWO: begin
          if (two_done) begin
            state <= ST_SCALE_UP;
          end
        end

        ST_SKIP: begin
          norm  <= 32'd0;
          state <= ST_SCALE_DOWN;
        end

        ST_SCALE_DOWN: begin
          state <= ST_RECORD;
        end

        ST_SCALE_UP: begin
          state <= ST_RECORD;
        end

        ST_RECORD: begin
          upd_dma_rec_valid <= 1'b1;
          upd_dma_rec_addr  <= {regs_upd_rec_base[39:5] + {23'd0, record_slot}, 5'd0};
          upd_dma_rec_data  <= {96'd0, {24'd0, first_cause}, flags_word, nonfinite_count, norm,
                                step_count};
          state             <= ST_RECORD_WAIT;
        end

        ST_RECORD_WAIT: begin
          if (upd_dma_rec_valid && dma_upd_rec_ready) begin
            upd_dma_rec_valid <= 1'b0;
          end
          if (dma_upd_rec_done) begin
            if (dma_upd_rec_err != 2'b00) begin
              upd_regs_err_valid <= 1'b1;
              upd_regs_err_index <= ring_index;
              upd_regs_err_cause <= QN_CAUSE_REC_WRITE;
            end
            state <= ST_PUBLISH;
          end
        end

        ST_PUBLISH: begin
          upd_regs_step_done   <= 1'b1;
          upd_regs_h_step      <= step_count;
          upd_regs_h_norm      <= norm;
          upd_regs_h_nonfinite <= nonfinite_count;
          upd_regs_h_flags     <= flags_word;
          upd_cmd_done         <= 1'b1;
          upd_cmd_tag          <= tag;
          in_step              <= 1'b0;
          committing           <= 1'b0;
          decided              <= 1'b0;
          state                <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
