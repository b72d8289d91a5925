// Formal harness for the read slots of qn_dma_rd against a legal AXI subordinate
module qn_dma_rd_formal (
    input wire       clk,

    // load and fetch choices
    input wire       load,
    input wire       cvt_choice,
    input wire [1:0] fmt_choice,
    input wire [2:0] len_choice,
    input wire [1:0] mem_choice,
    input wire       fetch,
    input wire [2:0] fetch_len_choice,
    input wire [2:0] fetch_addr_choice,
    input wire       fetch_on,

    // subordinate choices
    input wire       arready,
    input wire       rvalid,
    input wire [5:0] rid,
    input wire       rlast,
    input wire [1:0] rresp,
    input wire       grant,
    input wire [4:0] watch_choice
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer LOADS = 8;
  localparam integer IDS = QN_RD_SLOTS + 1;
  localparam [5:0] FETCH_ID = QN_FETCH_ID[5:0];
  localparam integer AR_WAIT = 2;
  localparam integer GRANT_WAIT = 2;
  localparam integer FREE_BOUND = 8;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // one slot is watched for the progress bound
  reg [4:0] watch;
  always @(posedge clk) if (!rst_n) watch <= watch_choice;

  wire         ld_ready;
  wire         dma_cmd_rd_done;
  wire [  2:0] dma_cmd_rd_tag;
  wire [  1:0] dma_cmd_rd_err;
  wire         dma_cmd_fetch_ready;
  wire         dma_cmd_fetch_valid;
  wire         dma_cmd_fetch_last;
  wire         dma_cmd_fetch_withdraw;
  wire         dma_regs_fetch_busy;
  wire [  5:0] axi_arid;
  wire [ 39:0] axi_araddr;
  wire [  7:0] axi_arlen;
  wire [  2:0] axi_arsize;
  wire [  1:0] axi_arburst;
  wire         axi_arvalid;
  wire         axi_rready;
  wire         dma_spad_wr_req;
  wire [ 12:0] dma_spad_wr_addr;
  wire [ 31:0] rd_slot_busy;

  // Every load is one burst: at most eight beats, no 4 KiB edge, and its own eight scratchpad
  // words at tag * 8, so each written word names its load.
  reg         ld_valid;
  reg [127:0] ld_cmd;
  reg [  2:0] load_seq;
  wire        ld_fire = ld_valid && ld_ready;

  function [127:0] load_command;
    input cvt;
    input [1:0] fmt;
    input [2:0] len;
    input [1:0] mem;
    input [2:0] tag;
    begin
      load_command = 128'd0;
      load_command[QN_F_OP_LSB+:QN_F_OP_W] = cvt ? QN_OP_LOAD_CVT : QN_OP_LOAD;
      load_command[QN_F_DMA_FMT_LSB+:QN_F_DMA_FMT_W] = cvt ? QN_FMT_BF16 : fmt;
      load_command[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W] = cvt ? {4'd0, len[1:0]} : {3'd0, len};
      load_command[QN_F_DMA_SPAD_LSB+:QN_SPAD_AW] = {7'd0, tag, 3'd0};
      load_command[QN_F_DMA_MEM_LSB+:7] = (mem == 2'd0) ? 7'd0 : (mem == 2'd1) ? 7'd37 : 7'd120;
      load_command[QN_F_DMA_MEM_LSB+7+:2] = mem;
    end
  endfunction

  always @(*) begin
    if (rst_n && load) assume(fmt_choice != 2'd3);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ld_valid <= 1'b0;
      load_seq <= 3'd0;
    end else begin
      if (ld_fire) load_seq <= load_seq + 3'd1;
      if (!ld_valid || ld_fire) begin
        ld_valid <= load;
        ld_cmd   <= load_command(cvt_choice, fmt_choice, len_choice, mem_choice,
                                 load_seq + {2'd0, ld_fire});
      end
    end
  end

  wire       ld_cvt = (ld_cmd[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_LOAD_CVT);
  wire [3:0] ld_words = {1'b0, ld_cmd[QN_F_DMA_LEN0_LSB+:3]} + 4'd1;

  // ring fetch requests, held until taken
  reg        fetch_valid;
  reg [39:0] fetch_addr;
  reg [ 3:0] fetch_beats;
  wire       fetch_take = fetch_valid && dma_cmd_fetch_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid <= 1'b0;
    end else if (!fetch_valid || fetch_take) begin
      fetch_valid <= fetch;
      fetch_beats <= {1'b0, fetch_len_choice} + 4'd1;
      fetch_addr  <= {29'd0, fetch_addr_choice, 8'd0};
    end
  end

  // AXI subordinate: each ID has at most one burst and answers it with ARLEN + 1 beats
  reg  [IDS-1:0] outstanding;
  reg  [    3:0] remaining   [0:IDS-1];
  reg            r_hold;
  reg  [    5:0] r_hold_id;
  reg            r_hold_last;
  reg  [    1:0] r_hold_resp;
  reg  [    1:0] ar_wait;
  reg            ar_stall;
  reg  [    5:0] ar_stall_id;
  reg  [   39:0] ar_stall_addr;
  reg  [    7:0] ar_stall_len;
  wire           ar_take = axi_arvalid && arready;
  wire           r_take = rvalid && axi_rready;
  integer        id;

  always @(*) begin
    if (rst_n) begin
      if (rvalid) begin
        assume(rid < IDS);
        assume(outstanding[rid]);
        assume(rlast == (remaining[rid] == 4'd1));
      end
      if (r_hold) begin
        assume(rvalid && rid == r_hold_id && rlast == r_hold_last && rresp == r_hold_resp);
      end
      if (axi_arvalid && ar_wait == AR_WAIT) assume(arready);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= {IDS{1'b0}};
      ar_stall    <= 1'b0;
      r_hold      <= 1'b0;
      ar_wait     <= 2'd0;
    end else begin
      r_hold      <= rvalid && !axi_rready;
      r_hold_id   <= rid;
      r_hold_last <= rlast;
      r_hold_resp <= rresp;
      ar_wait     <= (axi_arvalid && !arready) ? ar_wait + 2'd1 : 2'd0;
      ar_stall      <= axi_arvalid && !arready;
      ar_stall_id   <= axi_arid;
      ar_stall_addr <= axi_araddr;
      ar_stall_len  <= axi_arlen;
      if (ar_take) begin
        outstanding[axi_arid] <= 1'b1;
        remaining[axi_arid]   <= axi_arlen[3:0] + 4'd1;
      end
      if (r_take) begin
        remaining[rid] <= remaining[rid] - 4'd1;
        if (rlast) outstanding[rid] <= 1'b0;
      end
    end
  end

  // scratchpad write port
  reg [1:0] grant_wait;
  always @(posedge clk) begin
    if (!rst_n) grant_wait <= 2'd0;
    else grant_wait <= (dma_spad_wr_req && !grant) ? grant_wait + 2'd1 : 2'd0;
  end
  always @(*) begin
    if (rst_n && dma_spad_wr_req && grant_wait == GRANT_WAIT) assume(grant);
  end

  qn_dma_rd u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ld_valid              (ld_valid),
      .ld_ready              (ld_ready),
      .ld_cmd                (ld_cmd),
      .ld_tag                (load_seq),
      .dma_cmd_rd_done       (dma_cmd_rd_done),
      .dma_cmd_rd_tag        (dma_cmd_rd_tag),
      .dma_cmd_rd_err        (dma_cmd_rd_err),
      .cmd_dma_fetch_valid   (fetch_valid),
      .dma_cmd_fetch_ready   (dma_cmd_fetch_ready),
      .cmd_dma_fetch_addr    (fetch_addr),
      .cmd_dma_fetch_beats   (fetch_beats),
      .cmd_dma_fetch_on      (fetch_on),
      .dma_cmd_fetch_withdraw(dma_cmd_fetch_withdraw),
      .dma_regs_fetch_busy   (dma_regs_fetch_busy),
      .dma_cmd_fetch_valid   (dma_cmd_fetch_valid),
      .dma_cmd_fetch_data    (),
      .dma_cmd_fetch_resp    (),
      .dma_cmd_fetch_last    (dma_cmd_fetch_last),
      .axi_arid              (axi_arid),
      .axi_araddr            (axi_araddr),
      .axi_arlen             (axi_arlen),
      .axi_arsize            (axi_arsize),
      .axi_arburst           (axi_arburst),
      .axi_arvalid           (axi_arvalid),
      .axi_arready           (arready),
      .axi_rid               (rid),
      .axi_rdata             (256'd0),
      .axi_rresp             (rresp),
      .axi_rlast             (rlast),
      .axi_rvalid            (rvalid),
      .axi_rready            (axi_rready),
      .dma_spad_wr_req       (dma_spad_wr_req),
      .dma_spad_wr_addr      (dma_spad_wr_addr),
      .dma_spad_wr_data      (),
      .spad_dma_wr_gnt       (grant),
      .dma_upd_scr_word      (),
      .dma_upd_scr_nonfinite (),
      .rd_slot_busy          (rd_slot_busy),
      .rd_busy               ()
  );

  // loads in flight, indexed by tag
  reg [3:0] load_beats  [0:LOADS-1];
  reg [3:0] load_words  [0:LOADS-1];
  reg [3:0] beats_seen  [0:LOADS-1];
  reg [7:0] words_seen  [0:LOADS-1];
  reg [1:0] load_err    [0:LOADS-1];
  reg [2:0] slot_load   [0:QN_RD_SLOTS-1];
  reg [2:0] next_ar;
  reg [2:0] next_done;
  reg [3:0] loads_open;
  reg [3:0] loads_unissued;

  wire [2:0] beat_load = slot_load[rid[4:0]];
  wire [2:0] write_load = dma_spad_wr_addr[5:3];
  wire [2:0] write_word = dma_spad_wr_addr[2:0];
  wire       write_take = dma_spad_wr_req && grant;
  wire       load_ar = ar_take && (axi_arid != FETCH_ID);
  wire       load_beat = r_take && (rid != FETCH_ID);

  always @(posedge clk) begin
    if (!rst_n) begin
      next_ar        <= 3'd0;
      next_done      <= 3'd0;
      loads_open     <= 4'd0;
      loads_unissued <= 4'd0;
    end else begin
      loads_open     <= loads_open + {3'd0, ld_fire} - {3'd0, dma_cmd_rd_done};
      loads_unissued <= loads_unissued + {3'd0, ld_fire} - {3'd0, load_ar};
      if (load_ar) next_ar <= next_ar + 3'd1;
      if (dma_cmd_rd_done) next_done <= next_done + 3'd1;
      if (ld_fire) begin
        load_beats[load_seq] <= ld_cvt ? {ld_words[2:0], 1'b0} : ld_words;
        load_words[load_seq] <= ld_words;
        beats_seen[load_seq] <= 4'd0;
        words_seen[load_seq] <= 8'd0;
        load_err[load_seq]   <= 2'b00;
      end
      if (load_ar) slot_load[axi_arid[4:0]] <= next_ar;
      if (load_beat) begin
        beats_seen[beat_load] <= beats_seen[beat_load] + 4'd1;
        if (rresp[1] && load_err[beat_load] == 2'b00) load_err[beat_load] <= rresp;
      end
      if (write_take) words_seen[write_load][write_word] <= 1'b1;
    end
  end

  // fetch beats asked for and returned, and whether the fetch has been put on AR
  reg       fetch_open;
  reg       fetch_sent;
  reg [3:0] fetch_left;
  reg       fetch_on_before;
  wire      fetch_rise = axi_arvalid && axi_arid == FETCH_ID && !ar_stall;
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_open      <= 1'b0;
      fetch_sent      <= 1'b0;
      fetch_on_before <= 1'b0;
    end else begin
      fetch_on_before <= fetch_on;
      if (fetch_take) begin
        fetch_open <= 1'b1;
        fetch_sent <= 1'b0;
        fetch_left <= fetch_beats;
      end else if (dma_cmd_fetch_withdraw) begin
        fetch_open <= 1'b0;
      end else begin
        if (fetch_rise) fetch_sent <= 1'b1;
        if (dma_cmd_fetch_valid) begin
          fetch_left <= fetch_left - 4'd1;
          if (dma_cmd_fetch_last) fetch_open <= 1'b0;
        end
      end
    end
  end

  // slot state one and two cycles back
  reg [31:0] busy_before;
  reg [31:0] last_one;
  reg [31:0] last_two;
  reg [ 3:0] watch_age;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_before <= 32'd0;
      last_one    <= 32'd0;
      last_two    <= 32'd0;
      watch_age   <= 4'd0;
    end else begin
      busy_before <= rd_slot_busy;
      last_one    <= (load_beat && rlast) ? (32'd1 << rid[4:0]) : 32'd0;
      last_two    <= last_one;
      watch_age   <= (rd_slot_busy[watch] && !outstanding[watch] && watch_age != 4'd15) ?
                     watch_age + 4'd1 : 4'd0;
    end
  end

  reg fetch_finished;
  always @(posedge clk) begin
    if (!rst_n) fetch_finished <= 1'b0;
    else if (dma_cmd_fetch_valid && dma_cmd_fetch_last) fetch_finished <= 1'b1;
  end

  integer slot;
  always @(*) begin
    if (rst_n) begin
`ifdef QN_FORMAL_RELEASE
      // A watched slot without a burst out either has its AR waiting or had its last beat, and it
      // is free again two cycles after that beat.
      if (rd_slot_busy[watch] && !outstanding[watch] && !last_one[watch]) begin
        assert((axi_arvalid && axi_arid == {1'b0, watch}) ||
               (u_dut.ar_skid_valid && u_dut.ar_skid_id == {1'b0, watch}));
      end
      if (last_two[watch]) assert(!rd_slot_busy[watch]);
      if (outstanding[watch]) assert(rd_slot_busy[watch]);

      // where the AR and the last beat of the watched slot are
      if (axi_arvalid && axi_arid == {1'b0, watch}) begin
        assert(rd_slot_busy[watch] && !outstanding[watch]);
      end
      if (u_dut.ar_skid_valid && u_dut.ar_skid_id == {1'b0, watch}) begin
        assert(rd_slot_busy[watch] && !outstanding[watch] && axi_arvalid &&
               axi_arid != {1'b0, watch});
      end
      assert(last_one[watch] == (u_dut.r_valid_s0 && u_dut.r_last_s0 &&
                                 u_dut.r_id_s0 == {1'b0, watch}));
      if (last_one[watch]) assert(rd_slot_busy[watch] && !outstanding[watch]);
`elsif QN_FORMAL_REACH
      assert(!(dma_cmd_rd_done && fetch_finished && loads_open >= 4'd2 &&
               load_beats[next_done] == {load_words[next_done][2:0], 1'b0} &&
               load_words[next_done] >= 4'd2));
`else
      // AR requests
      if (axi_arvalid) begin
        assert(axi_arburst == 2'd1 && axi_arsize == 3'd5 && axi_arlen <= 8'd7);
        assert(axi_arid < IDS);
        assert({1'b0, axi_araddr[11:5]} + {1'b0, axi_arlen[6:0]} <= 8'd127);
      end
      if (ar_stall) begin
        assert(axi_arvalid && axi_arid == ar_stall_id && axi_araddr == ar_stall_addr &&
               axi_arlen == ar_stall_len);
      end
      if (ar_take) assert(!outstanding[axi_arid]);
      if (load_ar) assert(rd_slot_busy[axi_arid[4:0]]);

      // a slot is busy while its burst is out and is freed only after its last beat
      for (slot = 0; slot < QN_RD_SLOTS; slot = slot + 1) begin
        if (outstanding[slot]) assert(rd_slot_busy[slot]);
        if (busy_before[slot] && !rd_slot_busy[slot]) assert(last_two[slot]);
      end

`ifdef QN_FORMAL_FULL
      assert(watch_age <= FREE_BOUND);

      // every load asks for its beats, completes once and in order, after all its beats and words
      if (load_ar) begin
        assert(loads_unissued != 4'd0);
        assert(axi_arlen[3:0] + 4'd1 == load_beats[next_ar]);
      end
      if (dma_cmd_rd_done) begin
        assert(loads_open != 4'd0);
        assert(dma_cmd_rd_tag == next_done);
        assert(loads_unissued < loads_open);
        assert(beats_seen[next_done] == load_beats[next_done]);
        assert(dma_cmd_rd_err == load_err[next_done]);
        if (load_err[next_done] == 2'b00) begin
          assert(words_seen[next_done] == (8'hFF >> (4'd8 - load_words[next_done])));
        end
      end
      if (write_take) begin
        assert(!words_seen[write_load][write_word]);
        assert({1'b0, write_word} < load_words[write_load]);
      end
`endif

      // ring fetch beats, and a fetch put on AR only with fetching on or dropped before it
      if (dma_cmd_fetch_valid) begin
        assert(fetch_open && fetch_sent);
        assert(dma_cmd_fetch_last == (fetch_left == 4'd1));
      end
      if (fetch_rise) assert(fetch_open && !fetch_sent && fetch_on_before);
      if (dma_cmd_fetch_withdraw) assert(fetch_open && !fetch_sent && !outstanding[FETCH_ID]);
      assert(dma_regs_fetch_busy == (fetch_open && (fetch_sent || fetch_rise)));
`endif
    end
  end

endmodule
