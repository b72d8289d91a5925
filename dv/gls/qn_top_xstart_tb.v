// X-start reset check of the synthesized top
`timescale 1ns / 1ps
module qn_top_xstart_tb #(
    parameter integer ARRAY_DIM = 4
);

  localparam integer RESET_CYCLES = 5;
  localparam integer CHECK_CYCLES = 100;
  localparam real HALF_PERIOD = 1.0;

  // registers and reset values of the interface specification
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_RING_LOG2 = 12'h018;
  localparam [11:0] REG_UNALIGNED = 12'h002;
  localparam [31:0] ID_VALUE = 32'h514E_0100;
  localparam [31:0] STATUS_RESET = 32'd0;
  localparam [31:0] RING_LOG2_RESET = 32'd4;
  localparam [31:0] RING_LOG2_WRITTEN = 32'd9;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg skip_reset;

  // APB
  reg [11:0] apb_paddr = 12'd0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [31:0] apb_pwdata = 32'd0;
  wire [31:0] apb_prdata;
  wire apb_pready;
  wire apb_pslverr;

  // AXI read
  wire [5:0] axi_arid;
  wire [39:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arvalid;
  wire axi_rready;

  // AXI write
  wire [5:0] axi_awid;
  wire [39:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_awvalid;
  wire [255:0] axi_wdata;
  wire [31:0] axi_wstrb;
  wire axi_wlast;
  wire axi_wvalid;
  wire axi_bready;

  wire irq;

  always #(HALF_PERIOD) clk = ~clk;

  // The AXI subordinate never answers, so no transfer completes during the check.
  qn_top #(
      .ARRAY_DIM(ARRAY_DIM)
  ) u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b0),
      .axi_rid    (6'd0),
      .axi_rdata  (256'd0),
      .axi_rresp  (2'd0),
      .axi_rlast  (1'b0),
      .axi_rvalid (1'b0),
      .axi_rready (axi_rready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b0),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (1'b0),
      .axi_bid    (6'd0),
      .axi_bresp  (2'd0),
      .axi_bvalid (1'b0),
      .axi_bready (axi_bready),
      .irq        (irq)
  );

  integer cycle;
  integer unknown;
  integer errors;

  task check;
    input value;
    input [8*16-1:0] name;
    begin
      if (value !== 1'b0 && value !== 1'b1) begin
        unknown = unknown + 1;
        $display("cycle %0d: %0s is not known", cycle, name);
      end
    end
  endtask

  // Address, length and ID fields count only while their valid is high.
  task check_outputs;
    begin
      check(apb_pready, "apb_pready");
      check(apb_pslverr, "apb_pslverr");
      check(axi_arvalid, "axi_arvalid");
      check(axi_rready, "axi_rready");
      check(axi_awvalid, "axi_awvalid");
      check(axi_wvalid, "axi_wvalid");
      check(axi_bready, "axi_bready");
      check(irq, "irq");

      if (axi_arvalid === 1'b1) begin
        check(^axi_arid, "axi_arid");
        check(^axi_araddr, "axi_araddr");
        check(^axi_arlen, "axi_arlen");
        check(^axi_arsize, "axi_arsize");
        check(^axi_arburst, "axi_arburst");
      end
      if (axi_awvalid === 1'b1) begin
        check(^axi_awid, "axi_awid");
        check(^axi_awaddr, "axi_awaddr");
        check(^axi_awlen, "axi_awlen");
        check(^axi_awsize, "axi_awsize");
        check(^axi_awburst, "axi_awburst");
      end
      if (axi_wvalid === 1'b1) begin
        check(^axi_wstrb, "axi_wstrb");
        check(axi_wlast, "axi_wlast");
      end
      if (apb_psel === 1'b1 && apb_penable === 1'b1) check(^apb_prdata, "apb_prdata");
    end
  endtask

  task expect_low;
    input value;
    input [8*16-1:0] name;
    begin
      if (value !== 1'b0) begin
        errors = errors + 1;
        $display("%0s is %b in reset", name, value);
      end
    end
  endtask

  // Two-phase transfer from the falling edge. PREADY is high out of reset, so the access phase
  // ends at the next rising edge, and PRDATA and PSLVERR are sampled just before it.
  task apb_access;
    input [11:0] address;
    input write;
    input [31:0] data;
    input [31:0] expected;
    input expected_error;
    begin
      apb_paddr  = address;
      apb_pwrite = write;
      apb_pwdata = write ? data : 32'd0;
      apb_psel   = 1'b1;
      @(negedge clk);
      cycle = cycle + 1;
      check_outputs;
      apb_penable = 1'b1;
      #(HALF_PERIOD / 2);
      check_outputs;
      if (apb_pready !== 1'b1) begin
        errors = errors + 1;
        $display("%h: apb_pready is %b in the access phase", address, apb_pready);
      end
      if (apb_pslverr !== expected_error) begin
        errors = errors + 1;
        $display("%h: apb_pslverr is %b, expected %b", address, apb_pslverr, expected_error);
      end
      if (!write && apb_prdata !== expected) begin
        errors = errors + 1;
        $display("%h: read %h, expected %h", address, apb_prdata, expected);
      end
      @(negedge clk);
      cycle = cycle + 1;
      apb_psel = 1'b0;
      apb_penable = 1'b0;
      apb_pwrite = 1'b0;
      check_outputs;
    end
  endtask

  initial begin
    unknown = 0;
    errors = 0;
    cycle = 0;
    skip_reset = $test$plusargs("skip_reset");

    // reset, with the outputs of the Reset section low by its end
    if (skip_reset) rst_n = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    if (!skip_reset) begin
      expect_low(apb_pready, "apb_pready");
      expect_low(axi_rready, "axi_rready");
      expect_low(axi_bready, "axi_bready");
      expect_low(axi_arvalid, "axi_arvalid");
      expect_low(axi_awvalid, "axi_awvalid");
      expect_low(axi_wvalid, "axi_wvalid");
    end
    rst_n = 1'b1;

    // every cycle after release, sampled away from the clock edge
    for (cycle = 1; cycle <= CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_outputs;
    end
    cycle = CHECK_CYCLES;

    // Register reads, an unaligned address and a write read back show that the clock reaches
    // the flops, so the pass above is not the work of the asynchronous reset alone.
    apb_access(REG_ID, 1'b0, 32'd0, ID_VALUE, 1'b0);
    apb_access(REG_STATUS, 1'b0, 32'd0, STATUS_RESET, 1'b0);
    apb_access(REG_RING_LOG2, 1'b0, 32'd0, RING_LOG2_RESET, 1'b0);
    apb_access(REG_UNALIGNED, 1'b0, 32'd0, 32'd0, 1'b1);
    apb_access(REG_RING_LOG2, 1'b1, RING_LOG2_WRITTEN, 32'd0, 1'b0);
    apb_access(REG_RING_LOG2, 1'b0, 32'd0, RING_LOG2_WRITTEN, 1'b0);

    if (unknown == 0 && errors == 0) $display("PASS qn_top x start");
    else $display("FAIL qn_top x start: %0d unknown outputs, %0d other errors", unknown, errors);
    $finish;
  end

endmodule
