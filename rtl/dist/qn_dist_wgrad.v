// Weight-gradient sequencer (CONV_WGRAD) of the distributor.
// PE rows take 16 output channels and the 4N slots of a pass sit on the columns and phases. The
// block walker (qn_dist_wgrad_walk) hands one record per block to the input row fetcher, the error
// row fetcher, the preload transposer and the slot issue, which run decoupled. Reads go out on
// DIST_A0 (input rows) and DIST_A1 (error rows and preloads).
module qn_dist_wgrad #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3
) (
    clk,
    rst_n,
    start,
    start_cmd,
    start_tag,
    port_idle,
    dist_spad_rd_req,
    dist_spad_rd_addr,
    spad_dist_rd_gnt,
    spad_dist_rd_valid,
    spad_dist_rd_data,
    ret_expect,
    rd_issue,
    rd_tag,
    rd_ret_item,
    rd_ret_tag,
    dist_arr_valid,
    dist_arr_last,
    dist_arr_row_data,
    dist_arr_row_act,
    dist_arr_col_data,
    dist_arr_col_act,
    dist_arr_pre_valid,
    dist_arr_pre_data,
    dist_arr_pre_full,
    arr_dist_pre_ready,
    dist_wb_desc_valid,
    wb_dist_desc_ready,
    dist_wb_desc_base,
    dist_wb_desc_rows,
    dist_wb_desc_phases,
    dist_wb_desc_cols,
    dist_wb_desc_lane_tile,
    dist_wb_desc_complete,
    dist_wb_desc_combine,
    dist_wb_desc_discard,
    dist_wb_desc_last,
    dist_wb_desc_tag,
    dist_regs_macs,
    slot_phase,
    chain_credit,
    credit_spend,
    cmd_done,
    idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam integer FEEDS = SLOTS + 1;
  localparam integer LANE_W = 16;
  localparam integer FETCH_QUEUE_DEPTH = 2;
  localparam integer LAG_QUEUE_DEPTH = 4;
  localparam integer PORTS = 2;
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer MACS_W = $clog2(N * N + 1);
  localparam integer DESC_COUNT_W = 5;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [CMD_W-1:0] start_cmd;
  input wire [TAG_W-1:0] start_tag;
  input wire port_idle;

  // scratchpad read ports DIST_A0 and DIST_A1
  output reg [PORTS-1:0] dist_spad_rd_req;
  output reg [PORTS*AW-1:0] dist_spad_rd_addr;
  input wire [PORTS-1:0] spad_dist_rd_gnt;
  input wire [PORTS-1:0] spad_dist_rd_valid;
  input wire [PORTS*WORD_W-1:0] spad_dist_rd_data;
  output wire [PORTS-1:0] ret_expect;
  output wire [PORTS-1:0] rd_issue;
  output wire [PORTS*(WG_DIM_W+WG_KIND_W+2)-1:0] rd_tag;
  input wire [PORTS-1:0] rd_ret_item;
  input wire [PORTS*(WG_DIM_W+WG_KIND_W+2)-1:0] rd_ret_tag;

  // array
  output wire dist_arr_valid;
  output wire dist_arr_last;
  output wire [N*LANE_W-1:0] dist_arr_row_data;
  output wire [N-1:0] dist_arr_row_act;
  output wire [N*LANE_W-1:0] dist_arr_col_data;
  output wire [N-1:0] dist_arr_col_act;
  output wire dist_arr_pre_valid;
  output wire [N*QN_FP32_W-1:0] dist_arr_pre_data;
  output wire [N-1:0] dist_arr_pre_full;
  input wire arr_dist_pre_ready;

  // writeback descriptors
  output wire dist_wb_desc_valid;
  input wire wb_dist_desc_ready;
  output wire [AW-1:0] dist_wb_desc_base;
  output wire [DESC_COUNT_W-1:0] dist_wb_desc_rows;
  output wire [WG_PHASES_W-1:0] dist_wb_desc_phases;
  output wire [DESC_COUNT_W-1:0] dist_wb_desc_cols;
  output wire [WG_TILE_W-1:0] dist_wb_desc_lane_tile;
  output wire dist_wb_desc_complete;
  output wire dist_wb_desc_combine;
  output wire dist_wb_desc_discard;
  output wire dist_wb_desc_last;
  output wire [TAG_W-1:0] dist_wb_desc_tag;

  output wire [MACS_W-1:0] dist_regs_macs;

  input wire [PHASE_W-1:0] slot_phase;
  input wire chain_credit;
  output wire credit_spend;
  output wire cmd_done;
  output wire idle;

  // block walk
  wire [WG_KERNEL_W-1:0] cmd_kernel;
  wire [WG_DIM_W-1:0] cmd_height;
  wire [WG_DIM_W-1:0] cmd_width;
  wire cmd_accumulate;
  wire [TAG_W-1:0] cmd_tag;
  wire [WG_PAD_W-1:0] cmd_pad_left;
  wire [WG_PAD_W-1:0] cmd_pad_right;
  wire [WG_DIM_W-1:0] cmd_out_height;
  wire [WG_DIM_W-1:0] cmd_out_width;
  wire [WG_WORD_W-1:0] cmd_row_words;
  wire [WG_WORD_W-1:0] cmd_error_words;
  wire [AW-1:0] cmd_channel_step;
  wire [AW-1:0] cmd_error_plane;
  wire [WG_WIDTH-1:0] record;
  wire feed_record_ready;
  wire error_record_ready;
  wire preload_record_ready;
  wire issue_record_ready;
  wire fetch_push;
  wire preload_push;
  wire issue_push;
  wire restart;
  wire walk_busy;

  qn_dist_wgrad_walk #(
      .N    (N),
      .AW   (AW),
      .CMD_W(CMD_W),
      .TAG_W(TAG_W),
      .REC_W(WG_WIDTH)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .start_cmd       (start_cmd),
      .start_tag       (start_tag),
      .port_idle       (port_idle),
      .cmd_kernel      (cmd_kernel),
      .cmd_height      (cmd_height),
      .cmd_width       (cmd_width),
      .cmd_accumulate  (cmd_accumulate),
      .cmd_tag         (cmd_tag),
      .cmd_pad_left    (cmd_pad_left),
      .cmd_pad_right   (cmd_pad_right),
      .cmd_out_height  (cmd_out_height),
      .cmd_out_width   (cmd_out_width),
      .cmd_row_words   (cmd_row_words),
      .cmd_error_words (cmd_error_words),
      .cmd_channel_step(cmd_channel_step),
      .cmd_error_plane (cmd_error_plane),
      .record          (record),
      .fetch_ready     (feed_record_ready && error_record_ready),
      .preload_ready   (preload_record_ready),
      .issue_ready     (issue_record_ready),
      .fetch_push      (fetch_push),
      .preload_push    (preload_push),
      .issue_push      (issue_push),
      .restart         (restart),
      .busy            (walk_busy)
  );

  // record queues
  wire [WG_WIDTH-1:0] feed_record;
  wire [WG_WIDTH-1:0] error_record;
  wire [WG_WIDTH-1:0] preload_record;
  wire [WG_WIDTH-1:0] issue_record;
  wire feed_record_valid;
  wire error_record_valid;
  wire preload_record_valid;
  wire issue_record_valid;
  wire feed_record_pop;
  wire error_record_pop;
  wire preload_record_pop;
  wire issue_record_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the record queues are never pushed without room
  wire [$clog2(FETCH_QUEUE_DEPTH+1)-1:0] feed_record_count;
  wire [$clog2(FETCH_QUEUE_DEPTH+1)-1:0] error_record_count;
  wire [$clog2(LAG_QUEUE_DEPTH+1)-1:0] preload_record_count;
  wire [$clog2(LAG_QUEUE_DEPTH+1)-1:0] issue_record_count;
  // verilator lint_on UNUSEDSIGNAL

  qn_fifo #(
      .WIDTH(WG_WIDTH),
      .DEPTH(FETCH_QUEUE_DEPTH)
  ) u_feed_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_push),
      .push_ready(feed_record_ready),
      .push_data (record),
      .pop_valid (feed_record_valid),
      .pop_ready (feed_record_pop),
      .pop_data  (feed_record),
      .count     (feed_record_count)
  );

  qn_fifo #(
      .WIDTH(WG_WIDTH),
      .DEPTH(FETCH_QUEUE_DEPTH)
  ) u_error_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_push),
      .push_ready(error_record_ready),
      .push_data (record),
      .pop_valid (error_record_valid),
      .pop_ready (error_record_pop),
      .pop_data  (error_record),
      .count     (error_record_count)
  );

  // The slot issue and the preloads lag the fetchers by a block and a zero block, and the record
  // that ends the stream of a block must reach the fetchers first, so their queues are deeper.
  qn_fifo #(
      .WIDTH(WG_WIDTH),
      .DEPTH(LAG_QUEUE_DEPTH)
  ) u_preload_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(preload_push),
      .push_ready(preload_record_ready),
      .push_data (record),
      .pop_valid (preload_record_valid),
      .pop_ready (preload_record_pop),
      .pop_data  (preload_record),
      .count     (preload_record_count)
  );

  qn_fifo #(
      .WIDTH(WG_WIDTH),
      .DEPTH(LAG_QUEUE_DEPTH)
  ) u_issue_record (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_push),
      .push_ready(issue_record_ready),
      .push_data (record),
      .pop_valid (issue_record_valid),
      .pop_ready (issue_record_pop),
      .pop_data  (issue_record),
      .count     (issue_record_count)
  );

  // fetchers
  wire feed_moved;
  wire error_moved;
  wire feed_item_valid;
  wire feed_item_ready;
  wire [AW-1:0] feed_item_addr;
  wire [WG_DIM_W-1:0] feed_item_index;
  wire feed_item_read;
  wire feed_item_iter_last;
  wire error_item_valid;
  wire error_item_ready;
  wire [AW-1:0] error_item_addr;
  wire [WG_DIM_W-1:0] error_item_index;
  wire error_item_iter_last;
  wire preload_item_valid;
  wire preload_item_ready;
  wire [AW-1:0] preload_item_addr;
  wire [WG_DIM_W-1:0] preload_item_index;
  wire preload_item_read;

  qn_dist_wgrad_feed #(
      .N    (N),
      .AW   (AW),
      .REC_W(WG_WIDTH)
  ) u_feed (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_kernel      (cmd_kernel),
      .cmd_row_words   (cmd_row_words),
      .cmd_height      (cmd_height),
      .cmd_out_height  (cmd_out_height),
      .cmd_channel_step(cmd_channel_step),
      .record_valid    (feed_record_valid),
      .record          (feed_record),
      .record_pop      (feed_record_pop),
      .ahead_clear     (feed_moved),
      .item_valid      (feed_item_valid),
      .item_ready      (feed_item_ready),
      .item_addr       (feed_item_addr),
      .item_index      (feed_item_index),
      .item_read       (feed_item_read),
      .item_iter_last  (feed_item_iter_last)
  );

  qn_dist_wgrad_err #(
      .N    (N),
      .AW   (AW),
      .REC_W(WG_WIDTH)
  ) u_error (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_error_words(cmd_error_words),
      .cmd_out_height (cmd_out_height),
      .cmd_error_plane(cmd_error_plane),
      .record_valid   (error_record_valid),
      .record         (error_record),
      .record_pop     (error_record_pop),
      .ahead_clear    (error_moved),
      .item_valid     (error_item_valid),
      .item_ready     (error_item_ready),
      .item_addr      (error_item_addr),
      .item_index     (error_item_index),
      .item_iter_last (error_item_iter_last)
  );

  // Read ports. A port register holds one item, a read until its grant or an empty-word marker for
  // one cycle, so returns and markers leave the delay line in item order.
  localparam [WG_KIND_W-1:0] KIND_FEED = 2'd0;
  localparam [WG_KIND_W-1:0] KIND_ERROR = 2'd1;
  localparam [WG_KIND_W-1:0] KIND_PRELOAD = 2'd2;
  localparam integer TAG_INDEX = 0;
  localparam integer TAG_READ = TAG_INDEX + WG_DIM_W;
  localparam integer TAG_LAST = TAG_READ + 1;
  localparam integer TAG_KIND = TAG_LAST + 1;
  localparam integer PORT_TAG_W = TAG_KIND + WG_KIND_W;

  reg [PORTS-1:0] port_pending;
  reg [PORT_TAG_W-1:0] port_tag[0:1];
  reg prefer_preload;
  wire [PORTS-1:0] port_fire;
  wire [PORTS-1:0] port_load;

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      assign port_fire[port] = port_pending[port] &&
          (port_tag[port][TAG_READ] ? spad_dist_rd_gnt[port] : 1'b1);
      assign port_load[port] = !port_pending[port] || port_fire[port];
    end
  endgenerate

  wire take_preload = preload_item_valid && (!error_item_valid || prefer_preload);
  assign feed_item_ready = port_load[0];
  assign error_item_ready = port_load[1] && !take_preload;
  assign preload_item_ready = port_load[1] && take_preload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pending <= 2'b00;
      dist_spad_rd_req <= 2'b00;
      prefer_preload <= 1'b0;
    end else begin
      if (port_load[0]) begin
        port_pending[0] <= feed_item_valid;
        dist_spad_rd_req[0] <= feed_item_valid && feed_item_read;
      end
      if (port_load[1]) begin
        port_pending[1] <= error_item_valid || preload_item_valid;
        dist_spad_rd_req[1] <= take_preload ? preload_item_read : error_item_valid;
        if (error_item_valid && preload_item_valid) prefer_preload <= !take_preload;
      end
    end
  end

  always @(posedge clk) begin
    if (port_load[0]) begin
      dist_spad_rd_addr[0+:AW] <= feed_item_addr;
      port_tag[0] <= {KIND_FEED, feed_item_iter_last, feed_item_read, feed_item_index};
    end
    if (port_load[1]) begin
      dist_spad_rd_addr[AW+:AW] <= take_preload ? preload_item_addr : error_item_addr;
      port_tag[1] <= take_preload ? {KIND_PRELOAD, 1'b0, preload_item_read, preload_item_index} :
          {KIND_ERROR, error_item_iter_last, 1'b1, error_item_index};
    end
  end

  // Every item that leaves a port register, read or empty-word marker, goes into the grant record
  // of qn_dist_read, which hands it back after the read latency.
  assign rd_issue = port_fire;
  assign rd_tag   = {port_tag[1], port_tag[0]};

  // returns
  reg [PORTS-1:0] return_valid;
  reg [PORT_TAG_W-1:0] return_tag[0:1];
  reg [WORD_W-1:0] return_word[0:1];
  integer side;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) return_valid <= 2'b00;
    else return_valid <= rd_ret_item;
  end

  always @(posedge clk) begin
    for (side = 0; side < PORTS; side = side + 1) begin
      return_tag[side]  <= rd_ret_tag[side*PORT_TAG_W+:PORT_TAG_W];
      return_word[side] <= spad_dist_rd_data[side*WORD_W+:WORD_W];
    end
  end

  // Returns are placed by their own tags, which include the empty-word markers. The checker holds
  // the reads among them to the returns that qn_dist steers here.
  // verilator lint_off UNUSEDSIGNAL
  wire [PORTS-1:0] unused_rd_valid = spad_dist_rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  assign ret_expect = rd_ret_item & {rd_ret_tag[PORT_TAG_W+TAG_READ], rd_ret_tag[TAG_READ]};

  wire feed_write = return_valid[0];
  wire error_write = return_valid[1] && (return_tag[1][TAG_KIND+:WG_KIND_W] == KIND_ERROR);
  wire preload_write = return_valid[1] && (return_tag[1][TAG_KIND+:WG_KIND_W] == KIND_PRELOAD);

  // streams
  wire [FEEDS*LANE_W-1:0] feed_head_data;
  wire [FEEDS-1:0] feed_head_valid;
  wire feed_next_full;
  wire feed_primed;
  wire feed_advance;
  wire feed_shift;
  wire [N*LANE_W-1:0] error_head_data;
  // verilator lint_off UNUSEDSIGNAL
  // row lanes take their activity from the row count of the block
  wire [N-1:0] error_head_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire error_next_full;
  wire error_primed;
  wire error_advance;
  wire error_shift;

  qn_dist_wgrad_stream #(
      .STREAMS(FEEDS),
      .WORD_W (WORD_W)
  ) u_feed_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (feed_write),
      .wr_index    (return_tag[0][TAG_INDEX+:$clog2(FEEDS)]),
      .wr_data     (return_word[0]),
      .wr_row_valid(return_tag[0][TAG_READ]),
      .wr_iter_last(return_tag[0][TAG_LAST]),
      .next_full   (feed_next_full),
      .moved       (feed_moved),
      .advance     (feed_advance),
      .shift       (feed_shift),
      .primed_out  (feed_primed),
      .head_data   (feed_head_data),
      .head_valid  (feed_head_valid)
  );

  qn_dist_wgrad_stream #(
      .STREAMS(N),
      .WORD_W (WORD_W)
  ) u_error_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (error_write),
      .wr_index    (return_tag[1][TAG_INDEX+:LOGN]),
      .wr_data     (return_word[1]),
      .wr_row_valid(1'b1),
      .wr_iter_last(return_tag[1][TAG_LAST]),
      .next_full   (error_next_full),
      .moved       (error_moved),
      .advance     (error_advance),
      .shift       (error_shift),
      .primed_out  (error_primed),
      .head_data   (error_head_data),
      .head_valid  (error_head_valid)
  );

  // preloads
  wire preload_vector_valid;
  wire [N*32-1:0] preload_vector_data;
  wire [N-1:0] preload_vector_full;
  wire preload_vector_pop;
  wire preload_stream_left;

  qn_dist_wgrad_pre #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .REC_W (WG_WIDTH)
  ) u_preload (
      .clk             (clk),
      .rst_n           (rst_n),
      .record_valid    (preload_record_valid),
      .record          (preload_record),
      .record_pop      (preload_record_pop),
      .item_valid      (preload_item_valid),
      .item_ready      (preload_item_ready),
      .item_addr       (preload_item_addr),
      .item_index      (preload_item_index),
      .item_read       (preload_item_read),
      .return_valid    (preload_write),
      .return_index    (return_tag[1][TAG_INDEX+:LOGN+2]),
      .return_row_valid(return_tag[1][TAG_READ]),
      .return_data     (return_word[1]),
      .vector_valid    (preload_vector_valid),
      .vector_data     (preload_vector_data),
      .vector_full     (preload_vector_full),
      .vector_pop      (preload_vector_pop),
      .walk_left       (cmd_accumulate && walk_busy),
      .stream_left     (preload_stream_left)
  );

  // slot issue
  wire issue_idle;

  qn_dist_wgrad_issue #(
      .N    (N),
      .AW   (AW),
      .TAG_W(TAG_W),
      .REC_W(WG_WIDTH)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .restart               (restart),
      .cmd_kernel            (cmd_kernel),
      .cmd_out_height        (cmd_out_height),
      .cmd_out_width         (cmd_out_width),
      .cmd_width             (cmd_width),
      .cmd_row_words         (cmd_row_words),
      .cmd_pad_left          (cmd_pad_left),
      .cmd_pad_right         (cmd_pad_right),
      .cmd_tag               (cmd_tag),
      .record_valid          (issue_record_valid),
      .record                (issue_record),
      .record_pop            (issue_record_pop),
      .feed_head_data        (feed_head_data),
      .feed_head_valid       (feed_head_valid),
      .feed_next_full        (feed_next_full),
      .feed_primed           (feed_primed),
      .feed_advance          (feed_advance),
      .feed_shift            (feed_shift),
      .error_head_data       (error_head_data),
      .error_next_full       (error_next_full),
      .error_primed          (error_primed),
      .error_advance         (error_advance),
      .error_shift           (error_shift),
      .dist_arr_valid        (dist_arr_valid),
      .dist_arr_last         (dist_arr_last),
      .dist_arr_row_data     (dist_arr_row_data),
      .dist_arr_row_act      (dist_arr_row_act),
      .dist_arr_col_data     (dist_arr_col_data),
      .dist_arr_col_act      (dist_arr_col_act),
      .dist_arr_pre_valid    (dist_arr_pre_valid),
      .dist_arr_pre_data     (dist_arr_pre_data),
      .dist_arr_pre_full     (dist_arr_pre_full),
      .arr_dist_pre_ready    (arr_dist_pre_ready),
      .preload_vector_valid  (preload_vector_valid),
      .preload_vector_data   (preload_vector_data),
      .preload_vector_full   (preload_vector_full),
      .preload_vector_pop    (preload_vector_pop),
      .preload_stream_left   (preload_stream_left),
      .dist_wb_desc_valid    (dist_wb_desc_valid),
      .wb_dist_desc_ready    (wb_dist_desc_ready),
      .dist_wb_desc_base     (dist_wb_desc_base),
      .dist_wb_desc_rows     (dist_wb_desc_rows),
      .dist_wb_desc_phases   (dist_wb_desc_phases),
      .dist_wb_desc_cols     (dist_wb_desc_cols),
      .dist_wb_desc_lane_tile(dist_wb_desc_lane_tile),
      .dist_wb_desc_complete (dist_wb_desc_complete),
      .dist_wb_desc_combine  (dist_wb_desc_combine),
      .dist_wb_desc_discard  (dist_wb_desc_discard),
      .dist_wb_desc_last     (dist_wb_desc_last),
      .dist_wb_desc_tag      (dist_wb_desc_tag),
      .dist_regs_macs        (dist_regs_macs),
      .slot_phase            (slot_phase),
      .chain_credit          (chain_credit),
      .credit_spend          (credit_spend),
      .cmd_done              (cmd_done),
      .idle                  (issue_idle)
  );

  assign idle = !walk_busy && issue_idle && (port_pending == 2'b00);

endmodule

