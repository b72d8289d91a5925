// FIFO in one-write one-read register files
//
// The words sit in 64-bit slices of qn_ram_rf, and the head is read out of the files on the pop.
// out_data therefore shows the popped word one cycle after pop_ready and holds it until the next
// pop, which makes it the output register that a show-ahead FIFO would feed. A word is never read
// in the cycle it is written, because it counts only from the cycle after its push.
module qn_fifo_rf #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 16
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer SLICE_W = 64;
  localparam integer SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam integer PAD_W = SLICES * SLICE_W - WIDTH;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;

  wire             push_fire;
  wire             pop_fire;

  qn_fifo_ptr #(
      .DEPTH(DEPTH)
  ) u_ptr (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_fire (push_fire),
      .pop_ready (pop_ready),
      .pop_valid (pop_valid),
      .pop_fire  (pop_fire),
      .wr_ptr    (wr_ptr),
      .rd_ptr    (rd_ptr),
      .count     (count)
  );

  // storage slices
  wire [SLICES*SLICE_W-1:0] slice_wdata;
  wire [SLICES*SLICE_W-1:0] slice_rdata;

  generate
    if (PAD_W == 0) begin : g_full
      assign slice_wdata = push_data;
    end else begin : g_pad
      assign slice_wdata = {{PAD_W{1'b0}}, push_data};
      // verilator lint_off UNUSEDSIGNAL
      wire unused_pad = |slice_rdata[SLICES*SLICE_W-1:WIDTH];
      // verilator lint_on UNUSEDSIGNAL
    end
  endgenerate

  assign out_data = slice_rdata[WIDTH-1:0];

  genvar slice;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      qn_ram_rf #(
          .AW(PTR_W),
          .DW(SLICE_W)
      ) u_ram (
          .clk  (clk),
          .we   (push_fire),
          .waddr(wr_ptr),
          .wdata(slice_wdata[slice*SLICE_W+:SLICE_W]),
          .re   (pop_fire),
          .raddr(rd_ptr),
          .rdata(slice_rdata[slice*SLICE_W+:SLICE_W])
      );
    end
  endgenerate

endmodule
