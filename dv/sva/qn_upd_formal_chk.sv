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
    input logic         dma_upd_rec_done,
    input logic [  1:0] dma_upd_rec_err,
    input logic         upd_wb_valid,
    input logic         upd_regs_pending,
    input logic         upd_regs_step_skipped,
    input logic [ 31:0] upd_regs_h_flags,
    input logic [  3:0] state,
    input logic         decided,
    input logic         committing,
    input logic         in_step,
    input logic         skip_reported,
    input logic         any_flag
);

  localparam logic [7:0] OP_STEP_BEGIN = 8'h30;
  localparam logic [3:0] ST_PASS_TWO = 4'd6;
  localparam logic [3:0] BEGIN_BOUND = 4'd8;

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
    end
  end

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
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_upd qn_upd_formal_chk u_formal_chk (.*);
