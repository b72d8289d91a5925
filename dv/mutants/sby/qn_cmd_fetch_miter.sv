// The ring fetcher as it is and with one mutant row applied, from one reset and one input stream
module qn_cmd_fetch_miter (
    input wire clk,
    input wire rst_n,
    input wire enable,
    input wire stop,
    input wire [39:8] ring_base,
    input wire [4:0] ring_log2,
    input wire [15:0] head,
    input wire tail_write,
    input wire [15:0] tail_write_data,
    input wire tail_load,
    input wire [15:0] tail_load_data,
    input wire halt_clear,
    input wire fetch_ready,
    input wire fetch_withdraw,
    input wire beat_valid,
    input wire [255:0] beat_data,
    input wire [1:0] beat_resp,
    input wire beat_last,
    input wire [5:0] queue_count,
    input wire dma_issue
);

  // outputs of both copies
  wire [15:0] tail[0:1];
  wire [1:0] halted;
  wire [1:0] halt_pulse;
  wire [1:0] idle;
  wire [1:0] fetch_valid;
  wire [39:0] fetch_addr[0:1];
  wire [3:0] fetch_beats[0:1];
  wire [1:0] fetch_run;
  wire [1:0] push_count[0:1];
  wire [145:0] push_data_first[0:1];
  wire [145:0] push_data_second[0:1];

  qn_cmd_fetch u_rtl (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .stop            (stop),
      .ring_base       (ring_base),
      .ring_log2       (ring_log2),
      .head            (head),
      .tail_write      (tail_write),
      .tail_write_data (tail_write_data),
      .tail_load       (tail_load),
      .tail_load_data  (tail_load_data),
      .halt_clear      (halt_clear),
      .tail            (tail[0]),
      .halted          (halted[0]),
      .halt_pulse      (halt_pulse[0]),
      .idle            (idle[0]),
      .fetch_valid     (fetch_valid[0]),
      .fetch_ready     (fetch_ready),
      .fetch_addr      (fetch_addr[0]),
      .fetch_beats     (fetch_beats[0]),
      .fetch_run       (fetch_run[0]),
      .fetch_withdraw  (fetch_withdraw),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_resp       (beat_resp),
      .beat_last       (beat_last),
      .queue_count     (queue_count),
      .push_count      (push_count[0]),
      .push_data_first (push_data_first[0]),
      .push_data_second(push_data_second[0])
  );

  qn_cmd_fetch_mutant u_mutant (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .stop            (stop),
      .ring_base       (ring_base),
      .ring_log2       (ring_log2),
      .head            (head),
      .tail_write      (tail_write),
      .tail_write_data (tail_write_data),
      .tail_load       (tail_load),
      .tail_load_data  (tail_load_data),
      .halt_clear      (halt_clear),
      .tail            (tail[1]),
      .halted          (halted[1]),
      .halt_pulse      (halt_pulse[1]),
      .idle            (idle[1]),
      .fetch_valid     (fetch_valid[1]),
      .fetch_ready     (fetch_ready),
      .fetch_addr      (fetch_addr[1]),
      .fetch_beats     (fetch_beats[1]),
      .fetch_run       (fetch_run[1]),
      .fetch_withdraw  (fetch_withdraw),
      .beat_valid      (beat_valid),
      .beat_data       (beat_data),
      .beat_resp       (beat_resp),
      .beat_last       (beat_last),
      .queue_count     (queue_count),
      .push_count      (push_count[1]),
      .push_data_first (push_data_first[1]),
      .push_data_second(push_data_second[1])
  );

  // both copies start in reset
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // qn_regs takes only a legal RING_LOG2
  always @(*) begin
    assume (ring_log2 >= 5'd4 && ring_log2 <= 5'd16);
  end

`ifndef QN_MITER_DMA
  // Firmware writes RING_LOG2 only while ENABLE is 0, and qn_regs loads ENABLE and RING_LOG2 from
  // different APB writes of two cycles at least. So ENABLE is 0 in the cycle before a new size
  // shows, in that cycle and in the next. Unit resets are left free, because qn_regs keeps its
  // registers over them.
  reg [4:0] log2_last = 5'd0;
  reg enable_last = 1'b0;
  reg resized_last = 1'b0;
  wire resized = started && (ring_log2 != log2_last);

  always @(posedge clk) begin
    log2_last <= ring_log2;
    enable_last <= enable;
    resized_last <= resized;
  end

  // The check task drops the rule, so it must fail.
`ifndef QN_MITER_CHECK
  always @(*) begin
    if (resized) assume (!enable && !enable_last);
    if (resized_last) assume (!enable);
  end
`endif

  // qn_dma returns beats only for recorded bursts, and drops a taken request only as the last one
  always @(*) begin
    if (beat_valid) assume (u_rtl.burst_count != 3'd0);
    if (fetch_withdraw) begin
      assume (u_rtl.burst_count == 3'd1 && !u_rtl.plan_valid && !u_rtl.request_valid &&
              !u_rtl.plan_fire);
    end
  end
`else
  // Rows that change only the take see qn_dma_rd in place of the ring rule and the burst record
  // rules. qn_dma and qn_cmd share the unit reset and form fetching on from the same flops.
  wire dma_on = enable && fetch_run[0];
  wire dma_take = fetch_valid[0] && dma_on && fetch_ready;
  reg dma_holding;
  reg dma_dropped;
  reg [2:0] dma_issued;
  wire dma_drop = dma_holding && !dma_on;

  // taken request not yet on AR, drop of the cycle before, ARs whose last beat is still to come
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_holding <= 1'b0;
      dma_dropped <= 1'b0;
      dma_issued  <= 3'd0;
    end else begin
      dma_holding <= dma_take || (dma_holding && !dma_issue && !dma_drop);
      dma_dropped <= dma_drop;
      dma_issued  <= dma_issued + {2'd0, dma_issue} - {2'd0, beat_valid && beat_last};
    end
  end

  always @(*) begin
    // fetch_issue needs fetch_pend and fetching on
    if (dma_issue) assume (dma_holding && dma_on);

    // dma_cmd_fetch_withdraw is the registered fetch_drop and has no other source
    assume (fetch_withdraw == dma_dropped);

    // the subordinate answers only ARs that went out, and fetch beats pass straight on
    if (beat_valid) assume (dma_issued != 3'd0);
  end

  // The ready flag is never high while fetch_busy is set, from the take until the last beat or
  // the drop, so it is low in the cycle after a take and while the fetch waits for AR. We leave it
  // free otherwise. The check task drops this rule, so it must fail.
`ifndef QN_MITER_CHECK
  always @(*) begin
    if (dma_holding) assume (!fetch_ready);
  end
`endif

  // Every AR still to be answered holds a burst record, so the count cannot wrap.
  always @(*) begin
    assert (dma_issued <= u_rtl.burst_count);
  end
`endif

  always @(*) begin
    assert (tail[0] == tail[1]);
    assert (halted[0] == halted[1]);
    assert (halt_pulse[0] == halt_pulse[1]);
    assert (idle[0] == idle[1]);
    assert (fetch_valid[0] == fetch_valid[1]);
    assert (fetch_addr[0] == fetch_addr[1]);
    assert (fetch_beats[0] == fetch_beats[1]);
    assert (fetch_run[0] == fetch_run[1]);
    assert (push_count[0] == push_count[1]);
    assert (push_data_first[0] == push_data_first[1]);
    assert (push_data_second[0] == push_data_second[1]);
  end

endmodule
