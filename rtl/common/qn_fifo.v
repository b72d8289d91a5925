// Show-ahead FIFO in flops
module qn_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] pop_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  reg  [WIDTH-1:0] storage   [0:DEPTH-1];
  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;

  wire             push_fire;

  /* verilator lint_off PINCONNECTEMPTY */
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
      .pop_fire  (),
      .wr_ptr    (wr_ptr),
      .rd_ptr    (rd_ptr),
      .count     (count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign pop_data = storage[rd_ptr];

  // storage
  always @(posedge clk) begin
    if (push_fire) storage[wr_ptr] <= push_data;
  end

endmodule
