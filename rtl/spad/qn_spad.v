// Scratchpad of 16 banks shared by six read ports and four write ports. Every port computes the
// bank of its address, and each bank grants one of its requesters a cycle in the same cycle. An
// access takes the same path through every bank, so read data returns exactly QN_SPAD_RD_LAT cycles
// after the grant and the accesses of one bank complete in grant order.
module qn_spad (
    clk,
    rst_n,
    rd_req,
    rd_addr,
    rd_gnt,
    rd_valid,
    rd_data,
    wr_req,
    wr_addr,
    wr_data,
    wr_gnt
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PORTS = QN_SPRD_PORTS + QN_SPWR_PORTS;
  localparam integer ROW_W = QN_SPAD_AW - 4;
  localparam integer BANK_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [QN_SPRD_PORTS-1:0] rd_req;
  input wire [QN_SPRD_PORTS*QN_SPAD_AW-1:0] rd_addr;
  output wire [QN_SPRD_PORTS-1:0] rd_gnt;
  output reg [QN_SPRD_PORTS-1:0] rd_valid;
  output reg [QN_SPRD_PORTS*QN_WORD_W-1:0] rd_data;
  input wire [QN_SPWR_PORTS-1:0] wr_req;
  input wire [QN_SPWR_PORTS*QN_SPAD_AW-1:0] wr_addr;
  input wire [QN_SPWR_PORTS*QN_WORD_W-1:0] wr_data;
  output wire [QN_SPWR_PORTS-1:0] wr_gnt;

  integer p;
  integer b;

  // Bank of an address, XOR fold of the low twelve bits and bit 12
  function [BANK_W-1:0] bank_of;
    input [QN_SPAD_AW-1:0] addr;
    begin
      bank_of = addr[3:0] ^ addr[7:4] ^ addr[11:8] ^ {3'b000, addr[12]};
    end
  endfunction

  // all ports, read ports first
  wire [           PORTS-1:0] port_req = {wr_req, rd_req};
  wire [PORTS*QN_SPAD_AW-1:0] port_addr = {wr_addr, rd_addr};

  reg  [     PORTS*ROW_W-1:0] port_row;
  reg  [    PORTS*BANK_W-1:0] port_bank;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      port_bank[p*BANK_W+:BANK_W] = bank_of(port_addr[p*QN_SPAD_AW+:QN_SPAD_AW]);
      port_row[p*ROW_W+:ROW_W] = port_addr[p*QN_SPAD_AW+4+:ROW_W];
    end
  end

  // per-bank requests, bank-major
  reg [QN_BANKS*PORTS-1:0] bank_req;

  always @(*) begin
    for (b = 0; b < QN_BANKS; b = b + 1) begin
      for (p = 0; p < PORTS; p = p + 1) begin
        bank_req[b*PORTS+p] = port_req[p] && (port_bank[p*BANK_W+:BANK_W] == b[BANK_W-1:0]);
      end
    end
  end

  // write data one cycle behind the grant
  reg [QN_SPWR_PORTS*QN_WORD_W-1:0] port_wdata_s1;

  always @(posedge clk) begin
    port_wdata_s1 <= wr_data;
  end

  // banks
  wire [        QN_BANKS*PORTS-1:0] bank_gnt;
  wire [QN_BANKS*QN_SPRD_PORTS-1:0] bank_rd_port_s3;
  wire [    QN_BANKS*QN_WORD_W-1:0] bank_rd_data_s3;

  genvar g;
  generate
    for (g = 0; g < QN_BANKS; g = g + 1) begin : g_bank
      qn_spad_bank #(
          .PORTS   (PORTS),
          .RD_PORTS(QN_SPRD_PORTS),
          .WR_PORTS(QN_SPWR_PORTS),
          .ROW_W   (ROW_W),
          .WORD_W  (QN_WORD_W)
      ) u_bank (
          .clk          (clk),
          .rst_n        (rst_n),
          .bank_req     (bank_req[g*PORTS+:PORTS]),
          .bank_gnt     (bank_gnt[g*PORTS+:PORTS]),
          .port_row     (port_row),
          .port_wdata_s1(port_wdata_s1),
          .rd_port_s3   (bank_rd_port_s3[g*QN_SPRD_PORTS+:QN_SPRD_PORTS]),
          .rd_data_s3   (bank_rd_data_s3[g*QN_WORD_W+:QN_WORD_W])
      );
    end
  endgenerate

  // port grants
  reg [PORTS-1:0] port_gnt;

  always @(*) begin
    port_gnt = {PORTS{1'b0}};
    for (b = 0; b < QN_BANKS; b = b + 1) begin
      port_gnt = port_gnt | bank_gnt[b*PORTS+:PORTS];
    end
  end

  assign rd_gnt = port_gnt[QN_SPRD_PORTS-1:0];
  assign wr_gnt = port_gnt[PORTS-1:QN_SPRD_PORTS];

  // read return
  reg [QN_SPRD_PORTS-1:0] rd_hit_s3;
  reg [QN_SPRD_PORTS*QN_WORD_W-1:0] rd_data_s3;

  always @(*) begin
    rd_hit_s3  = {QN_SPRD_PORTS{1'b0}};
    rd_data_s3 = {QN_SPRD_PORTS * QN_WORD_W{1'b0}};
    for (p = 0; p < QN_SPRD_PORTS; p = p + 1) begin
      for (b = 0; b < QN_BANKS; b = b + 1) begin
        rd_hit_s3[p] = rd_hit_s3[p] | bank_rd_port_s3[b*QN_SPRD_PORTS+p];
        rd_data_s3[p*QN_WORD_W+:QN_WORD_W] = rd_data_s3[p*QN_WORD_W+:QN_WORD_W] |
            ({QN_WORD_W{bank_rd_port_s3[b*QN_SPRD_PORTS+p]}} & bank_rd_data_s3[b*QN_WORD_W+:QN_WORD_W]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_valid <= {QN_SPRD_PORTS{1'b0}};
    else rd_valid <= rd_hit_s3;
  end

  always @(posedge clk) begin
    rd_data <= rd_data_s3;
  end

endmodule
