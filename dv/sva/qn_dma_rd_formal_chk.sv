// Simulation copy of the read slot proof
module qn_dma_rd_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ld_valid,
    input logic        ld_ready,
    input logic [ 2:0] ld_tag,
    input logic        dma_cmd_rd_done,
    input logic [ 2:0] dma_cmd_rd_tag,
    input logic        cmd_dma_fetch_valid,
    input logic        dma_cmd_fetch_ready,
    input logic [ 3:0] cmd_dma_fetch_beats,
    input logic        dma_cmd_fetch_valid,
    input logic        dma_cmd_fetch_last,
    input logic        dma_cmd_fetch_withdraw,
    input logic        dma_regs_fetch_busy,
    input logic [ 5:0] axi_arid,
    input logic [39:0] axi_araddr,
    input logic [ 7:0] axi_arlen,
    input logic [ 2:0] axi_arsize,
    input logic [ 1:0] axi_arburst,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 5:0] axi_rid,
    input logic        axi_rlast,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic [31:0] rd_slot_busy
);

  localparam logic [5:0] IDS = 6'd33;
  localparam logic [5:0] FETCH_ID = 6'd32;
  localparam logic [3:0] FREE_BOUND = 4'd8;

  // bursts the subordinate still owes, one per ID
  logic [IDS-1:0] outstanding;
  logic [   31:0] busy_before;
  logic [   31:0] last_one;
  logic [   31:0] last_two;
  logic           ar_stall;
  logic [    5:0] ar_stall_id;
  logic [   39:0] ar_stall_addr;
  logic [    7:0] ar_stall_len;
  logic           fetch_open;
  logic           fetch_sent;
  logic [    3:0] fetch_left;
  logic [    2:0] tag_queue  [8];
  logic [    2:0] queue_head;
  logic [    2:0] queue_tail;
  logic [    3:0] queue_count;
  logic [    3:0] idle_age   [32];

  wire ar_take = axi_arvalid && axi_arready;
  wire r_take = axi_rvalid && axi_rready;
  wire fetch_take = cmd_dma_fetch_valid && dma_cmd_fetch_ready;
  wire fetch_rise = axi_arvalid && axi_arid == FETCH_ID && !ar_stall;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the engine resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      busy_before <= '0;
      last_one    <= '0;
      last_two    <= '0;
      ar_stall    <= 1'b0;
      fetch_open  <= 1'b0;
      fetch_sent  <= 1'b0;
      queue_head  <= 3'd0;
      queue_tail  <= 3'd0;
      queue_count <= 4'd0;
      for (int slot = 0; slot < 32; slot++) idle_age[slot] <= 4'd0;
    end else begin
      if (ar_take && axi_arid < IDS) outstanding[axi_arid] <= 1'b1;
      if (r_take && axi_rlast && axi_rid < IDS) outstanding[axi_rid] <= 1'b0;
      busy_before   <= rd_slot_busy;
      last_one      <= (r_take && axi_rlast && axi_rid != FETCH_ID) ? 32'(1) << axi_rid[4:0] : '0;
      last_two      <= last_one;
      ar_stall      <= axi_arvalid && !axi_arready;
      ar_stall_id   <= axi_arid;
      ar_stall_addr <= axi_araddr;
      ar_stall_len  <= axi_arlen;

      if (fetch_take) begin
        fetch_open <= 1'b1;
        fetch_sent <= 1'b0;
        fetch_left <= cmd_dma_fetch_beats;
      end else if (dma_cmd_fetch_withdraw) begin
        fetch_open <= 1'b0;
      end else begin
        if (fetch_rise) fetch_sent <= 1'b1;
        if (dma_cmd_fetch_valid) begin
          fetch_left <= fetch_left - 4'd1;
          if (dma_cmd_fetch_last) fetch_open <= 1'b0;
        end
      end

      if (ld_valid && ld_ready) begin
        tag_queue[queue_tail] <= ld_tag;
        queue_tail <= queue_tail + 3'd1;
      end
      if (dma_cmd_rd_done) queue_head <= queue_head + 3'd1;
      queue_count <= queue_count + 4'(ld_valid && ld_ready) - 4'(dma_cmd_rd_done);

      // The proof bounds how long ARREADY stays low and the testbench memory does not, so the
      // age restarts on every stalled AR cycle.
      for (int slot = 0; slot < 32; slot++) begin
        idle_age[slot] <= (rd_slot_busy[slot] && !outstanding[slot] && !(axi_arvalid && !axi_arready) &&
                           idle_age[slot] != 4'd15) ? idle_age[slot] + 4'd1 : 4'd0;
      end
    end
  end

  // AR requests
  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid |-> axi_arburst == 2'd1 && axi_arsize == 3'd5 && axi_arlen <= 8'd7 &&
      axi_arid < IDS && {1'b0, axi_araddr[11:5]} + {1'b0, axi_arlen[6:0]} <= 8'd127);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_stall |-> axi_arvalid && axi_arid == ar_stall_id && axi_araddr == ar_stall_addr &&
      axi_arlen == ar_stall_len);

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> !outstanding[axi_arid])
  else $error("qn_dma_rd: AR for ID %0d with a burst outstanding", axi_arid);

  a_ar_slot_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_take && axi_arid != FETCH_ID |-> rd_slot_busy[axi_arid[4:0]]);

  // a slot is busy while its burst is out and is freed only after its last beat
  for (genvar slot = 0; slot < 32; slot++) begin : g_slot
    a_busy_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding[slot] |-> rd_slot_busy[slot]);

    a_free_after_last :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_before[slot] && !rd_slot_busy[slot] |-> last_two[slot])
    else $error("qn_dma_rd: slot %0d freed without its last beat", slot);

    a_free_on_time :
    assert property (@(posedge clk) disable iff (!rst_n) last_two[slot] |-> !rd_slot_busy[slot])
    else $error("qn_dma_rd: slot %0d still busy two cycles after its last beat", slot);

    a_free_bound :
    assert property (@(posedge clk) disable iff (!rst_n) idle_age[slot] <= FREE_BOUND)
    else $error("qn_dma_rd: slot %0d busy without a burst for too long", slot);
  end

  // every load beat lands on the slot of its ID, which is busy
  a_beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && axi_rid != FETCH_ID |-> axi_rid < IDS && rd_slot_busy[axi_rid[4:0]]);

  // loads complete in the order they were taken
  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_rd_done |-> queue_count != 4'd0 && dma_cmd_rd_tag == tag_queue[queue_head]);

  // ring fetch beats
  a_fetch_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_fetch_valid |-> fetch_open && dma_cmd_fetch_last == (fetch_left == 4'd1));

  a_fetch_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_regs_fetch_busy == (fetch_open && (fetch_sent || fetch_rise)))
  else $error("qn_dma_rd: ring read busy flag outside the fetch from ARVALID to its last beat");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dma_rd qn_dma_rd_formal_chk u_formal_chk (.*);
