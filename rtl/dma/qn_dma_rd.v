// DMA read engine for loads and ring fetches
//
// Load bursts from the address generator each take one of 32 slots, and the slot number is the
// ARID, so an R beat finds its slot state by direct index and lands at that slot's next scratchpad
// word. LOAD_CVT beats are rounded to BF16 and the first half of each word waits in a small
// per-slot RAM until its partner beat arrives. Words go through a landing FIFO to the scratchpad
// write port, and every load entry counts its words still to be written so loads complete in order.
// A ring fetch waits in its own slot until the AR register is free, and it is dropped there if
// fetching stops first. qn_regs counts it as busy from ARVALID until its last beat has been handed
// to qn_cmd.
module qn_dma_rd (
    input  wire         clk,
    input  wire         rst_n,
    // load commands
    input  wire         ld_valid,
    output wire         ld_ready,
    input  wire [127:0] ld_cmd,
    input  wire [  2:0] ld_tag,
    output wire         dma_cmd_rd_done,
    output wire [  2:0] dma_cmd_rd_tag,
    output wire [  1:0] dma_cmd_rd_err,
    // ring fetch
    input  wire         cmd_dma_fetch_valid,
    output reg          dma_cmd_fetch_ready,
    input  wire [ 39:0] cmd_dma_fetch_addr,
    input  wire [  3:0] cmd_dma_fetch_beats,
    input  wire         cmd_dma_fetch_on,
    output reg          dma_cmd_fetch_withdraw,
    output reg          dma_regs_fetch_busy,
    output reg          dma_cmd_fetch_valid,
    output reg  [255:0] dma_cmd_fetch_data,
    output reg  [  1:0] dma_cmd_fetch_resp,
    output reg          dma_cmd_fetch_last,
    // AXI read
    output reg  [  5:0] axi_arid,
    output reg  [ 39:0] axi_araddr,
    output reg  [  7:0] axi_arlen,
    output reg  [  2:0] axi_arsize,
    output reg  [  1:0] axi_arburst,
    output reg          axi_arvalid,
    input  wire         axi_arready,
    input  wire [  5:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output reg          axi_rready,
    // scratchpad write port
    output reg          dma_spad_wr_req,
    output wire [ 12:0] dma_spad_wr_addr,
    output wire [255:0] dma_spad_wr_data,
    input  wire         spad_dma_wr_gnt,
    // screening
    output reg          dma_upd_scr_word,
    output reg  [  4:0] dma_upd_scr_nonfinite,
    // status
    output reg  [ 31:0] rd_slot_busy,
    output wire         rd_busy
);

  // shared headers carry more constants than one module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;
  localparam integer ENTRY_W = 3;
  localparam integer COUNT_W = 4;
  localparam integer PEND_W = 10;
  localparam integer SLOT_W = 5;
  localparam integer BEAT_W = 4;
  localparam integer UNIT_LSB = 5;
  localparam integer HALF_W = QN_WORD_W / 2;
  localparam integer FP32_LANES = 8;
  localparam integer BF16_LANES = 16;
  localparam integer NF_W = 5;
  localparam integer LAND_DEPTH = 16;
  localparam integer LAND_CNT_W = 5;
  // Beats that can still reach the landing FIFO after RREADY is computed: the next R handshake,
  // the one after it, and one each in s0, s1 and s2.
  localparam integer LAND_MARGIN = 5;
  localparam [31:0] LAND_OPEN_U = LAND_DEPTH - LAND_MARGIN;
  localparam [LAND_CNT_W-1:0] LAND_OPEN = LAND_OPEN_U[LAND_CNT_W-1:0];
  localparam integer LAND_W = ENTRY_W + QN_SPAD_AW + 1 + NF_W + QN_WORD_W;
  localparam integer START_W = QN_CMD_W + ENTRY_W;
  localparam integer START_DEPTH = 2;
  localparam integer START_CNT_W = $clog2(START_DEPTH + 1);
  localparam integer ID_W = QN_AXI_IDW;
  localparam integer ADDR_W = QN_AXI_AW;
  localparam integer LEN_W = 8;
  localparam integer SIZE_W = 3;
  localparam integer BURST_W = 2;
  localparam integer RESP_W = 2;
  localparam integer FMT_W = QN_F_DMA_FMT_W;
  localparam integer OP_W = QN_F_OP_W;
  localparam integer UNIT_W = ADDR_W - UNIT_LSB;
  localparam integer FP32_W = 32;
  localparam integer BF16_W = 16;
  localparam integer EXP_W = 8;
  localparam integer FP32_EXP_LSB = 23;
  localparam integer BF16_EXP_LSB = 7;
  localparam [SIZE_W-1:0] SIZE_32B = 3'd5;
  localparam [BURST_W-1:0] BURST_INCR = 2'd1;
  localparam [ID_W-1:0] FETCH_ID = QN_FETCH_ID[ID_W-1:0];

  // load entries
  reg                    entry_cvt                              [    0:ENTRIES-1];
  reg  [      FMT_W-1:0] entry_fmt                              [    0:ENTRIES-1];
  reg  [     PEND_W-1:0] entry_pending                          [    0:ENTRIES-1];
  wire [    ENTRY_W-1:0] entry_tail;
  wire [    COUNT_W-1:0] entry_count;
  wire                   entry_full;
  wire [    ENTRIES-1:0] entry_failed;
  reg  [    ENTRIES-1:0] entry_drained;

  // slots
  reg  [ QN_SPAD_AW-1:0] slot_spad                              [0:QN_RD_SLOTS-1];
  reg  [    ENTRY_W-1:0] slot_entry                             [0:QN_RD_SLOTS-1];
  reg                    slot_cvt                               [0:QN_RD_SLOTS-1];
  reg                    slot_screen                            [0:QN_RD_SLOTS-1];
  reg                    slot_fp32                              [0:QN_RD_SLOTS-1];
  reg                    slot_odd                               [0:QN_RD_SLOTS-1];
  reg                    slot_bad                               [0:QN_RD_SLOTS-1];

  // fetch
  reg                    fetch_busy;
  reg                    fetch_pend;
  reg  [     ADDR_W-1:0] fetch_addr;
  reg  [     BEAT_W-1:0] fetch_beats;

  // command intake
  wire                   start_push_ready;
  wire                   start_valid;
  wire [    START_W-1:0] start_data;
  wire                   start_ready;
  // The intake FIFO is only gated by push_ready, so its count is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [START_CNT_W-1:0] start_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [       OP_W-1:0] ld_op = ld_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  assign ld_ready = !entry_full && start_push_ready;
  wire ld_fire = ld_valid && ld_ready;

  qn_fifo #(
      .WIDTH(START_W),
      .DEPTH(START_DEPTH)
  ) u_start_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ld_fire),
      .push_ready(start_push_ready),
      .push_data ({entry_tail, ld_cmd}),
      .pop_valid (start_valid),
      .pop_ready (start_ready),
      .pop_data  (start_data),
      .count     (start_count)
  );

  // address generator and AR issue
  wire                  agen_active;
  wire [   ENTRY_W-1:0] agen_index;
  wire                  burst_valid;
  wire                  burst_ready;
  wire [    UNIT_W-1:0] burst_addr;
  wire [    BEAT_W-1:0] burst_beats;
  wire [    BEAT_W-1:0] burst_words;
  wire [QN_SPAD_AW-1:0] burst_spad;
  wire                  burst_last;

  wire                  agen_abort = agen_active && entry_failed[agen_index];

  qn_dma_agen u_agen (
      .clk         (clk),
      .rst_n       (rst_n),
      .start_valid (start_valid),
      .start_ready (start_ready),
      .start_cmd   (start_data[QN_CMD_W-1:0]),
      .start_index (start_data[QN_CMD_W+:ENTRY_W]),
      .abort       (agen_abort),
      .active      (agen_active),
      .active_index(agen_index),
      .burst_valid (burst_valid),
      .burst_ready (burst_ready),
      .burst_addr  (burst_addr),
      .burst_beats (burst_beats),
      .burst_words (burst_words),
      .burst_spad  (burst_spad),
      .burst_last  (burst_last)
  );

  // lowest free slot
  reg [SLOT_W-1:0] free_slot;
  integer i;
  always @(*) begin
    free_slot = {SLOT_W{1'b0}};
    for (i = QN_RD_SLOTS - 1; i >= 0; i = i - 1) begin
      if (!rd_slot_busy[i]) free_slot = i[SLOT_W-1:0];
    end
  end
  wire              free_any = !(&rd_slot_busy);

  // A load burst does not wait for ARREADY. It goes to the AR register or, while that one is
  // stalled, to a skid register, so ARREADY only steers those two. A ring fetch waits in its slot
  // for a free AR register instead, because until ARVALID rises it can still be dropped.
  reg               ar_skid_valid;
  reg  [  ID_W-1:0] ar_skid_id;
  reg  [ADDR_W-1:0] ar_skid_addr;
  reg  [ LEN_W-1:0] ar_skid_len;

  wire              ar_open = !axi_arvalid || axi_arready;
  wire              fetch_select = !ar_skid_valid && fetch_pend;
  wire              fetch_issue = fetch_select && ar_open && cmd_dma_fetch_on;
  wire              fetch_drop = fetch_pend && !cmd_dma_fetch_on;
  assign burst_ready = !ar_skid_valid && !fetch_pend && free_any && !agen_abort;
  wire              burst_fire = burst_valid && burst_ready;
  wire              ar_issue = fetch_issue || burst_fire;
  wire [  ID_W-1:0] issue_id = fetch_select ? FETCH_ID : {{(ID_W - SLOT_W) {1'b0}}, free_slot};
  wire [ADDR_W-1:0] issue_addr = fetch_select ? fetch_addr : {burst_addr, {UNIT_LSB{1'b0}}};
  wire [BEAT_W-1:0] issue_beats = fetch_select ? fetch_beats : burst_beats;
  wire [ LEN_W-1:0] issue_len = {{(LEN_W - BEAT_W) {1'b0}}, issue_beats - 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_arvalid   <= 1'b0;
      ar_skid_valid <= 1'b0;
      axi_arsize    <= SIZE_32B;
      axi_arburst   <= BURST_INCR;
    end else begin
      if (ar_open) axi_arvalid <= ar_skid_valid || ar_issue;
      if (ar_open) ar_skid_valid <= 1'b0;
      else if (ar_issue) ar_skid_valid <= 1'b1;
      axi_arsize  <= SIZE_32B;
      axi_arburst <= BURST_INCR;
    end
  end

  always @(posedge clk) begin
    if (ar_open && ar_skid_valid) begin
      axi_arid   <= ar_skid_id;
      axi_araddr <= ar_skid_addr;
      axi_arlen  <= ar_skid_len;
    end else if (ar_open && ar_issue) begin
      axi_arid   <= issue_id;
      axi_araddr <= issue_addr;
      axi_arlen  <= issue_len;
    end
    if (!ar_open && ar_issue) begin
      ar_skid_id   <= issue_id;
      ar_skid_addr <= issue_addr;
      ar_skid_len  <= issue_len;
    end
  end

  // R intake (s0)
  reg                   r_valid_s0;
  reg  [      ID_W-1:0] r_id_s0;
  reg  [ QN_WORD_W-1:0] r_data_s0;
  reg  [    RESP_W-1:0] r_resp_s0;
  reg                   r_last_s0;
  wire [LAND_CNT_W-1:0] land_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_rready <= 1'b0;
      r_valid_s0 <= 1'b0;
    end else begin
      axi_rready <= (land_count <= LAND_OPEN);
      r_valid_s0 <= axi_rvalid && axi_rready;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid && axi_rready) begin
      r_id_s0   <= axi_rid;
      r_data_s0 <= axi_rdata;
      r_resp_s0 <= axi_rresp;
      r_last_s0 <= axi_rlast;
    end
  end

  // slot lookup and conversion (s1)
  wire                  fetch_beat_s1 = r_valid_s0 && (r_id_s0 == FETCH_ID);
  wire                  load_beat_s1 = r_valid_s0 && (r_id_s0 != FETCH_ID);
  wire [    SLOT_W-1:0] slot_s1 = r_id_s0[SLOT_W-1:0];
  wire [QN_SPAD_AW-1:0] spad_s1 = slot_spad[slot_s1];
  wire [   ENTRY_W-1:0] entry_s1 = slot_entry[slot_s1];
  wire                  cvt_s1 = slot_cvt[slot_s1];
  wire                  odd_s1 = slot_odd[slot_s1];
  wire                  error_s1 = r_resp_s0[1];
  wire                  word_s1 = load_beat_s1 && (!cvt_s1 || odd_s1);
  wire                  write_s1 = word_s1 && !error_s1 && !(cvt_s1 && slot_bad[slot_s1]);
  wire                  drop_s1 = word_s1 && !write_s1;

  wire [    HALF_W-1:0] rounded_s1;
  genvar lane;
  generate
    for (lane = 0; lane < FP32_LANES; lane = lane + 1) begin : g_round
      qn_f32_to_bf16 u_round (
          .in_value (r_data_s0[FP32_W*lane+:FP32_W]),
          .out_value(rounded_s1[BF16_W*lane+:BF16_W])
      );
    end
  endgenerate

  // First halves of LOAD_CVT words wait here, one entry per slot. The partner beat arrives at
  // least one cycle later on the same ID, so its read always sees the write.
  wire [HALF_W-1:0] half_rdata;
  qn_ram_sp #(
      .AW(SLOT_W),
      .DW(HALF_W)
  ) u_half_ram (
      .clk  (clk),
      .ce   (load_beat_s1 && cvt_s1),
      .we   (!odd_s1),
      .addr (slot_s1),
      .wdata(rounded_s1),
      .rdata(half_rdata)
  );

  // fetch beats go straight back
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dma_cmd_fetch_valid <= 1'b0;
    else dma_cmd_fetch_valid <= fetch_beat_s1;
  end

  always @(posedge clk) begin
    if (fetch_beat_s1) begin
      dma_cmd_fetch_data <= r_data_s0;
      dma_cmd_fetch_resp <= r_resp_s0;
      dma_cmd_fetch_last <= r_last_s0;
    end
  end

  // word assembly and screening (s2)
  reg                  write_s2;
  reg [QN_SPAD_AW-1:0] spad_s2;
  reg [   ENTRY_W-1:0] entry_s2;
  reg                  cvt_s2;
  reg                  screen_s2;
  reg                  fp32_s2;
  reg [ QN_WORD_W-1:0] data_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_s2 <= 1'b0;
    else write_s2 <= write_s1;
  end

  always @(posedge clk) begin
    if (write_s1) begin
      spad_s2                     <= spad_s1;
      entry_s2                    <= entry_s1;
      cvt_s2                      <= cvt_s1;
      screen_s2                   <= slot_screen[slot_s1];
      fp32_s2                     <= slot_fp32[slot_s1];
      data_s2[HALF_W-1:0]         <= r_data_s0[HALF_W-1:0];
      data_s2[QN_WORD_W-1:HALF_W] <= cvt_s1 ? rounded_s1 : r_data_s0[QN_WORD_W-1:HALF_W];
    end
  end

  wire [QN_WORD_W-1:0] word_s2 = cvt_s2 ? {data_s2[QN_WORD_W-1:HALF_W], half_rdata} : data_s2;

  // values with an all-ones exponent
  reg [NF_W-1:0] nonfinite_s2;
  integer k;
  always @(*) begin
    nonfinite_s2 = {NF_W{1'b0}};
    if (fp32_s2) begin
      for (k = 0; k < FP32_LANES; k = k + 1)
      nonfinite_s2 = nonfinite_s2 + {{(NF_W - 1) {1'b0}}, &word_s2[FP32_W*k+FP32_EXP_LSB+:EXP_W]};
    end else begin
      for (k = 0; k < BF16_LANES; k = k + 1)
      nonfinite_s2 = nonfinite_s2 + {{(NF_W - 1) {1'b0}}, &word_s2[BF16_W*k+BF16_EXP_LSB+:EXP_W]};
    end
  end

  // Landing FIFO and scratchpad write port. The FIFO reads a word out on its pop, so its output
  // is the write port register.
  wire               land_valid;
  wire               land_ready;
  // The RREADY margin keeps the landing FIFO from filling, so push_ready is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire               land_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRY_W-1:0] wr_entry;
  wire               wr_screen;
  wire [   NF_W-1:0] wr_nonfinite;

  qn_fifo_rf #(
      .WIDTH(LAND_W),
      .DEPTH(LAND_DEPTH)
  ) u_land_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_s2),
      .push_ready(land_push_ready),
      .push_data ({entry_s2, spad_s2, screen_s2, nonfinite_s2, word_s2}),
      .pop_valid (land_valid),
      .pop_ready (land_ready),
      .out_data  ({wr_entry, dma_spad_wr_addr, wr_screen, wr_nonfinite, dma_spad_wr_data}),
      .count     (land_count)
  );

  reg                retire_s1;
  reg  [ENTRY_W-1:0] retire_entry_s1;

  wire               wr_grant = dma_spad_wr_req && spad_dma_wr_gnt;
  assign land_ready = !dma_spad_wr_req || spad_dma_wr_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_spad_wr_req       <= 1'b0;
      retire_s1             <= 1'b0;
      dma_upd_scr_word      <= 1'b0;
      dma_upd_scr_nonfinite <= {NF_W{1'b0}};
    end else begin
      if (land_ready) dma_spad_wr_req <= land_valid;
      retire_s1             <= wr_grant;
      dma_upd_scr_word      <= wr_grant && wr_screen;
      dma_upd_scr_nonfinite <= (wr_grant && wr_screen) ? wr_nonfinite : {NF_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (wr_grant) retire_entry_s1 <= wr_entry;
  end

  // slot and entry state
  wire fetch_take = cmd_dma_fetch_valid && dma_cmd_fetch_ready;
  wire fetch_end = fetch_beat_s1 && r_last_s0;

  wire [FMT_W-1:0] issue_fmt = entry_fmt[agen_index];
  wire issue_cvt = entry_cvt[agen_index];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_slot_busy <= {QN_RD_SLOTS{1'b0}};
    end else begin
      if (load_beat_s1 && r_last_s0) rd_slot_busy[slot_s1] <= 1'b0;
      if (burst_fire) rd_slot_busy[free_slot] <= 1'b1;
    end
  end

  // slot state
  always @(posedge clk) begin
    if (burst_fire) begin
      slot_spad[free_slot]   <= burst_spad;
      slot_entry[free_slot]  <= agen_index;
      slot_cvt[free_slot]    <= issue_cvt;
      slot_screen[free_slot] <= (issue_fmt != QN_FMT_RAW);
      slot_fp32[free_slot]   <= (issue_fmt == QN_FMT_FP32) && !issue_cvt;
      slot_odd[free_slot]    <= 1'b0;
      slot_bad[free_slot]    <= 1'b0;
    end
    if (load_beat_s1) begin
      if (word_s1) slot_spad[slot_s1] <= spad_s1 + 1'b1;
      if (cvt_s1) begin
        slot_odd[slot_s1] <= !odd_s1;
        slot_bad[slot_s1] <= !odd_s1 && error_s1;
      end
    end
  end

  // entry fields
  always @(posedge clk) begin
    if (ld_fire) begin
      entry_cvt[entry_tail] <= (ld_op == QN_OP_LOAD_CVT);
      entry_fmt[entry_tail] <= ld_cmd[QN_F_DMA_FMT_LSB+:QN_F_DMA_FMT_W];
    end
  end

  // words still to be written per entry
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) entry_pending[e] <= {PEND_W{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_pending[e] <= entry_pending[e]
            + ((burst_fire && agen_index == e[ENTRY_W-1:0]) ?
               {{(PEND_W - BEAT_W) {1'b0}}, burst_words} : {PEND_W{1'b0}})
            - {{(PEND_W - 1) {1'b0}}, drop_s1 && (entry_s1 == e[ENTRY_W-1:0])}
            - {{(PEND_W - 1) {1'b0}}, retire_s1 && (retire_entry_s1 == e[ENTRY_W-1:0])};
      end
      if (ld_fire) entry_pending[entry_tail] <= {PEND_W{1'b0}};
    end
  end

  integer d;
  always @(*) begin
    for (d = 0; d < ENTRIES; d = d + 1) entry_drained[d] = (entry_pending[d] == {PEND_W{1'b0}});
  end

  // completion in order
  qn_dma_retire #(
      .ENTRIES(ENTRIES),
      .TAG_W  (QN_TAG_W)
  ) u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (ld_fire),
      .push_tag     (ld_tag),
      .tail         (entry_tail),
      .count        (entry_count),
      .full         (entry_full),
      .issued_valid ((burst_fire && burst_last) || agen_abort),
      .issued_entry (agen_index),
      .error_valid  (load_beat_s1 && error_s1),
      .error_entry  (entry_s1),
      .error_resp   (r_resp_s0),
      .entry_failed (entry_failed),
      .entry_drained(entry_drained),
      .done         (dma_cmd_rd_done),
      .done_tag     (dma_cmd_rd_tag),
      .done_err     (dma_cmd_rd_err)
  );

  // fetch request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy             <= 1'b0;
      fetch_pend             <= 1'b0;
      dma_cmd_fetch_ready    <= 1'b0;
      dma_cmd_fetch_withdraw <= 1'b0;
      dma_regs_fetch_busy    <= 1'b0;
    end else begin
      if (fetch_take) fetch_busy <= 1'b1;
      else if (fetch_end || fetch_drop) fetch_busy <= 1'b0;
      if (fetch_take) fetch_pend <= 1'b1;
      else if (fetch_issue || fetch_drop) fetch_pend <= 1'b0;
      if (fetch_issue) dma_regs_fetch_busy <= 1'b1;
      else if (dma_cmd_fetch_valid && dma_cmd_fetch_last) dma_regs_fetch_busy <= 1'b0;
      dma_cmd_fetch_ready    <= !fetch_take && !(fetch_busy && !fetch_end && !fetch_drop);
      dma_cmd_fetch_withdraw <= fetch_drop;
    end
  end

  always @(posedge clk) begin
    if (fetch_take) begin
      fetch_addr  <= cmd_dma_fetch_addr;
      fetch_beats <= cmd_dma_fetch_beats;
    end
  end

  assign rd_busy = (entry_count != 0) || fetch_busy;

endmodule
