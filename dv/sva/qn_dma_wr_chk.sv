// Bound checker for qn_dma_wr
module qn_dma_wr_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       aw_issue,
    input logic       store_issue,
    input logic       read_push_ready,
    input logic       beats_push_ready,
    input logic       resp_push_ready,
    input logic       resp_valid,
    input logic       b_fire,
    input logic       spad_dma_rd_valid,
    input logic       data_push_ready,
    input logic [4:0] credit,
    input logic [4:0] data_count,
    input logic [4:0] wr_outstanding,
    input logic [3:0] entry_count,
    input logic       axi_bready
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the engine resets asynchronously.
  a_bready_reset :
  assert property (@(posedge clk) !rst_n |-> !axi_bready)
  else $error("qn_dma_wr: BREADY high while the engine is in reset");

  a_queues_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_issue |->
      beats_push_ready && resp_push_ready && (!store_issue || read_push_ready))
  else $error("qn_dma_wr: burst queue overflow");

  a_b_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> resp_valid)
  else $error("qn_dma_wr: B with no burst queued");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) spad_dma_rd_valid |-> data_push_ready)
  else $error("qn_dma_wr: W data FIFO overflow");

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(credit) + int'(data_count) <= 16);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= 5'd16);

  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entry_count <= 4'd8);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dma_wr qn_dma_wr_chk u_chk (.*);
