// Behavioural model of the ASAP7 fakeram7_256x32 macro for gate-level simulation
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam integer DEPTH = 256;
  localparam integer BITS = 32;

  reg     [BITS-1:0] mem  [0:DEPTH-1];
  integer            word;

  // The read data holds through writes and idle cycles, as in the flop model of qn_ram_sp. An
  // unknown enable or address loses the read data, and the whole array if a write may happen.
  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in !== 1'b1 || (we_in !== 1'b0 && we_in !== 1'b1) || ^addr_in === 1'bx) begin
        rd_out <= {BITS{1'bx}};
        if (we_in !== 1'b0) for (word = 0; word < DEPTH; word = word + 1) mem[word] <= {BITS{1'bx}};
      end else if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
