// Bound checker for qn_dma_rd
module qn_dma_rd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        write_s2,
    input logic        land_push_ready,
    input logic        burst_fire,
    input logic [ 4:0] free_slot,
    input logic [31:0] rd_slot_busy,
    input logic        load_beat_s1,
    input logic [ 5:0] r_id_s0,
    input logic        dma_cmd_fetch_valid,
    input logic        dma_cmd_fetch_last,
    input logic        fetch_busy,
    input logic        fetch_pend,
    input logic        fetch_issue,
    input logic        cmd_dma_fetch_on,
    input logic        dma_cmd_fetch_withdraw,
    input logic        dma_regs_fetch_busy,
    input logic [ 5:0] axi_arid,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 5:0] axi_rid,
    input logic        axi_rlast,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic        ar_skid_valid,
    input logic [ 5:0] ar_skid_id,
    input logic [ 3:0] entry_count,
    input logic        dma_spad_wr_req
);

  // ring read seen on AXI, and its last beat handed to qn_cmd
  logic ring_read;
  logic ring_handed;

  qn_ring_read_track u_ring (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_arid   (axi_arid),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .ring_read  (ring_read),
      .ring_handed(ring_handed)
  );

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the engine resets asynchronously.
  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_s2 |-> land_push_ready)
  else $error("qn_dma_rd: landing FIFO overflow, RREADY margin too small");

  a_slot_free_on_issue :
  assert property (@(posedge clk) disable iff (!rst_n) burst_fire |-> !rd_slot_busy[free_slot])
  else $error("qn_dma_rd: burst issued on busy slot %0d", free_slot);

  a_beat_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n) load_beat_s1 |-> rd_slot_busy[r_id_s0[4:0]])
  else $error("qn_dma_rd: load beat for idle slot %0d", r_id_s0);

  a_fetch_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_fetch_valid |-> $past(fetch_busy));

  a_fetch_issue_on :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_issue |-> cmd_dma_fetch_on)
  else $error("qn_dma_rd: ring fetch issued with fetching off");

  // a ring fetch never waits in the skid register, where it could not be dropped
  a_fetch_no_skid :
  assert property (@(posedge clk) disable iff (!rst_n) ar_skid_valid |-> ar_skid_id != 6'd32);

  a_fetch_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dma_regs_fetch_busy == ring_read)
  else $error("qn_dma_rd: ring read busy flag does not follow AXI");

  a_fetch_last_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_handed == (dma_cmd_fetch_valid && dma_cmd_fetch_last))
  else $error("qn_dma_rd: last ring beat not handed on two cycles after its R beat");

  a_withdraw_pending :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_fetch_withdraw |-> $past(
      fetch_pend
  ) && !fetch_pend && !fetch_busy);

  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entry_count <= 4'd8);

  // a scratchpad write belongs to a load that has not completed
  a_write_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) dma_spad_wr_req |-> entry_count != 4'd0);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dma_rd qn_dma_rd_chk u_chk (.*);
