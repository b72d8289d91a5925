// Bound checker for qn_dma
module qn_dma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  5:0] axi_arid,
    input logic [ 39:0] axi_araddr,
    input logic [  7:0] axi_arlen,
    input logic [  2:0] axi_arsize,
    input logic [  1:0] axi_arburst,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [  5:0] axi_rid,
    input logic [255:0] axi_rdata,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic [  5:0] axi_awid,
    input logic [ 39:0] axi_awaddr,
    input logic [  7:0] axi_awlen,
    input logic [  2:0] axi_awsize,
    input logic [  1:0] axi_awburst,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [255:0] axi_wdata,
    input logic [ 31:0] axi_wstrb,
    input logic         axi_wlast,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic [  5:0] axi_bid,
    input logic [  1:0] axi_bresp,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic         cmd_dma_fetch_valid,
    input logic         dma_cmd_fetch_ready,
    input logic         regs_dma_enable,
    input logic         cmd_dma_fetch_run,
    input logic         dma_cmd_fetch_withdraw,
    input logic         dma_spad_wr_req,
    input logic [ 12:0] dma_spad_wr_addr,
    input logic [255:0] dma_spad_wr_data,
    input logic         spad_dma_wr_gnt,
    input logic         dma_spad_rd_req,
    input logic [ 12:0] dma_spad_rd_addr,
    input logic         spad_dma_rd_gnt,
    input logic         dma_idle,
    input logic [ 31:0] rd_slot_busy,
    input logic [  4:0] wr_outstanding
);

  localparam int Slots = 32;
  localparam int FetchId = 32;
  localparam int Ids = 33;
  localparam int MaxBursts = 16;
  localparam int LenQueue = 32;

  logic ar_fire;
  logic r_fire;
  logic aw_fire;
  logic w_fire;
  logic b_fire;

  assign ar_fire = axi_arvalid && axi_arready;
  assign r_fire  = axi_rvalid && axi_rready;
  assign aw_fire = axi_awvalid && axi_awready;
  assign w_fire  = axi_wvalid && axi_wready;
  assign b_fire  = axi_bvalid && axi_bready;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the DMA resets asynchronously.

  // handshake stability
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=>
      axi_arvalid && $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ))
  else $error("qn_dma: AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=>
      axi_awvalid && $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ))
  else $error("qn_dma: AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=>
      axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("qn_dma: W changed before WREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready |=>
      axi_rvalid && $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast}
  ))
  else $error("qn_dma: R changed before RREADY (interconnect side)");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid && !axi_bready |=>
      axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ))
  else $error("qn_dma: B changed before BREADY (interconnect side)");

  a_spad_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n) dma_spad_wr_req && !spad_dma_wr_gnt |=>
      dma_spad_wr_req && $stable(
      {dma_spad_wr_addr, dma_spad_wr_data}
  ));

  a_spad_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) dma_spad_rd_req && !spad_dma_rd_gnt |=>
      dma_spad_rd_req && $stable(
      dma_spad_rd_addr
  ));

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |->
      axi_arlen <= 8'd7 && axi_arsize == 3'd5 && axi_arburst == 2'd1 && axi_araddr[4:0] == 5'd0)
  else $error("qn_dma: bad AR burst shape");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |->
      axi_awlen <= 8'd7 && axi_awsize == 3'd5 && axi_awburst == 2'd1 && axi_awaddr[4:0] == 5'd0 &&
      axi_awid == 6'd0)
  else $error("qn_dma: bad AW burst shape");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |->
      {1'b0, axi_araddr[11:5]} + {5'd0, axi_arlen[2:0]} <= 8'd127)
  else $error("qn_dma: AR crosses 4 KiB");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |->
      {1'b0, axi_awaddr[11:5]} + {5'd0, axi_awlen[2:0]} <= 8'd127)
  else $error("qn_dma: AW crosses 4 KiB");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> int'(axi_arid) <= FetchId);

  // Ring fetches: every AR of ID 32 that is put up belongs to a taken request that has seen
  // fetching on in every cycle since it was taken, and a withdrawn request never reached AR. A
  // request is taken only while ENABLE and the run term of the command processor are both set.
  logic ring_on;
  logic ring_take;
  logic ar_held;
  logic ring_rise;
  logic ring_waiting;
  logic ring_stale;
  assign ring_on = regs_dma_enable && cmd_dma_fetch_run;
  assign ring_take = cmd_dma_fetch_valid && ring_on && dma_cmd_fetch_ready;
  assign ring_rise = axi_arvalid && int'(axi_arid) == FetchId && !ar_held;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held      <= 1'b0;
      ring_waiting <= 1'b0;
      ring_stale   <= 1'b0;
    end else begin
      ar_held <= axi_arvalid && !axi_arready;
      if (ring_take) ring_waiting <= 1'b1;
      else if (ring_rise || dma_cmd_fetch_withdraw) ring_waiting <= 1'b0;
      if (ring_take) ring_stale <= 1'b0;
      else if (ring_waiting && !ring_on) ring_stale <= 1'b1;
    end
  end

  a_ring_ar_on :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rise |-> $past(ring_on))
  else $error("qn_dma: ring fetch put on AR with fetching off");

  a_ring_ar_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rise |-> !ring_stale)
  else $error("qn_dma: ring fetch put on AR after fetching stopped while it waited");

  a_ring_ar_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ring_rise |-> ring_waiting)
  else $error("qn_dma: ring AR without a waiting request");

  a_ring_withdraw :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_fetch_withdraw |->
      ring_waiting && !ring_rise)
  else $error("qn_dma: ring request withdrawn that was not waiting");

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> axi_wstrb == '1);

  // BREADY comes from a flop, so it rises one cycle after the reset release
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_bready);

  // reads in flight, one burst per ID at most
  int read_left  [Ids];
  int read_total;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) read_left[i] <= 0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (ar_fire && int'(axi_arid) == i) read_left[i] <= int'(axi_arlen) + 1;
        else if (r_fire && int'(axi_rid) == i) read_left[i] <= read_left[i] - 1;
      end
    end
  end

  always_comb begin
    read_total = 0;
    for (int i = 0; i < Ids; i++) read_total += read_left[i];
  end

  a_ar_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> read_left[int'(axi_arid)] == 0)
  else $error("qn_dma: AR for ID %0d while its previous burst is outstanding", axi_arid);

  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |->
      int'(axi_rid) < Ids && read_left[int'(axi_rid)] > 0)
  else $error("qn_dma: R beat for ID %0d with nothing outstanding", axi_rid);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && int'(axi_rid) < Ids |->
      axi_rlast == (read_left[int'(axi_rid)] == 1))
  else $error("qn_dma: RLAST out of place on ID %0d", axi_rid);

  genvar s;
  for (s = 0; s < Slots; s++) begin : g_slot
    a_slot_marked :
    assert property (@(posedge clk) disable iff (!rst_n) read_left[s] > 0 |-> rd_slot_busy[s])
    else $error("qn_dma: slot %0d freed with beats outstanding", s);
  end

  // writes: AWLEN queue, beat count and outstanding bursts
  int len_queue  [LenQueue];
  int len_head;
  int len_tail;
  int len_fill;
  int w_count;
  int write_open;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      len_head   <= 0;
      len_tail   <= 0;
      len_fill   <= 0;
      w_count    <= 0;
      write_open <= 0;
    end else begin
      if (aw_fire) begin
        len_queue[len_tail] <= int'(axi_awlen) + 1;
        len_tail <= (len_tail + 1) % LenQueue;
      end
      if (w_fire) begin
        if (axi_wlast) begin
          w_count  <= 0;
          len_head <= (len_head + 1) % LenQueue;
        end else begin
          w_count <= w_count + 1;
        end
      end
      len_fill   <= len_fill + int'(aw_fire) - int'(w_fire && axi_wlast);
      write_open <= write_open + int'(aw_fire) - int'(b_fire);
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> len_fill > 0)
  else $error("qn_dma: W beat without an accepted AW");

  a_w_count :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && len_fill > 0 |->
      axi_wlast == (w_count + 1 == len_queue[len_head]))
  else $error("qn_dma: W beat count differs from AWLEN+1");

  a_write_limit :
  assert property (@(posedge clk) disable iff (!rst_n) write_open <= MaxBursts)
  else $error("qn_dma: more than 16 write bursts outstanding");

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> write_open > 0)
  else $error("qn_dma: B without an outstanding write");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wr_outstanding) <= MaxBursts);

  // drain
  a_idle_reads :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> read_total == 0)
  else $error("qn_dma: idle with reads outstanding");

  a_idle_writes :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |-> write_open == 0 && len_fill == 0)
  else $error("qn_dma: idle with writes outstanding");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) dma_idle |->
      !axi_arvalid && !axi_awvalid && !axi_wvalid && !dma_spad_wr_req && !dma_spad_rd_req);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_dma qn_dma_chk u_chk (.*);
