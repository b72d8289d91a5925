// Scratchpad bank. We arbitrate round-robin over every port, then carry the granted access through
// two register stages to the two macros of the bank. The macro is picked by row bit 8. Read data
// leaves the bank one cycle after the macro read, together with the one-hot read port it belongs to.
module qn_spad_bank #(
    parameter integer PORTS    = 10,
    parameter integer RD_PORTS = 6,
    parameter integer WR_PORTS = 4,
    parameter integer ROW_W    = 9,
    parameter integer WORD_W   = 256
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [          PORTS-1:0] bank_req,
    output wire [          PORTS-1:0] bank_gnt,
    input  wire [    PORTS*ROW_W-1:0] port_row,
    input  wire [WR_PORTS*WORD_W-1:0] port_wdata_s1,
    output wire [       RD_PORTS-1:0] rd_port_s3,
    output wire [         WORD_W-1:0] rd_data_s3
);

  localparam integer MACROS = 2;
  localparam integer MACRO_AW = ROW_W - 1;

  integer i;

  // arbitration
  qn_rr_arb #(
      .N(PORTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bank_req),
      .advance(1'b1),
      .grant  (bank_gnt)
  );

  // grant stage
  reg  [ROW_W-1:0] row_mux;
  wire             any_gnt = |bank_gnt;
  wire             wr_gnt = |bank_gnt[PORTS-1:RD_PORTS];

  always @(*) begin
    row_mux = {ROW_W{1'b0}};
    for (i = 0; i < PORTS; i = i + 1) begin
      row_mux = row_mux | ({ROW_W{bank_gnt[i]}} & port_row[i*ROW_W+:ROW_W]);
    end
  end

  reg                valid_s1;
  reg                we_s1;
  reg [   ROW_W-1:0] row_s1;
  reg [WR_PORTS-1:0] wr_port_s1;
  reg [RD_PORTS-1:0] rd_port_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      we_s1      <= 1'b0;
      rd_port_s1 <= {RD_PORTS{1'b0}};
    end else begin
      valid_s1   <= any_gnt;
      we_s1      <= wr_gnt;
      rd_port_s1 <= bank_gnt[RD_PORTS-1:0];
    end
  end

  always @(posedge clk) begin
    row_s1     <= row_mux;
    wr_port_s1 <= bank_gnt[PORTS-1:RD_PORTS];
  end

  // macro input stage
  reg [WORD_W-1:0] wdata_mux;

  always @(*) begin
    wdata_mux = {WORD_W{1'b0}};
    for (i = 0; i < WR_PORTS; i = i + 1) begin
      wdata_mux = wdata_mux | ({WORD_W{wr_port_s1[i]}} & port_wdata_s1[i*WORD_W+:WORD_W]);
    end
  end

  reg [  MACROS-1:0] ce_s2;
  reg                we_s2;
  reg [MACRO_AW-1:0] addr_s2;
  reg [  WORD_W-1:0] wdata_s2;
  reg [RD_PORTS-1:0] rd_port_s2;
  reg                macro_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_s2      <= {MACROS{1'b0}};
      we_s2      <= 1'b0;
      rd_port_s2 <= {RD_PORTS{1'b0}};
    end else begin
      ce_s2      <= {valid_s1 && row_s1[ROW_W-1], valid_s1 && !row_s1[ROW_W-1]};
      we_s2      <= we_s1;
      rd_port_s2 <= rd_port_s1;
    end
  end

  always @(posedge clk) begin
    addr_s2  <= row_s1[MACRO_AW-1:0];
    macro_s2 <= row_s1[ROW_W-1];
    if (we_s1) wdata_s2 <= wdata_mux;
  end

  // macros
  wire [WORD_W-1:0] macro_rdata[0:MACROS-1];

  genvar m;
  generate
    for (m = 0; m < MACROS; m = m + 1) begin : g_macro
      qn_ram_sp #(
          .AW(MACRO_AW),
          .DW(WORD_W)
      ) u_ram (
          .clk  (clk),
          .ce   (ce_s2[m]),
          .we   (we_s2),
          .addr (addr_s2),
          .wdata(wdata_s2),
          .rdata(macro_rdata[m])
      );
    end
  endgenerate

  // read return
  reg [RD_PORTS-1:0] rd_port_q;
  reg                macro_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_port_q <= {RD_PORTS{1'b0}};
    else rd_port_q <= rd_port_s2;
  end

  always @(posedge clk) begin
    macro_s3 <= macro_s2;
  end

  assign rd_port_s3 = rd_port_q;
  assign rd_data_s3 = macro_s3 ? macro_rdata[1] : macro_rdata[0];

endmodule
