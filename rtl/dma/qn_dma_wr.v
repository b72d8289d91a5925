// DMA write engine for stores and health records
//
// Store bursts from the address generator are committed when their AW is loaded, and at that point
// they are queued three ways: for the scratchpad reads, for the W beats and for the B responses.
// Scratchpad reads are throttled by credits so the W data FIFO never overflows, STORE_CVT words are
// widened into two FP32 beats, and a health record is a one-beat burst whose data comes from its
// own register. Every write uses one ID, so B responses return in AW order.
module qn_dma_wr (
    input  wire         clk,
    input  wire         rst_n,
    // store commands
    input  wire         st_valid,
    output wire         st_ready,
    input  wire [127:0] st_cmd,
    input  wire [  2:0] st_tag,
    output wire         dma_cmd_wr_done,
    output wire [  2:0] dma_cmd_wr_tag,
    output wire [  1:0] dma_cmd_wr_err,
    // health record
    input  wire         upd_dma_rec_valid,
    output reg          dma_upd_rec_ready,
    input  wire [ 39:0] upd_dma_rec_addr,
    input  wire [255:0] upd_dma_rec_data,
    output reg          dma_upd_rec_done,
    output reg  [  1:0] dma_upd_rec_err,
    // AXI write
    output reg  [  5:0] axi_awid,
    output reg  [ 39:0] axi_awaddr,
    output reg  [  7:0] axi_awlen,
    output reg  [  2:0] axi_awsize,
    output reg  [  1:0] axi_awburst,
    output reg          axi_awvalid,
    input  wire         axi_awready,
    output reg  [255:0] axi_wdata,
    output reg  [ 31:0] axi_wstrb,
    output reg          axi_wlast,
    output reg          axi_wvalid,
    input  wire         axi_wready,
    // every write uses one ID, so BID carries nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  5:0] axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] axi_bresp,
    input  wire         axi_bvalid,
    output reg          axi_bready,
    // scratchpad read port
    output reg          dma_spad_rd_req,
    output reg  [ 12:0] dma_spad_rd_addr,
    input  wire         spad_dma_rd_gnt,
    input  wire         spad_dma_rd_valid,
    input  wire [255:0] spad_dma_rd_data,
    // status
    output reg  [  4:0] wr_outstanding,
    output wire         wr_busy
);

  // shared headers carry more constants than one module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;
  localparam integer ENTRY_W = 3;
  localparam integer COUNT_W = 4;
  localparam integer OUT_W = 5;
  localparam integer BEAT_W = 4;
  localparam integer UNIT_LSB = 5;
  localparam integer HALF_W = QN_WORD_W / 2;
  localparam integer FP32_LANES = 8;
  localparam integer DATA_DEPTH = 16;
  localparam integer CREDIT_W = 5;
  localparam integer BURST_DEPTH = QN_WR_OUTSTANDING;
  localparam integer START_W = QN_CMD_W + ENTRY_W;
  localparam integer READ_W = QN_SPAD_AW + BEAT_W;
  localparam integer BEATS_W = 1 + 1 + BEAT_W;
  localparam integer RESP_W = 1 + ENTRY_W;
  localparam integer START_DEPTH = 2;
  localparam integer START_CNT_W = $clog2(START_DEPTH + 1);
  localparam integer BURST_CNT_W = $clog2(BURST_DEPTH + 1);
  localparam integer DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam integer ID_W = QN_AXI_IDW;
  localparam integer ADDR_W = QN_AXI_AW;
  localparam integer LEN_W = 8;
  localparam integer SIZE_W = 3;
  localparam integer BURST_W = 2;
  localparam integer BRESP_W = 2;
  localparam integer UNIT_W = ADDR_W - UNIT_LSB;
  localparam integer FP32_W = 32;
  localparam integer BF16_W = 16;
  localparam integer BF16_MANT_W = 7;
  localparam integer EXP_W = 8;
  localparam [SIZE_W-1:0] SIZE_32B = 3'd5;
  localparam [BURST_W-1:0] BURST_INCR = 2'd1;
  localparam [ID_W-1:0] WRITE_ID = QN_WR_ID[ID_W-1:0];
  localparam [BEAT_W-1:0] RECORD_BEATS = 1;
  localparam [EXP_W-1:0] EXP_ONES = {EXP_W{1'b1}};
  localparam [31:0] OUT_LIMIT_U = QN_WR_OUTSTANDING;
  localparam [31:0] CREDIT_FULL_U = DATA_DEPTH;
  localparam [OUT_W-1:0] OUT_LIMIT = OUT_LIMIT_U[OUT_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_FULL = CREDIT_FULL_U[CREDIT_W-1:0];

  // store entries
  reg  [      OUT_W-1:0] entry_bursts     [0:ENTRIES-1];
  wire [    ENTRY_W-1:0] entry_tail;
  wire [    COUNT_W-1:0] entry_count;
  wire                   entry_full;
  wire [    ENTRIES-1:0] entry_failed;
  reg  [    ENTRIES-1:0] entry_drained;

  // health record
  reg                    rec_busy;
  reg                    rec_pend;
  reg  [     ADDR_W-1:0] rec_addr;
  reg  [  QN_WORD_W-1:0] rec_data;

  // command intake
  wire                   start_push_ready;
  wire                   start_valid;
  wire [    START_W-1:0] start_data;
  wire                   start_ready;
  // The intake FIFO is only gated by push_ready, so its count is left open.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [START_CNT_W-1:0] start_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign st_ready = !entry_full && start_push_ready;
  wire st_fire = st_valid && st_ready;

  qn_fifo #(
      .WIDTH(START_W),
      .DEPTH(START_DEPTH)
  ) u_start_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(st_fire),
      .push_ready(start_push_ready),
      .push_data ({entry_tail, st_cmd}),
      .pop_valid (start_valid),
      .pop_ready (start_ready),
      .pop_data  (start_data),
      .count     (start_count)
  );

  // address generator
  wire                  agen_active;
  wire [   ENTRY_W-1:0] agen_index;
  wire                  burst_valid;
  wire                  burst_ready;
  wire [    UNIT_W-1:0] burst_addr;
  wire [    BEAT_W-1:0] burst_beats;
  wire [    BEAT_W-1:0] burst_words;
  wire [QN_SPAD_AW-1:0] burst_spad;
  wire                  burst_last;
  wire                  burst_cvt = (burst_words != burst_beats);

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

  // AW issue does not wait for AWREADY. An issued request goes to the AW register or, while
  // that one is stalled, to a skid register, so AWREADY only steers those two.
  reg               aw_skid_valid;
  reg  [ADDR_W-1:0] aw_skid_addr;
  reg  [ LEN_W-1:0] aw_skid_len;

  wire              aw_open = !axi_awvalid || axi_awready;
  wire              aw_room = !aw_skid_valid && (wr_outstanding != OUT_LIMIT);
  wire              rec_issue = aw_room && rec_pend;
  assign burst_ready = aw_room && !rec_pend && !agen_abort;
  wire store_issue = burst_valid && burst_ready;
  wire aw_issue = rec_issue || store_issue;
  wire [ADDR_W-1:0] issue_addr = rec_issue ? rec_addr : {burst_addr, {UNIT_LSB{1'b0}}};
  wire [ LEN_W-1:0] issue_len = rec_issue ? {LEN_W{1'b0}} :
      {{(LEN_W - BEAT_W) {1'b0}}, burst_beats - 1'b1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_awvalid   <= 1'b0;
      aw_skid_valid <= 1'b0;
      axi_awid      <= WRITE_ID;
      axi_awsize    <= SIZE_32B;
      axi_awburst   <= BURST_INCR;
    end else begin
      if (aw_open) axi_awvalid <= aw_skid_valid || aw_issue;
      if (aw_open) aw_skid_valid <= 1'b0;
      else if (aw_issue) aw_skid_valid <= 1'b1;
      axi_awid    <= WRITE_ID;
      axi_awsize  <= SIZE_32B;
      axi_awburst <= BURST_INCR;
    end
  end

  always @(posedge clk) begin
    if (aw_open && aw_skid_valid) begin
      axi_awaddr <= aw_skid_addr;
      axi_awlen  <= aw_skid_len;
    end else if (aw_open && aw_issue) begin
      axi_awaddr <= issue_addr;
      axi_awlen  <= issue_len;
    end
    if (!aw_open && aw_issue) begin
      aw_skid_addr <= issue_addr;
      aw_skid_len  <= issue_len;
    end
  end

  // BREADY has its own flop, so the port is not part of the reset tree. It rises at the first
  // clock edge after release, long before the first B can return, and then stays high.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_bready <= 1'b0;
    else axi_bready <= 1'b1;
  end

  // B responses are registered before use, which keeps BVALID off the entry counters
  reg                b_fire;
  reg  [BRESP_W-1:0] b_resp;
  wire               b_take = axi_bvalid && axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_fire <= 1'b0;
    else b_fire <= b_take;
  end

  always @(posedge clk) begin
    if (b_take) b_resp <= axi_bresp;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_outstanding <= {OUT_W{1'b0}};
    else
      wr_outstanding <= wr_outstanding + {{(OUT_W - 1) {1'b0}}, aw_issue}
                           - {{(OUT_W - 1) {1'b0}}, b_fire};
  end

  // burst queues
  wire                   read_valid;
  wire                   read_ready;
  wire [     READ_W-1:0] read_data;
  wire                   beats_valid;
  wire                   beats_ready;
  wire [    BEATS_W-1:0] beats_data;
  wire [     RESP_W-1:0] resp_data;

  // Each queue holds one entry per outstanding burst and is as deep as the outstanding limit, so
  // none of them can overflow, and a B always finds its entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   read_push_ready;
  wire [BURST_CNT_W-1:0] read_count;
  wire                   beats_push_ready;
  wire [BURST_CNT_W-1:0] beats_count;
  wire                   resp_valid;
  wire                   resp_push_ready;
  wire [BURST_CNT_W-1:0] resp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qn_fifo #(
      .WIDTH(READ_W),
      .DEPTH(BURST_DEPTH)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(store_issue),
      .push_ready(read_push_ready),
      .push_data ({burst_spad, burst_words}),
      .pop_valid (read_valid),
      .pop_ready (read_ready),
      .pop_data  (read_data),
      .count     (read_count)
  );

  qn_fifo #(
      .WIDTH(BEATS_W),
      .DEPTH(BURST_DEPTH)
  ) u_beats_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_issue),
      .push_ready(beats_push_ready),
      .push_data ({rec_issue, burst_cvt && !rec_issue, rec_issue ? RECORD_BEATS : burst_beats}),
      .pop_valid (beats_valid),
      .pop_ready (beats_ready),
      .pop_data  (beats_data),
      .count     (beats_count)
  );

  qn_fifo #(
      .WIDTH(RESP_W),
      .DEPTH(BURST_DEPTH)
  ) u_resp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_issue),
      .push_ready(resp_push_ready),
      .push_data ({rec_issue, agen_index}),
      .pop_valid (resp_valid),
      .pop_ready (b_fire),
      .pop_data  (resp_data),
      .count     (resp_count)
  );

  // scratchpad reads
  reg [QN_SPAD_AW-1:0] seq_addr;
  reg [BEAT_W-1:0] seq_left;
  reg [CREDIT_W-1:0] credit;
  wire data_pop;

  wire rd_open = !dma_spad_rd_req || spad_dma_rd_gnt;
  wire seq_more = (seq_left != {BEAT_W{1'b0}});
  wire read_issue = rd_open && (seq_more || read_valid) && (credit != {CREDIT_W{1'b0}});
  assign read_ready = read_issue && !seq_more;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_spad_rd_req <= 1'b0;
      seq_left        <= {BEAT_W{1'b0}};
      credit          <= CREDIT_FULL;
    end else begin
      if (rd_open) dma_spad_rd_req <= read_issue;
      if (read_issue) seq_left <= seq_more ? seq_left - 1'b1 : read_data[BEAT_W-1:0] - 1'b1;
      credit <= credit - {{(CREDIT_W - 1) {1'b0}}, read_issue}
                + {{(CREDIT_W - 1) {1'b0}}, data_pop};
    end
  end

  always @(posedge clk) begin
    if (read_issue) begin
      dma_spad_rd_addr <= seq_more ? seq_addr : read_data[BEAT_W+:QN_SPAD_AW];
      seq_addr         <= (seq_more ? seq_addr : read_data[BEAT_W+:QN_SPAD_AW]) + 1'b1;
    end
  end

  // W data FIFO
  wire                  data_valid;
  wire [ QN_WORD_W-1:0] data_word;
  // Credits reserve a FIFO entry for every read in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  data_push_ready;
  wire [DATA_CNT_W-1:0] data_count;
  /* verilator lint_on UNUSEDSIGNAL */

  qn_fifo #(
      .WIDTH(QN_WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spad_dma_rd_valid),
      .push_ready(data_push_ready),
      .push_data (spad_dma_rd_data),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_word),
      .count     (data_count)
  );

  // W beats
  reg [BEAT_W-1:0] w_beat;
  reg [OUT_W-1:0] w_bursts_open;
  wire beats_rec = beats_data[BEATS_W-1];
  wire beats_cvt = beats_data[BEATS_W-2];
  wire [BEAT_W-1:0] beats_len = beats_data[BEAT_W-1:0];
  wire w_first = (w_beat == {BEAT_W{1'b0}});
  wire w_last = (w_beat == beats_len - 1'b1);
  wire aw_fire = axi_awvalid && axi_awready;

  // W waits for the handshake of its own AW. AXI allows W first, but many interconnects do not.
  wire w_go = (!axi_wvalid || axi_wready) && beats_valid && (beats_rec || data_valid) &&
              (!w_first || (w_bursts_open != {OUT_W{1'b0}}));
  assign beats_ready = w_go && w_last;
  assign data_pop = w_go && !beats_rec && (!beats_cvt || w_beat[0]);

  // widen BF16 lanes of one half word
  wire [HALF_W-1:0] w_half = w_beat[0] ? data_word[QN_WORD_W-1:HALF_W] : data_word[HALF_W-1:0];
  reg [QN_WORD_W-1:0] w_wide;
  integer k;
  always @(*) begin
    for (k = 0; k < FP32_LANES; k = k + 1) begin
      if (w_half[BF16_W*k+BF16_MANT_W+:EXP_W] == EXP_ONES &&
          w_half[BF16_W*k+:BF16_MANT_W] != {BF16_MANT_W{1'b0}}) begin
        w_wide[FP32_W*k+:FP32_W] = QN_FP32_QNAN;
      end else begin
        w_wide[FP32_W*k+:FP32_W] = {w_half[BF16_W*k+:BF16_W], {(FP32_W - BF16_W) {1'b0}}};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_wvalid    <= 1'b0;
      axi_wstrb     <= {QN_AXI_STRBW{1'b1}};
      w_beat        <= {BEAT_W{1'b0}};
      w_bursts_open <= {OUT_W{1'b0}};
    end else begin
      if (!axi_wvalid || axi_wready) axi_wvalid <= w_go;
      axi_wstrb <= {QN_AXI_STRBW{1'b1}};
      if (w_go) w_beat <= w_last ? {BEAT_W{1'b0}} : w_beat + 1'b1;
      w_bursts_open <= w_bursts_open + {{(OUT_W - 1) {1'b0}}, aw_fire}
                       - {{(OUT_W - 1) {1'b0}}, w_go && w_first};
    end
  end

  always @(posedge clk) begin
    if (w_go) begin
      axi_wlast <= w_last;
      axi_wdata <= beats_rec ? rec_data : (beats_cvt ? w_wide : data_word);
    end
  end

  // B attribution
  wire               b_rec = resp_data[RESP_W-1];
  wire [ENTRY_W-1:0] b_entry = resp_data[ENTRY_W-1:0];
  wire               b_error = b_resp[1];

  // health record
  wire               rec_take = upd_dma_rec_valid && dma_upd_rec_ready;
  wire               rec_end = b_fire && b_rec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_busy          <= 1'b0;
      rec_pend          <= 1'b0;
      dma_upd_rec_ready <= 1'b0;
      dma_upd_rec_done  <= 1'b0;
      dma_upd_rec_err   <= 2'b00;
    end else begin
      if (rec_take) rec_busy <= 1'b1;
      else if (rec_end) rec_busy <= 1'b0;
      if (rec_take) rec_pend <= 1'b1;
      else if (rec_issue) rec_pend <= 1'b0;
      dma_upd_rec_ready <= !rec_take && !(rec_busy && !rec_end);
      dma_upd_rec_done  <= rec_end;
      if (rec_end) dma_upd_rec_err <= b_resp;
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      rec_addr <= upd_dma_rec_addr;
      rec_data <= upd_dma_rec_data;
    end
  end

  // bursts still to be answered per entry
  wire b_store = b_fire && !b_rec;

  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) entry_bursts[e] <= {OUT_W{1'b0}};
    end else begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_bursts[e] <= entry_bursts[e]
            + {{(OUT_W - 1) {1'b0}}, store_issue && (agen_index == e[ENTRY_W-1:0])}
            - {{(OUT_W - 1) {1'b0}}, b_store && (b_entry == e[ENTRY_W-1:0])};
      end
      if (st_fire) entry_bursts[entry_tail] <= {OUT_W{1'b0}};
    end
  end

  integer d;
  always @(*) begin
    for (d = 0; d < ENTRIES; d = d + 1) entry_drained[d] = (entry_bursts[d] == {OUT_W{1'b0}});
  end

  // completion in order
  qn_dma_retire #(
      .ENTRIES(ENTRIES),
      .TAG_W  (QN_TAG_W)
  ) u_retire (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (st_fire),
      .push_tag     (st_tag),
      .tail         (entry_tail),
      .count        (entry_count),
      .full         (entry_full),
      .issued_valid ((store_issue && burst_last) || agen_abort),
      .issued_entry (agen_index),
      .error_valid  (b_store && b_error),
      .error_entry  (b_entry),
      .error_resp   (b_resp),
      .entry_failed (entry_failed),
      .entry_drained(entry_drained),
      .done         (dma_cmd_wr_done),
      .done_tag     (dma_cmd_wr_tag),
      .done_err     (dma_cmd_wr_err)
  );

  assign wr_busy = (entry_count != 0) || rec_busy || (wr_outstanding != {OUT_W{1'b0}});

endmodule
