// Single-port RAM, one cycle read latency
//
// On ASAP7 a RAM of 256 words maps to fakeram7_256x256 when it is 256 bits wide, and to columns of
// fakeram7_256x32 when it is narrower (a 64-bit RAM takes two). Every other size falls back to the
// simulation model, where the flow's memory limit stops anything too large.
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
  localparam integer COLUMN_W = 32;
  localparam integer COLUMNS = (DW + COLUMN_W - 1) / COLUMN_W;
  localparam integer PAD_W = COLUMNS * COLUMN_W - DW;
  localparam USE_WIDE = (AW == 8) && (DW == 256);
  localparam USE_COLUMNS = (AW == 8) && (DW < 256);
`else
  localparam USE_WIDE = 0;
  localparam USE_COLUMNS = 0;
`endif

  generate
    if (USE_WIDE) begin : g_macro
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
    end else if (USE_COLUMNS) begin : g_columns
`ifdef QN_ASAP7_MACROS
      wire [COLUMNS*COLUMN_W-1:0] column_wdata;
      wire [COLUMNS*COLUMN_W-1:0] column_rdata;

      // the top column is zero-padded
      if (PAD_W == 0) begin : g_full
        assign column_wdata = wdata;
      end else begin : g_pad
        wire unused_pad = ^column_rdata[COLUMNS*COLUMN_W-1:DW];
        assign column_wdata = {{PAD_W{1'b0}}, wdata};
      end
      assign rdata = column_rdata[DW-1:0];

      genvar column;
      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (ce),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (column_wdata[column*COLUMN_W+:COLUMN_W]),
            .rd_out (column_rdata[column*COLUMN_W+:COLUMN_W])
        );
      end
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
