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
    input logic [ 13:0] entry_words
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

  // verilator lint_off SYNCASYNCNET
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
    .entry_words(u_pass.entry_grad_words)
);
