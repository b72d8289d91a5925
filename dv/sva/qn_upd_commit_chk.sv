// Bound checker for the length of a COMMIT of qn_upd
module qn_upd_commit_chk (
    input logic         clk,
    input logic         unit_rst_n,
    input logic         cmd_upd_valid,
    input logic         upd_cmd_ready,
    input logic [127:0] cmd_upd_cmd,
    input logic         upd_dma_rec_valid,
    input logic [  2:0] walk_state,
    input logic [  1:0] walk_mode,
    input logic [ 13:0] entry_words,

    // environment of the proved bound
    input logic         cmd_upd_skip,
    input logic         cmd_upd_fault,
    input logic         cmd_upd_set_pending,
    input logic         regs_upd_pend_clear,
    input logic [  1:0] wb_upd_scr_words,
    input logic         wb_upd_scr_overflow,
    input logic         dma_upd_scr_word,
    input logic         any_flag,
    input logic         upd_spad_rd_req,
    input logic         spad_upd_rd_gnt,
    input logic         upd_wb_valid,
    input logic         wb_upd_ready,
    input logic         wb_upd_written,
    input logic [  4:0] writes_open
);

  `include "qn_isa.vh"

  // The top bounds none of the port stalls, so the budget is a choice. It is at least twice what
  // the COMMIT tests at N = 4 take (about 150 cycles, 70 per table entry and 17 per gradient word).
  // QN_COMMIT_CHK_TIGHT replaces it by a flat budget, to show that the check fires.
`ifdef QN_COMMIT_CHK_TIGHT
  localparam int unsigned BASE_CYCLES = `QN_COMMIT_CHK_TIGHT;
  localparam int unsigned ENTRY_CYCLES = 0;
  localparam int unsigned WORD_CYCLES = 0;
`else
  localparam int unsigned BASE_CYCLES = 512;
  localparam int unsigned ENTRY_CYCLES = 256;
  localparam int unsigned WORD_CYCLES = 48;
`endif

  // Bounds proved by dv/formal/qn_upd_bound.sby for tables of one and two entries of 16 elements,
  // with no port held off for more than STALL cycles in a row.
`ifdef QN_COMMIT_CHK_PROVED_TIGHT
  localparam int unsigned PROVED_ONE = `QN_COMMIT_CHK_PROVED_TIGHT;
  localparam int unsigned PROVED_TWO = `QN_COMMIT_CHK_PROVED_TIGHT;
`else
  localparam int unsigned PROVED_ONE = 330;
  localparam int unsigned PROVED_TWO = 457;
`endif
  localparam logic [1:0] STALL = 2'd2;
  localparam logic [13:0] PROVED_WORDS = 14'd2;

  localparam logic [2:0] WALK_ENTRY_USE = 3'd3;
  localparam logic [1:0] MODE_CHECK = 2'd0;

  wire commit_taken = cmd_upd_valid && upd_cmd_ready &&
                      cmd_upd_cmd[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_COMMIT;
  wire entry_checked = (walk_state == WALK_ENTRY_USE) && (walk_mode == MODE_CHECK);

  // elapsed cycles and the budget of the entries checked so far
  logic        commit_open;
  logic [31:0] elapsed;
  logic [31:0] budget;

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      commit_open <= 1'b0;
      elapsed     <= '0;
      budget      <= '0;
    end else if (commit_taken) begin
      commit_open <= 1'b1;
      elapsed     <= 32'd1;
      budget      <= BASE_CYCLES;
    end else if (commit_open) begin
      if (upd_dma_rec_valid) commit_open <= 1'b0;
      elapsed <= elapsed + 32'd1;
      if (entry_checked) budget <= budget + ENTRY_CYCLES + WORD_CYCLES * 32'(entry_words);
    end
  end

  // The proved bound applies while the COMMIT stays inside the environment of the proof: no skip
  // bit, flag or flag source, entries of 16 elements, and every port stall at most STALL cycles.
  logic       proved_open;
  logic       proved_table_two;
  logic [1:0] grant_wait;
  logic [1:0] ready_wait;
  logic [1:0] written_wait;

  wire [7:0] last_entry = cmd_upd_cmd[QN_F_COMMIT_CNT_LSB+:QN_F_COMMIT_CNT_W];
  wire flag_source = cmd_upd_fault || cmd_upd_set_pending || regs_upd_pend_clear ||
                     (wb_upd_scr_words != 2'd0) || wb_upd_scr_overflow || dma_upd_scr_word;
  wire grant_late = upd_spad_rd_req && !spad_upd_rd_gnt && (grant_wait == STALL);
  wire ready_late = upd_wb_valid && !wb_upd_ready && (ready_wait == STALL);
  wire written_late = (writes_open != 5'd0) && !wb_upd_written && (written_wait == STALL);
  wire outside = flag_source || grant_late || ready_late || written_late ||
                 (entry_checked && entry_words != PROVED_WORDS);

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      proved_open      <= 1'b0;
      proved_table_two <= 1'b0;
      grant_wait       <= '0;
      ready_wait       <= '0;
      written_wait     <= '0;
    end else begin
      grant_wait   <= (upd_spad_rd_req && !spad_upd_rd_gnt && grant_wait != 2'd3) ?
                      grant_wait + 2'd1 : 2'd0;
      ready_wait   <= (upd_wb_valid && !wb_upd_ready && ready_wait != 2'd3) ?
                      ready_wait + 2'd1 : 2'd0;
      written_wait <= (writes_open != 5'd0 && !wb_upd_written && written_wait != 2'd3) ?
                      written_wait + 2'd1 : 2'd0;
      if (commit_taken) begin
        proved_open      <= !cmd_upd_skip && !any_flag && (last_entry <= 8'd1);
        proved_table_two <= (last_entry == 8'd1);
      end else if (upd_dma_rec_valid || outside) begin
        proved_open <= 1'b0;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_commit_proved :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
                   proved_open |-> elapsed <= (proved_table_two ? PROVED_TWO : PROVED_ONE))
  else $error("qn_upd: COMMIT took %0d cycles without its health record, proved bound %0d",
              elapsed, proved_table_two ? PROVED_TWO : PROVED_ONE);

  a_commit_bound :
  assert property (@(posedge clk) disable iff (!unit_rst_n) commit_open |-> elapsed <= budget)
  else $error("qn_upd: COMMIT took %0d cycles without its health record, budget %0d", elapsed,
              budget);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_upd qn_upd_commit_chk u_commit_chk (
    .*,
    .walk_state (u_pass.walk_state),
    .walk_mode  (u_pass.mode),
    .entry_words(u_pass.entry_grad_words),
    .writes_open(u_pass.u_pass_two.writes_open)
);
