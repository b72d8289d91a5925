// Register file with one write and one read port, one cycle read latency
//
// On ASAP7 a file of at most 64 or 128 words of at most 64 bits maps to the platform's
// fakeregfile macro, and every other size falls back to flops, where the flow's memory limit
// stops anything too large. A read returns the word as it was before a write to the same address
// in the same cycle only in the flop model, so callers never read a word in the cycle it is
// written. The read data holds while re is low.
module qn_ram_rf #(
    parameter integer AW = 6,
    parameter integer DW = 64
) (
    input  wire          clk,
    input  wire          we,
    input  wire [AW-1:0] waddr,
    input  wire [DW-1:0] wdata,
    input  wire          re,
    input  wire [AW-1:0] raddr,
    output wire [DW-1:0] rdata
);

  localparam integer MACRO_DW = 64;
  localparam integer MACRO_AW = (AW <= 6) ? 6 : 7;

`ifdef QN_ASAP7_MACROS
  localparam USE_MACRO = (AW <= 7) && (DW <= MACRO_DW);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      wire [MACRO_AW-1:0] macro_waddr;
      wire [MACRO_AW-1:0] macro_raddr;
      wire [MACRO_DW-1:0] macro_wdata;
      wire [MACRO_DW-1:0] macro_rdata;

      // narrow files take the low words and bits, zero-extended
      assign macro_waddr = waddr;
      assign macro_raddr = raddr;
      assign macro_wdata = wdata;
      assign rdata       = macro_rdata[DW-1:0];

`ifdef QN_ASAP7_MACROS
      if (MACRO_AW == 6) begin : g_64
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata),
            .wmask_in ({MACRO_DW{1'b1}})
        );
      end else begin : g_128
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re),
            .raddr_in (macro_raddr),
            .rdata_out(macro_rdata),
            .wen_in   (we),
            .waddr_in (macro_waddr),
            .wdata_in (macro_wdata),
            .wmask_in ({MACRO_DW{1'b1}})
        );
      end
`endif
    end else begin : g_model
      reg [DW-1:0] mem     [0:(1<<AW)-1];
      reg [DW-1:0] rdata_q;

      always @(posedge clk) begin
        if (we) mem[waddr] <= wdata;
        if (re) rdata_q <= mem[raddr];
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
