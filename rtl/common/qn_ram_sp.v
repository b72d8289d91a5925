// Single-port RAM, one cycle read latency
module qn_ram_sp #(
    parameter integer AW = 8,
    parameter integer DW = 256
) (
    input  wire          clk,
    input  wire          ce,
    input  wire          we,
    input  wire [AW-1:0] addr,
    input  wire [DW-1:0] wdata,
    output wire [DW-1:0] rdata
);

`ifdef QN_ASAP7_MACROS
  localparam USE_MACRO = (AW == 8) && (DW == 256);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef QN_ASAP7_MACROS
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
`endif
    end else begin : g_model
      reg [DW-1:0] mem     [0:(1<<AW)-1];
      reg [DW-1:0] rdata_q;

      // read data holds through writes and idle cycles
      always @(posedge clk) begin
        if (ce && we) mem[addr] <= wdata;
        if (ce && !we) rdata_q <= mem[addr];
      end

      assign rdata = rdata_q;
    end
  endgenerate

endmodule
