// Simulation copy of the qn_upd commit gate proof
module qn_upd_formal_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         unit_rst_n,
    input logic         cmd_upd_valid,
    input logic         upd_cmd_ready,
    input logic [127:0] cmd_upd_cmd,
    input logic         cmd_upd_skip,
    input logic [  2:0] cmd_upd_tag,
    input logic         upd_cmd_done,
    input logic [  2:0] upd_cmd_tag,
    input logic         cmd_upd_fault,
    input logic         cmd_upd_set_pending,
    input logic         regs_upd_pend_clear,
    input logic [  5:0] wb_upd_scr_nonfinite,
    input logic         wb_upd_scr_overflow,
    input logic [  4:0] dma_upd_scr_nonfinite,
    input logic         upd_dma_rec_valid,
    input logic         dma_upd_rec_ready,
    input logic         dma_upd_rec_done,
    input logic [  1:0] dma_upd_rec_err,
    input logic         upd_spad_rd_req,
    input logic         spad_upd_rd_valid,
    input logic         upd_wb_valid,
    input logic         wb_upd_ready,
    input logic         wb_upd_written,
    input logic         upd_regs_pending,
    input logic         upd_regs_step_skipped,
    input logic [ 31:0] upd_regs_h_flags,
    input logic [  3:0] state,
    input logic         decided,
    input logic         committing,
    input logic         in_step,
    input logic         skip_reported,
    input logic         any_flag,
    input logic         skip_request,
    input logic         flag_fault,
    input logic [  2:0] unit_tag,
    input logic         check_start,
    input logic         check_done,
    input logic         one_start,
    input logic         one_done,
    input logic         two_start,
    input logic         two_done,
    input logic [  4:0] norm_state,

    // walker and pipeline of qn_upd_pass
    input logic [  2:0] walk_state,
    input logic [  1:0] walk_mode,
    input logic [  1:0] read_kind,
    input logic [  7:0] kind_pipe,
    input logic [  3:0] kind_valid_pipe,
    input logic [  3:0] reserved,
    input logic [  3:0] land_count,
    input logic [  3:0] out_count,
    input logic         word_loaded,
    input logic         have_grad,
    input logic         e0_valid,
    input logic [  8:0] update_valid,
    input logic         copy_push,
    input logic [  4:0] writes_open
);

  localparam logic [7:0] OP_STEP_BEGIN = 8'h30;
  localparam logic [3:0] ST_IDLE = 4'd0;
  localparam logic [3:0] ST_BEGIN = 4'd1;
  localparam logic [3:0] ST_COMMIT = 4'd2;
  localparam logic [3:0] ST_CHECK = 4'd3;
  localparam logic [3:0] ST_PASS_ONE = 4'd4;
  localparam logic [3:0] ST_NORM = 4'd5;
  localparam logic [3:0] ST_PASS_TWO = 4'd6;
  localparam logic [3:0] ST_SKIP = 4'd7;
  localparam logic [3:0] ST_SCALE_DOWN = 4'd8;
  localparam logic [3:0] ST_SCALE_UP = 4'd9;
  localparam logic [3:0] ST_RECORD = 4'd10;
  localparam logic [3:0] ST_RECORD_WAIT = 4'd11;
  localparam logic [3:0] ST_PUBLISH = 4'd12;
  localparam logic [2:0] WK_IDLE = 3'd0;
  localparam logic [2:0] WK_ENTRY_WAIT = 3'd2;
  localparam logic [2:0] WK_SCALE = 3'd4;
  localparam logic [2:0] WK_STREAM = 3'd5;
  localparam logic [2:0] WK_SETTLE = 3'd6;
  localparam logic [1:0] MODE_CHECK = 2'd0;
  localparam logic [1:0] MODE_ONE = 2'd1;
  localparam logic [1:0] MODE_TWO = 2'd2;
  localparam logic [1:0] KIND_ENTRY = 2'd0;
  localparam logic [3:0] BEGIN_BOUND = 4'd8;
  localparam logic [3:0] LAND_DEPTH = 4'd4;
  localparam int COMMIT_CYCLES = 5;
  localparam int SCALE_CYCLES = 12;
  localparam logic [7:0] NORM_STEP_CYCLES = 8'd7;

  // queue and step as seen from the ports
  logic       cmd_open;
  logic       cmd_commit;
  logic       cmd_skip;
  logic [2:0] cmd_tag;
  logic       step_open;
  logic       step_bad;
  logic       pending;
  logic       fault_late;
  logic       set_pending_late;
  logic       pend_clear_late;
  logic       screen_late;
  logic       decided_seen;
  logic       any_flag_seen;
  logic [1:0] skipped_count;
  logic [3:0] begin_age;
  logic       record_open;
  logic [4:0] wb_open;
  logic [4:0] norm_seen;
  logic [7:0] norm_age;

  wire accept = cmd_upd_valid && upd_cmd_ready;
  wire commit_done = upd_cmd_done && cmd_open && cmd_commit;
  wire begin_done = upd_cmd_done && cmd_open && !cmd_commit;
  wire step_window = step_open && !decided && !commit_done;
  wire screen_bad = (wb_upd_scr_nonfinite != 6'd0) || wb_upd_scr_overflow ||
                    (dma_upd_scr_nonfinite != 5'd0);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the unit resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_open      <= 1'b0;
      step_open     <= 1'b0;
      step_bad      <= 1'b0;
      pending       <= 1'b0;
      fault_late    <= 1'b0;
      set_pending_late <= 1'b0;
      pend_clear_late  <= 1'b0;
      screen_late      <= 1'b0;
      decided_seen  <= 1'b0;
      any_flag_seen <= 1'b0;
      skipped_count <= 2'd0;
      begin_age     <= 4'd0;
      record_open   <= 1'b0;
      wb_open       <= 5'd0;
      norm_seen     <= 5'd0;
      norm_age      <= 8'd0;
    end else if (!unit_rst_n) begin
      // a soft reset abandons the step and the queue, the pending flag is kept
      cmd_open      <= 1'b0;
      step_open     <= 1'b0;
      step_bad      <= 1'b0;
      fault_late    <= 1'b0;
      screen_late   <= 1'b0;
      decided_seen  <= 1'b0;
      any_flag_seen <= 1'b0;
      skipped_count <= 2'd0;
      begin_age     <= 4'd0;
      record_open   <= 1'b0;
      wb_open       <= 5'd0;
      norm_seen     <= 5'd0;
      norm_age      <= 8'd0;
      pending       <= (pending && !pend_clear_late) || set_pending_late;
      set_pending_late <= cmd_upd_set_pending;
      pend_clear_late  <= regs_upd_pend_clear;
    end else begin
      if (accept) begin
        cmd_open   <= 1'b1;
        cmd_commit <= (cmd_upd_cmd[7:0] != OP_STEP_BEGIN);
        cmd_skip   <= cmd_upd_skip;
        cmd_tag    <= cmd_upd_tag;
      end else if (upd_cmd_done) begin
        cmd_open <= 1'b0;
      end

      pending <= (pending && !pend_clear_late) || (fault_late && !step_window) ||
                 set_pending_late || (dma_upd_rec_done && dma_upd_rec_err != 2'b00);

      if (begin_done) begin
        step_open <= 1'b1;
        step_bad  <= pending;
      end else if (step_window && (fault_late || screen_late)) begin
        step_bad <= 1'b1;
      end
      if (commit_done) step_open <= 1'b0;

      // the unit registers faults, flag writes and screening reports before using them
      fault_late       <= cmd_upd_fault;
      set_pending_late <= cmd_upd_set_pending;
      pend_clear_late  <= regs_upd_pend_clear;
      screen_late      <= screen_bad;
      decided_seen  <= decided;
      any_flag_seen <= any_flag;

      if (accept && cmd_upd_cmd[7:0] == OP_STEP_BEGIN) skipped_count <= 2'd0;
      else if (upd_regs_step_skipped && skipped_count != 2'd3) skipped_count <= skipped_count + 2'd1;

      begin_age <= (cmd_open && !cmd_commit && !begin_done && begin_age != 4'd15) ?
                   begin_age + 4'd1 : 4'd0;

      norm_seen <= norm_state;
      norm_age  <= (norm_state == 5'd0 || norm_state != norm_seen) ? 8'd0 :
                   (norm_age != 8'd255) ? norm_age + 8'd1 : norm_age;

      if (upd_dma_rec_valid && dma_upd_rec_ready) record_open <= 1'b1;
      else if (dma_upd_rec_done) record_open <= 1'b0;
      wb_open <= wb_open + {4'd0, upd_wb_valid && wb_upd_ready} - {4'd0, wb_upd_written};
    end
  end

  // unit and walker state
  wire idle = (state == ST_IDLE);
  wire in_begin = (state == ST_BEGIN);
  wire in_check = (state == ST_CHECK);
  wire in_pass_one = (state == ST_PASS_ONE);
  wire in_norm = (state == ST_NORM);
  wire in_pass_two = (state == ST_PASS_TWO);
  wire before_command = idle || in_begin;
  wire before_commit = before_command || (state == ST_COMMIT);
  wire before_decision = before_commit || in_check || in_pass_one;
  wire walk_idle = (walk_state == WK_IDLE);
  wire streaming = (walk_state == WK_STREAM) || (walk_state == WK_SETTLE);
  wire mode_check = (walk_mode == MODE_CHECK);
  wire mode_one = (walk_mode == MODE_ONE);
  wire mode_two = (walk_mode == MODE_TWO);
  wire request_word = upd_spad_rd_req && (read_kind != KIND_ENTRY);
  wire request_entry = upd_spad_rd_req && !request_word;

  logic [2:0] reads_landing;
  logic [2:0] entry_reads;
  always_comb begin
    reads_landing = 3'd0;
    entry_reads   = 3'd0;
    for (int i = 0; i < 4; i++) begin
      if (kind_valid_pipe[i]) begin
        if (kind_pipe[2*i+:2] == KIND_ENTRY) entry_reads = entry_reads + 3'd1;
        else reads_landing = reads_landing + 3'd1;
      end
    end
  end

  wire stream_quiet = (land_count == 4'd0) && (reserved == 4'd0) && !word_loaded && !have_grad &&
                      !e0_valid;
  wire pipe_quiet = (update_valid == 9'd0) && !copy_push && (out_count == 4'd0) && !upd_wb_valid &&
                    (writes_open == 5'd0);

  // gate
  a_gate_pass_two :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      upd_wb_valid |-> state == ST_PASS_TWO && decided && !any_flag && committing)
  else $error("qn_upd: writeback word outside pass 2 of a clean step");

  a_gate_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) upd_wb_valid |-> !step_bad && !cmd_skip)
  else $error("qn_upd: writeback word in a step with a fault, screening flag or skip");

  a_flags_follow :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) step_open && step_bad |-> any_flag);

  a_decided_in_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      decided |-> cmd_open && cmd_commit && !cmd_upd_valid);

  a_commit_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      committing |-> cmd_open && cmd_commit && !cmd_upd_valid && in_step);

  a_step_state :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) in_step == (step_open != upd_cmd_done));

  // pending flag
  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) upd_regs_pending == pending)
  else $error("qn_upd: pending-fault flag differs from the fault history");

  // STEP_SKIPPED once per skipped step
  a_skipped_once :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) skipped_count <= 2'd1);

  a_skipped_in_step :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) upd_regs_step_skipped |-> step_open);

  a_skipped_count :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      step_open |-> {1'b0, skip_reported} == skipped_count + {1'b0, upd_regs_step_skipped});

  a_skipped_flags :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      step_open && decided_seen |-> skip_reported == any_flag);

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      commit_done |-> upd_regs_h_flags[0] == any_flag_seen &&
      (!(step_bad || cmd_skip) || upd_regs_h_flags[0]));

  // completions
  a_done_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      upd_cmd_done |-> cmd_open && !cmd_upd_valid && upd_cmd_tag == cmd_tag);

  a_begin_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) begin_age <= BEGIN_BOUND);

  a_clean_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      decided && !any_flag |-> !step_bad && !cmd_skip);

  // command in flight
  a_cmd_state :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      cmd_open && !cmd_upd_valid |-> unit_tag == cmd_tag &&
      (cmd_commit ? !in_begin && (!idle || upd_cmd_done) : in_begin || (idle && upd_cmd_done)));

  a_cmd_skip :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      cmd_open && cmd_commit && !cmd_upd_valid |-> skip_request == cmd_skip);

  a_cmd_step :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      cmd_open |-> step_open == cmd_commit);

  a_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) upd_cmd_done |-> idle);

  a_skip_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      !before_commit && skip_request |-> flag_fault);

  a_reported_flag :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      in_step && skip_reported |-> any_flag);

  a_record_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      record_open || upd_dma_rec_valid |-> state == ST_RECORD_WAIT);

  // unit state around the decision
  a_pass_two_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      in_pass_two |-> decided && !any_flag && committing);

  a_norm_decided :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      in_norm |-> decided && committing);

  a_decided_late :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      decided |-> committing && !before_decision);

  a_committing_state :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      committing != before_commit || state == ST_COMMIT);

  // walker busy only in the unit state of its pass
  a_walk_state :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      !walk_idle |-> (mode_check && in_check) || (mode_one && in_pass_one) ||
      (mode_two && in_pass_two));

  a_check_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      check_start || check_done |-> in_check && walk_idle);

  a_one_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      one_start || one_done |-> in_pass_one && walk_idle);

  a_two_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      two_start || two_done |-> in_pass_two && walk_idle);

  a_walk_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      (walk_state != WK_SCALE || mode_two) && (!streaming || !mode_check));

  // pass 2 pipeline empty outside a pass 2 walk
  a_pipe_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) walk_idle |-> pipe_quiet)
  else $error("qn_upd: pass 2 pipeline holds a word while the walker is idle");

  a_pipe_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) !pipe_quiet |-> mode_two);

  // reads in flight and the landing FIFO
  a_entry_read :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      entry_reads + {2'd0, request_entry} == {2'd0, walk_state == WK_ENTRY_WAIT});

  a_stream_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      !streaming |-> stream_quiet && !request_word && reads_landing == 3'd0);

  a_read_return :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      spad_upd_rd_valid == kind_valid_pipe[3]);

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      reserved == {3'd0, request_word} + {1'b0, reads_landing} + land_count &&
      reserved <= LAND_DEPTH)
  else $error("qn_upd: landing FIFO reservation differs from the reads in flight");

  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) writes_open == wb_open);

  // progress of the fixed COMMIT steps
  a_commit_time :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      $changed(state) && state == ST_COMMIT |-> state == ST_COMMIT [* COMMIT_CYCLES] ##1
      state != ST_COMMIT);

  a_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      state inside {ST_SKIP, ST_SCALE_DOWN, ST_SCALE_UP, ST_RECORD, ST_PUBLISH} |=>
      $changed(state));

  a_scale_time :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      $changed(walk_state) && walk_state == WK_SCALE |-> walk_state == WK_SCALE [* SCALE_CYCLES] ##1
      walk_state != WK_SCALE);

  a_norm_step :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n) norm_age < NORM_STEP_CYCLES)
  else $error("qn_upd: norm step longer than %0d cycles", NORM_STEP_CYCLES);

  a_pass_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !unit_rst_n)
      (in_check || in_pass_one || in_pass_two) && walk_idle |->
      check_start || check_done || one_start || one_done || two_start || two_done);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_upd qn_upd_formal_chk u_formal_chk (
    .*,
    .unit_tag       (cmd_tag),
    .one_start      (pass_one_start),
    .one_done       (pass_one_done),
    .two_start      (pass_two_start),
    .two_done       (pass_two_done),
    .norm_state     (u_norm.state),
    .walk_state     (u_pass.walk_state),
    .walk_mode      (u_pass.mode),
    .read_kind      (u_pass.read_kind),
    .kind_pipe      ({u_pass.read_kind_pipe[3], u_pass.read_kind_pipe[2], u_pass.read_kind_pipe[1],
                      u_pass.read_kind_pipe[0]}),
    .kind_valid_pipe({u_pass.read_valid_pipe[3], u_pass.read_valid_pipe[2],
                      u_pass.read_valid_pipe[1], u_pass.read_valid_pipe[0]}),
    .reserved       ({1'b0, u_pass.landing_reserved}),
    .land_count     ({1'b0, u_pass.landing_count}),
    .out_count      ({1'b0, u_pass.u_pass_two.queue_count}),
    .word_loaded    (u_pass.word_loaded),
    .have_grad      (u_pass.grad_waiting),
    .e0_valid       (u_pass.valid_s0),
    .update_valid   (u_pass.u_pass_two.valid_delay),
    .copy_push      (u_pass.u_pass_two.copy_push),
    .writes_open    (u_pass.u_pass_two.writes_open)
);
