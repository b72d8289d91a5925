// Register file with one write and one read port, one cycle read latency
//
// On ASAP7 files of up to 128 words of up to 64 bits map to a fakeregfile macro. A word must not
// be read in the cycle it is written, and the read data holds while re is low.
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
  localparam integer USE_MACRO = ((AW <= 7) && (DW <= MACRO_DW)) ? 1 : 0;
`else
  localparam integer USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO != 0) begin : g_macro
      wire [MACRO_AW-1:0] macro_waddr;
      wire [MACRO_AW-1:0] macro_raddr;
      wire [MACRO_DW-1:0] macro_wdata;
      wire [MACRO_DW-1:0] macro_rdata;

      // narrow files take the low words and bits, zero-extended
      localparam integer ADDR_PAD_W = MACRO_AW - AW;
      localparam integer DATA_PAD_W = MACRO_DW - DW;

      if (ADDR_PAD_W == 0) begin : g_addr
        assign macro_waddr = waddr;
        assign macro_raddr = raddr;
      end else begin : g_addr_pad
        assign macro_waddr = {{ADDR_PAD_W{1'b0}}, waddr};
        assign macro_raddr = {{ADDR_PAD_W{1'b0}}, raddr};
      end

      if (DATA_PAD_W == 0) begin : g_data
        assign macro_wdata = wdata;
      end else begin : g_data_pad
        wire unused_rdata = ^macro_rdata[MACRO_DW-1:DW];
        assign macro_wdata = {{DATA_PAD_W{1'b0}}, wdata};
      end
      assign rdata = macro_rdata[DW-1:0];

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
