// Ring read seen on the AXI read channels, for the checkers of qn_dma_rd and qn_top
module qn_ring_read_track (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [5:0] axi_arid,
    input  logic       axi_arvalid,
    input  logic       axi_arready,
    input  logic [5:0] axi_rid,
    input  logic       axi_rlast,
    input  logic       axi_rvalid,
    input  logic       axi_rready,
    output logic       ring_read,
    output logic       ring_handed
);

  localparam logic [5:0] FetchId = 6'd32;

  logic ring_open;
  logic ring_intake;
  wire  ring_last_beat = axi_rvalid && axi_rready && axi_rid == FetchId && axi_rlast;

  // verilator lint_off SYNCASYNCNET
  // The tracker samples the reset synchronously while the units reset asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_open   <= 1'b0;
      ring_intake <= 1'b0;
      ring_handed <= 1'b0;
    end else begin
      if (axi_arvalid && axi_arready && axi_arid == FetchId) ring_open <= 1'b1;
      else if (ring_last_beat) ring_open <= 1'b0;
      ring_intake <= ring_last_beat;
      ring_handed <= ring_intake;
    end
  end
  // verilator lint_on SYNCASYNCNET

  // A ring read lasts from ARVALID through its beats and the two cycles after its last R beat, the
  // second being the one in which that beat goes to qn_cmd.
  assign ring_read = (axi_arvalid && axi_arid == FetchId) || ring_open || ring_intake ||
      ring_handed;

endmodule
