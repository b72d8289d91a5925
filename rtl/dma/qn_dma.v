// DMA unit
//
// The DMA takes LOAD, LOAD_CVT, STORE and STORE_CVT commands in order, holds back a command whose
// memory hull meets an unfinished command of the other direction, and hands the rest to a read
// engine and a write engine that run side by side. The read engine also serves ring fetches and
// the write engine health records. Loads complete in order among loads and stores among stores.
module qn_dma (
    input  wire         clk,
    input  wire         rst_n,
    // AXI read address
    output wire [  5:0] axi_arid,
    output wire [ 39:0] axi_araddr,
    output wire [  7:0] axi_arlen,
    output wire [  2:0] axi_arsize,
    output wire [  1:0] axi_arburst,
    output wire         axi_arvalid,
    input  wire         axi_arready,
    // AXI read data
    input  wire [  5:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output wire         axi_rready,
    // AXI write address
    output wire [  5:0] axi_awid,
    output wire [ 39:0] axi_awaddr,
    output wire [  7:0] axi_awlen,
    output wire [  2:0] axi_awsize,
    output wire [  1:0] axi_awburst,
    output wire         axi_awvalid,
    input  wire         axi_awready,
    // AXI write data
    output wire [255:0] axi_wdata,
    output wire [ 31:0] axi_wstrb,
    output wire         axi_wlast,
    output wire         axi_wvalid,
    input  wire         axi_wready,
    // AXI write response
    input  wire [  5:0] axi_bid,
    input  wire [  1:0] axi_bresp,
    input  wire         axi_bvalid,
    output wire         axi_bready,
    // dispatch
    input  wire         cmd_dma_valid,
    output wire         dma_cmd_ready,
    input  wire [127:0] cmd_dma_cmd,
    input  wire [  2:0] cmd_dma_tag,
    // completion
    output wire         dma_cmd_rd_done,
    output wire [  2:0] dma_cmd_rd_tag,
    output wire [  1:0] dma_cmd_rd_err,
    output wire         dma_cmd_wr_done,
    output wire [  2:0] dma_cmd_wr_tag,
    output wire [  1:0] dma_cmd_wr_err,
    // ring fetch
    input  wire         cmd_dma_fetch_valid,
    output wire         dma_cmd_fetch_ready,
    input  wire [ 39:0] cmd_dma_fetch_addr,
    input  wire [  3:0] cmd_dma_fetch_beats,
    input  wire         regs_dma_enable,
    input  wire         cmd_dma_fetch_run,
    output wire         dma_cmd_fetch_withdraw,
    output wire         dma_regs_fetch_busy,
    output wire         dma_cmd_fetch_valid,
    output wire [255:0] dma_cmd_fetch_data,
    output wire [  1:0] dma_cmd_fetch_resp,
    output wire         dma_cmd_fetch_last,
    // health record
    input  wire         upd_dma_rec_valid,
    output wire         dma_upd_rec_ready,
    input  wire [ 39:0] upd_dma_rec_addr,
    input  wire [255:0] upd_dma_rec_data,
    output wire         dma_upd_rec_done,
    output wire [  1:0] dma_upd_rec_err,
    // scratchpad read port
    output wire         dma_spad_rd_req,
    output wire [ 12:0] dma_spad_rd_addr,
    input  wire         spad_dma_rd_gnt,
    input  wire         spad_dma_rd_valid,
    input  wire [255:0] spad_dma_rd_data,
    // scratchpad write port
    output wire         dma_spad_wr_req,
    output wire [ 12:0] dma_spad_wr_addr,
    output wire [255:0] dma_spad_wr_data,
    input  wire         spad_dma_wr_gnt,
    // screening
    output wire         dma_upd_scr_word,
    output wire [  4:0] dma_upd_scr_nonfinite,
    // drain
    output reg          dma_idle
);

  wire         ld_valid;
  wire         ld_ready;
  wire         st_valid;
  wire         st_ready;
  wire [127:0] hazard_cmd;
  wire [  2:0] hazard_tag;
  wire         hazard_busy;
  wire         rd_busy;

  // slot and burst state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 31:0] rd_slot_busy;
  wire [  4:0] wr_outstanding;
  /* verilator lint_on UNUSEDSIGNAL */
  wire         wr_busy;

  // Fetching on, formed from ENABLE here as the command processor forms it for its own side of
  // the handshake. The request comes from a flop, so neither unit has a path from input to output.
  wire         fetch_on = regs_dma_enable && cmd_dma_fetch_run;
  wire         fetch_valid = cmd_dma_fetch_valid && fetch_on;

  qn_dma_hazard u_hazard (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_dma_valid(cmd_dma_valid),
      .dma_cmd_ready(dma_cmd_ready),
      .cmd_dma_cmd  (cmd_dma_cmd),
      .cmd_dma_tag  (cmd_dma_tag),
      .ld_valid     (ld_valid),
      .ld_ready     (ld_ready),
      .st_valid     (st_valid),
      .st_ready     (st_ready),
      .hazard_cmd   (hazard_cmd),
      .hazard_tag   (hazard_tag),
      .ld_done      (dma_cmd_rd_done),
      .st_done      (dma_cmd_wr_done),
      .hazard_busy  (hazard_busy)
  );

  qn_dma_rd u_rd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ld_valid              (ld_valid),
      .ld_ready              (ld_ready),
      .ld_cmd                (hazard_cmd),
      .ld_tag                (hazard_tag),
      .dma_cmd_rd_done       (dma_cmd_rd_done),
      .dma_cmd_rd_tag        (dma_cmd_rd_tag),
      .dma_cmd_rd_err        (dma_cmd_rd_err),
      .cmd_dma_fetch_valid   (fetch_valid),
      .dma_cmd_fetch_ready   (dma_cmd_fetch_ready),
      .cmd_dma_fetch_addr    (cmd_dma_fetch_addr),
      .cmd_dma_fetch_beats   (cmd_dma_fetch_beats),
      .cmd_dma_fetch_on      (fetch_on),
      .dma_cmd_fetch_withdraw(dma_cmd_fetch_withdraw),
      .dma_regs_fetch_busy   (dma_regs_fetch_busy),
      .dma_cmd_fetch_valid   (dma_cmd_fetch_valid),
      .dma_cmd_fetch_data    (dma_cmd_fetch_data),
      .dma_cmd_fetch_resp    (dma_cmd_fetch_resp),
      .dma_cmd_fetch_last    (dma_cmd_fetch_last),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (axi_arready),
      .axi_rid               (axi_rid),
      .axi_rdata             (axi_rdata),
      .axi_rresp             (axi_rresp),
      .axi_rlast             (axi_rlast),
      .axi_rvalid            (axi_rvalid),
      .axi_rready            (axi_rready),
      .dma_spad_wr_req       (dma_spad_wr_req),
      .dma_spad_wr_addr      (dma_spad_wr_addr),
      .dma_spad_wr_data      (dma_spad_wr_data),
      .spad_dma_wr_gnt       (spad_dma_wr_gnt),
      .dma_upd_scr_word      (dma_upd_scr_word),
      .dma_upd_scr_nonfinite (dma_upd_scr_nonfinite),
      .rd_slot_busy          (rd_slot_busy),
      .rd_busy               (rd_busy)
  );

  qn_dma_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .st_valid         (st_valid),
      .st_ready         (st_ready),
      .st_cmd           (hazard_cmd),
      .st_tag           (hazard_tag),
      .dma_cmd_wr_done  (dma_cmd_wr_done),
      .dma_cmd_wr_tag   (dma_cmd_wr_tag),
      .dma_cmd_wr_err   (dma_cmd_wr_err),
      .upd_dma_rec_valid(upd_dma_rec_valid),
      .dma_upd_rec_ready(dma_upd_rec_ready),
      .upd_dma_rec_addr (upd_dma_rec_addr),
      .upd_dma_rec_data (upd_dma_rec_data),
      .dma_upd_rec_done (dma_upd_rec_done),
      .dma_upd_rec_err  (dma_upd_rec_err),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .dma_spad_rd_req  (dma_spad_rd_req),
      .dma_spad_rd_addr (dma_spad_rd_addr),
      .spad_dma_rd_gnt  (spad_dma_rd_gnt),
      .spad_dma_rd_valid(spad_dma_rd_valid),
      .spad_dma_rd_data (spad_dma_rd_data),
      .wr_outstanding   (wr_outstanding),
      .wr_busy          (wr_busy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_idle <= 1'b0;
    else
      dma_idle <= !hazard_busy && !rd_busy && !wr_busy && !(cmd_dma_valid && dma_cmd_ready) &&
                  !(fetch_valid && dma_cmd_fetch_ready) &&
                  !(upd_dma_rec_valid && dma_upd_rec_ready);
  end

endmodule
