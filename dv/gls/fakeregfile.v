// Behavioural model of the ASAP7 fakeregfile macros for gate-level simulation
module fakeregfile #(
    parameter integer ADDR_BITS = 6
) (
    input  wire                 rclk,
    input  wire                 wclk,
    input  wire                 ren_in,
    input  wire [ADDR_BITS-1:0] raddr_in,
    output reg  [         63:0] rdata_out,
    input  wire                 wen_in,
    input  wire [ADDR_BITS-1:0] waddr_in,
    input  wire [         63:0] wdata_in,
    input  wire [         63:0] wmask_in
);

  localparam integer DEPTH = 1 << ADDR_BITS;
  localparam integer BITS = 64;

  reg     [BITS-1:0] mem  [0:DEPTH-1];
  integer            word;

  // write with bit mask
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (wen_in !== 1'b1 || ^waddr_in === 1'bx) begin
        for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {BITS{1'bx}};
      end else begin
        mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      end
    end
  end

  // The read data holds while ren_in is low. A read of the word written at the same edge gives X,
  // because qn_ram_rf leaves that case undefined for the macro.
  always @(posedge rclk) begin
    if (ren_in !== 1'b0) begin
      if (ren_in !== 1'b1 || ^raddr_in === 1'bx) rdata_out <= {BITS{1'bx}};
      else if (wen_in !== 1'b0 && raddr_in == waddr_in) rdata_out <= {BITS{1'bx}};
      else rdata_out <= mem[raddr_in];
    end
  end

endmodule
