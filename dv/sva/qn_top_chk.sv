// Bound checker for qn_top
module qn_top_chk (
    input logic        clk,
    input logic        unit_rst_n,
    input logic        regs_cmd_enable,
    input logic        cmd_regs_halted,
    input logic [39:8] regs_cmd_ring_base,
    input logic [ 4:0] regs_cmd_ring_log2,
    input logic [ 5:0] axi_arid,
    input logic [39:0] axi_araddr,
    input logic        axi_arvalid,
    input logic        axi_arready,
    input logic [ 5:0] axi_rid,
    input logic        axi_rlast,
    input logic        axi_rvalid,
    input logic        axi_rready,
    input logic        status_busy
);

  localparam logic [5:0] FetchId = 6'd32;

  logic ar_held;
  logic ring_rise;
  assign ring_rise = axi_arvalid && axi_arid == FetchId && !ar_held;

  // ring read from ARVALID until its last beat has reached qn_cmd
  logic ring_read;
  logic ring_handed;

  qn_ring_read_track u_ring (
      .clk        (clk),
      .rst_n      (unit_rst_n),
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
  // The checker samples the unit reset synchronously while the units reset asynchronously.
  always_ff @(posedge clk) begin
    if (!unit_rst_n) ar_held <= 1'b0;
    else ar_held <= axi_arvalid && !axi_arready;
  end

  a_ring_ar_enabled :
  assert property (@(posedge clk) disable iff (!unit_rst_n) ring_rise |-> $past(regs_cmd_enable))
  else $error("qn_top: ring fetch put on AR after ENABLE fell");

  a_ring_ar_running :
  assert property (@(posedge clk) disable iff (!unit_rst_n) ring_rise |-> !$past(cmd_regs_halted))
  else $error("qn_top: ring fetch put on AR after fetching halted");

  // firmware moves RING_BASE and RING_LOG2 only while ENABLE is 0
  a_ring_ar_in_ring :
  assert property (@(posedge clk) disable iff (!unit_rst_n) ring_rise |->
      (axi_araddr - {regs_cmd_ring_base, 8'd0}) < (40'd16 << regs_cmd_ring_log2))
  else $error("qn_top: ring fetch at %h outside the ring at the current base", axi_araddr);

  // a ring read on AXI keeps STATUS.BUSY set, whether its beats are queued or discarded
  a_busy_ring_read :
  assert property (@(posedge clk) disable iff (!unit_rst_n) ring_read |-> status_busy)
  else $error("qn_top: STATUS.BUSY clear while a ring read is on AXI");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_top qn_top_chk u_chk (
    .*,
    .status_busy(u_regs.busy)
);
