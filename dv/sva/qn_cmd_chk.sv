// Bound checker for qn_cmd
module qn_cmd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  4:0] regs_cmd_ring_log2,
    input logic         regs_cmd_tail_wr,
    input logic         flush,
    input logic         stop,
    input logic         candidate_valid,
    input logic         candidate_retire,
    input logic [ 15:0] candidate_index,
    input logic         candidate_marker,
    input logic         sb_empty,
    input logic [  1:0] push_count,
    input logic         cmd_dma_valid,
    input logic         dma_cmd_ready,
    input logic [127:0] cmd_dma_cmd,
    input logic [  2:0] cmd_dma_tag,
    input logic         cmd_dist_valid,
    input logic         dist_cmd_ready,
    input logic [127:0] cmd_dist_cmd,
    input logic [  2:0] cmd_dist_tag,
    input logic         cmd_vseq_valid,
    input logic         vseq_cmd_ready,
    input logic [127:0] cmd_vseq_cmd,
    input logic [  2:0] cmd_vseq_tag,
    input logic         cmd_upd_valid,
    input logic         upd_cmd_ready,
    input logic [127:0] cmd_upd_cmd,
    input logic [  2:0] cmd_upd_tag,
    input logic         cmd_upd_skip,
    input logic         cmd_regs_err_valid,
    input logic         cmd_upd_fault,
    input logic         cmd_regs_busy,
    input logic         cmd_regs_tail_load,
    input logic         cmd_regs_soft_reset_done,
    input logic         cmd_regs_soft_reset_busy,
    input logic         cmd_upd_set_pending
);

  logic [15:0] ring_mask;
  logic [15:0] order_mask;
  logic [15:0] index_mask;
  logic        expect_valid;
  logic [15:0] expect_index;

  assign ring_mask  = ~(16'hFFFF << regs_cmd_ring_log2);
  assign index_mask = order_mask & ring_mask;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the design resets asynchronously.

  // Commands keep the index they were fetched with when RING_LOG2 changes under them, so ring
  // order holds only modulo the smallest ring in force since the unit was last empty. The
  // expected index is reduced by that mask in every cycle, as the tail is.
  always_ff @(posedge clk) begin
    if (!rst_n || !cmd_regs_busy) begin
      order_mask <= ring_mask;
    end else begin
      order_mask <= order_mask & ring_mask;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || regs_cmd_tail_wr) begin
      expect_valid <= 1'b0;
    end else if (candidate_retire) begin
      expect_valid <= 1'b1;
      expect_index <= (candidate_marker ? candidate_index : candidate_index + 16'd1) & index_mask;
    end else begin
      expect_index <= expect_index & index_mask;
    end
  end

  a_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_retire && expect_valid |->
      (candidate_index & index_mask) == (expect_index & index_mask))
  else $error("qn_cmd: command retired out of ring order");

  a_no_retire_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) stop && !flush |-> !candidate_retire);

  a_dma_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_valid && !dma_cmd_ready |=>
      cmd_dma_valid && $stable(
      cmd_dma_cmd
  ) && $stable(
      cmd_dma_tag
  ));

  a_dist_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dist_valid && !dist_cmd_ready |=>
      cmd_dist_valid && $stable(
      cmd_dist_cmd
  ) && $stable(
      cmd_dist_tag
  ));

  a_vseq_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_vseq_valid && !vseq_cmd_ready |=>
      cmd_vseq_valid && $stable(
      cmd_vseq_cmd
  ) && $stable(
      cmd_vseq_tag
  ));

  a_upd_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_upd_valid && !upd_cmd_ready |=>
      cmd_upd_valid && $stable(
      cmd_upd_cmd
  ) && $stable(
      cmd_upd_tag
  ) && $stable(
      cmd_upd_skip
  ));

  a_fault_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_upd_fault == cmd_regs_err_valid);

  // every dispatched command counts from the cycle it is offered until its unit completes it
  a_busy_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !sb_empty |-> cmd_regs_busy);

  a_busy_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_valid || cmd_dist_valid || cmd_vseq_valid || cmd_upd_valid |-> cmd_regs_busy)
  else $error("qn_cmd: command offered to a unit without busy");

  // Commands queued from a ring beat count from the next cycle, because the DMA's ring read flag
  // falls at the edge that queues the last beat.
  a_busy_queued :
  assert property (@(posedge clk) disable iff (!rst_n) push_count != 2'd0 |=> cmd_regs_busy)
  else $error("qn_cmd: commands queued from a ring beat without busy in the next cycle");

  a_soft_reset_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_regs_tail_load |=> cmd_regs_soft_reset_done && cmd_regs_soft_reset_busy);

  a_pending_with_load :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_upd_set_pending |-> cmd_regs_tail_load);

  a_drained_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_regs_tail_load |-> sb_empty && !candidate_valid);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd qn_cmd_chk u_chk (.*);
