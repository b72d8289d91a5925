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
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,
    input wire             port_idle,

    // scratchpad read ports DIST_A0 and DIST_A1
    output reg  [         1:0] dist_spad_rd_req,
    output reg  [    2*AW-1:0] dist_spad_rd_addr,
    input  wire [         1:0] spad_dist_rd_gnt,
    input  wire [         1:0] spad_dist_rd_valid,
    input  wire [2*WORD_W-1:0] spad_dist_rd_data,
    output wire [         1:0] ret_expect,

    // array
    output wire            dist_arr_valid,
    output wire            dist_arr_last,
    output wire [N*16-1:0] dist_arr_row_data,
    output wire [   N-1:0] dist_arr_row_act,
    output wire [N*16-1:0] dist_arr_col_data,
    output wire [   N-1:0] dist_arr_col_act,
    output wire            dist_arr_pre_valid,
    output wire [N*32-1:0] dist_arr_pre_data,
    output wire [   N-1:0] dist_arr_pre_full,
    input  wire            arr_dist_pre_ready,

    // writeback descriptors
    output wire             dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output wire [   AW-1:0] dist_wb_desc_base,
    output wire [      4:0] dist_wb_desc_rows,
    output wire [      2:0] dist_wb_desc_phases,
    output wire [      4:0] dist_wb_desc_cols,
    output wire [      1:0] dist_wb_desc_lane_tile,
    output wire             dist_wb_desc_complete,
    output wire             dist_wb_desc_combine,
    output wire             dist_wb_desc_discard,
    output wire             dist_wb_desc_last,
    output wire [TAG_W-1:0] dist_wb_desc_tag,

    output wire [$clog2(N*N+1)-1:0] dist_regs_macs,

    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,
    output wire       cmd_done,
    output wire       idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer NW = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam integer FEEDS = SLOTS + 1;

  // block walk
  wire [4:0] cst_k;
  wire [6:0] cst_h;
  wire [6:0] cst_w;
  wire cst_acc;
  wire [TAG_W-1:0] cst_tag;
  wire [2:0] cst_pl;
  wire [2:0] cst_pr;
  wire [6:0] cst_oh;
  wire [6:0] cst_ow;
  wire [2:0] cst_r;
  wire [2:0] cst_ro;
  wire [AW-1:0] cst_wrap;
  wire [AW-1:0] cst_ohro;
  wire [R_WIDTH-1:0] rec;
  wire feed_rec_ready;
  wire err_rec_ready;
  wire pre_rec_ready;
  wire iss_rec_ready;
  wire fetch_push;
  wire pre_push;
  wire issue_push;
  wire restart;
  wire walk_busy;

  qn_dist_wgrad_walk #(
      .N    (N),
      .AW   (AW),
      .CMD_W(CMD_W),
      .TAG_W(TAG_W),
      .REC_W(R_WIDTH)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .start_cmd  (start_cmd),
      .start_tag  (start_tag),
      .port_idle  (port_idle),
      .cst_k      (cst_k),
      .cst_h      (cst_h),
      .cst_w      (cst_w),
      .cst_acc    (cst_acc),
      .cst_tag    (cst_tag),
      .cst_pl     (cst_pl),
      .cst_pr     (cst_pr),
      .cst_oh     (cst_oh),
      .cst_ow     (cst_ow),
      .cst_r      (cst_r),
      .cst_ro     (cst_ro),
      .cst_wrap   (cst_wrap),
      .cst_ohro   (cst_ohro),
      .rec        (rec),
      .fetch_ready(feed_rec_ready && err_rec_ready),
      .pre_ready  (pre_rec_ready),
      .issue_ready(iss_rec_ready),
      .fetch_push (fetch_push),
      .pre_push   (pre_push),
      .issue_push (issue_push),
      .restart    (restart),
      .busy       (walk_busy)
  );

  // record queues
  wire [R_WIDTH-1:0] feed_rec;
  wire [R_WIDTH-1:0] err_rec;
  wire [R_WIDTH-1:0] pre_rec;
  wire [R_WIDTH-1:0] iss_rec;
  wire feed_rec_valid;
  wire err_rec_valid;
  wire pre_rec_valid;
  wire iss_rec_valid;
  wire feed_rec_pop;
  wire err_rec_pop;
  wire pre_rec_pop;
  wire iss_rec_pop;
  // verilator lint_off UNUSEDSIGNAL
  // the record queues are never pushed without room
  wire [1:0] feed_rec_count;
  wire [1:0] err_rec_count;
  wire [2:0] pre_rec_count;
  wire [2:0] iss_rec_count;
  // verilator lint_on UNUSEDSIGNAL

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(2)
  ) u_feed_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_push),
      .push_ready(feed_rec_ready),
      .push_data (rec),
      .pop_valid (feed_rec_valid),
      .pop_ready (feed_rec_pop),
      .pop_data  (feed_rec),
      .count     (feed_rec_count)
  );

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(2)
  ) u_err_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_push),
      .push_ready(err_rec_ready),
      .push_data (rec),
      .pop_valid (err_rec_valid),
      .pop_ready (err_rec_pop),
      .pop_data  (err_rec),
      .count     (err_rec_count)
  );

  // The slot issue and the preloads lag the fetchers by a block and a zero block, and the record
  // that ends the stream of a block must reach the fetchers first, so their queues are deeper.
  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(4)
  ) u_pre_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pre_push),
      .push_ready(pre_rec_ready),
      .push_data (rec),
      .pop_valid (pre_rec_valid),
      .pop_ready (pre_rec_pop),
      .pop_data  (pre_rec),
      .count     (pre_rec_count)
  );

  qn_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(4)
  ) u_iss_rec (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_push),
      .push_ready(iss_rec_ready),
      .push_data (rec),
      .pop_valid (iss_rec_valid),
      .pop_ready (iss_rec_pop),
      .pop_data  (iss_rec),
      .count     (iss_rec_count)
  );

  // fetchers
  wire feed_adv;
  wire err_adv;
  wire feed_item_valid;
  wire feed_item_ready;
  wire [AW-1:0] feed_item_addr;
  wire [6:0] feed_item_index;
  wire feed_item_read;
  wire feed_item_iter_last;
  wire err_item_valid;
  wire err_item_ready;
  wire [AW-1:0] err_item_addr;
  wire [6:0] err_item_index;
  wire err_item_iter_last;
  wire pre_item_valid;
  wire pre_item_ready;
  wire [AW-1:0] pre_item_addr;
  wire [6:0] pre_item_index;
  wire pre_item_read;

  qn_dist_wgrad_feed #(
      .N    (N),
      .AW   (AW),
      .REC_W(R_WIDTH)
  ) u_feed (
      .clk           (clk),
      .rst_n         (rst_n),
      .cst_k         (cst_k),
      .cst_r         (cst_r),
      .cst_h         (cst_h),
      .cst_oh        (cst_oh),
      .cst_wrap      (cst_wrap),
      .rec_valid     (feed_rec_valid),
      .rec           (feed_rec),
      .rec_pop       (feed_rec_pop),
      .ahead_clear   (feed_adv),
      .item_valid    (feed_item_valid),
      .item_ready    (feed_item_ready),
      .item_addr     (feed_item_addr),
      .item_index    (feed_item_index),
      .item_read     (feed_item_read),
      .item_iter_last(feed_item_iter_last)
  );

  qn_dist_wgrad_err #(
      .N    (N),
      .AW   (AW),
      .REC_W(R_WIDTH)
  ) u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .cst_ro        (cst_ro),
      .cst_oh        (cst_oh),
      .cst_ohro      (cst_ohro),
      .rec_valid     (err_rec_valid),
      .rec           (err_rec),
      .rec_pop       (err_rec_pop),
      .ahead_clear   (err_adv),
      .item_valid    (err_item_valid),
      .item_ready    (err_item_ready),
      .item_addr     (err_item_addr),
      .item_index    (err_item_index),
      .item_iter_last(err_item_iter_last)
  );

  // Read ports. A port register holds one item, a read until its grant or an empty-word marker for
  // one cycle, so returns and markers leave the delay line in item order.
  localparam integer K_ERR = 1;
  localparam integer K_PRE = 2;
  localparam integer T_INDEX = 0;
  localparam integer T_READ = 7;
  localparam integer T_LAST = 8;
  localparam integer T_KIND = 9;
  localparam integer TAG_BITS = 11;

  reg [1:0] port_pend;
  reg [TAG_BITS-1:0] port_tag[0:1];
  reg pick_pre;
  wire [1:0] port_fire;
  wire [1:0] port_load;

  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_port
      assign port_fire[gp] = port_pend[gp] && (port_tag[gp][T_READ] ? spad_dist_rd_gnt[gp] : 1'b1);
      assign port_load[gp] = !port_pend[gp] || port_fire[gp];
    end
  endgenerate

  wire take_pre = pre_item_valid && (!err_item_valid || pick_pre);
  assign feed_item_ready = port_load[0];
  assign err_item_ready  = port_load[1] && !take_pre;
  assign pre_item_ready  = port_load[1] && take_pre;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_pend <= 2'b00;
      dist_spad_rd_req <= 2'b00;
      pick_pre <= 1'b0;
    end else begin
      if (port_load[0]) begin
        port_pend[0] <= feed_item_valid;
        dist_spad_rd_req[0] <= feed_item_valid && feed_item_read;
      end
      if (port_load[1]) begin
        port_pend[1] <= err_item_valid || pre_item_valid;
        dist_spad_rd_req[1] <= take_pre ? pre_item_read : err_item_valid;
        if (err_item_valid && pre_item_valid) pick_pre <= !take_pre;
      end
    end
  end

  always @(posedge clk) begin
    if (port_load[0]) begin
      dist_spad_rd_addr[0+:AW] <= feed_item_addr;
      port_tag[0] <= {2'd0, feed_item_iter_last, feed_item_read, feed_item_index};
    end
    if (port_load[1]) begin
      dist_spad_rd_addr[AW+:AW] <= take_pre ? pre_item_addr : err_item_addr;
      port_tag[1] <= take_pre ? {2'd2, 1'b0, pre_item_read, pre_item_index} :
          {2'd1, err_item_iter_last, 1'b1, err_item_index};
    end
  end

  // return delay lines
  reg [1:0] delay_vld[0:QN_SPAD_RD_LAT-1];
  reg [TAG_BITS-1:0] delay_tag[0:1][0:QN_SPAD_RD_LAT-1];
  reg [1:0] ret_vld;
  reg [TAG_BITS-1:0] ret_tag[0:1];
  reg [WORD_W-1:0] ret_word[0:1];
  integer d;
  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 0; d < QN_SPAD_RD_LAT; d = d + 1) delay_vld[d] <= 2'b00;
      ret_vld <= 2'b00;
    end else begin
      delay_vld[0] <= port_fire;
      for (d = 1; d < QN_SPAD_RD_LAT; d = d + 1) delay_vld[d] <= delay_vld[d-1];
      ret_vld <= delay_vld[QN_SPAD_RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 2; q = q + 1) begin
      delay_tag[q][0] <= port_tag[q];
      for (d = 1; d < QN_SPAD_RD_LAT; d = d + 1) delay_tag[q][d] <= delay_tag[q][d-1];
      ret_tag[q]  <= delay_tag[q][QN_SPAD_RD_LAT-1];
      ret_word[q] <= spad_dist_rd_data[q*WORD_W+:WORD_W];
    end
  end

  // Returns are placed by their own tags, which include the empty-word markers. The checker holds
  // the reads among them to the returns that qn_dist steers here.
  // verilator lint_off UNUSEDSIGNAL
  wire [1:0] unused_rd_valid = spad_dist_rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  assign ret_expect = delay_vld[QN_SPAD_RD_LAT-1] &
      {delay_tag[1][QN_SPAD_RD_LAT-1][T_READ], delay_tag[0][QN_SPAD_RD_LAT-1][T_READ]};

  wire feed_wr = ret_vld[0];
  wire err_wr = ret_vld[1] && (ret_tag[1][T_KIND+:2] == K_ERR[1:0]);
  wire pre_wr = ret_vld[1] && (ret_tag[1][T_KIND+:2] == K_PRE[1:0]);

  // streams
  wire [FEEDS*16-1:0] feed_head_data;
  wire [FEEDS-1:0] feed_head_valid;
  wire feed_next_full;
  wire feed_primed;
  wire feed_advance;
  wire feed_shift;
  wire [N*16-1:0] err_head_data;
  // verilator lint_off UNUSEDSIGNAL
  // row lanes take their activity from the row count of the block
  wire [N-1:0] err_head_valid;
  // verilator lint_on UNUSEDSIGNAL
  wire err_next_full;
  wire err_primed;
  wire err_advance;
  wire err_shift;

  qn_dist_wgrad_stream #(
      .STREAMS(FEEDS),
      .WORD_W (WORD_W)
  ) u_feed_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (feed_wr),
      .wr_index    (ret_tag[0][T_INDEX+:$clog2(FEEDS)]),
      .wr_data     (ret_word[0]),
      .wr_row_valid(ret_tag[0][T_READ]),
      .wr_iter_last(ret_tag[0][T_LAST]),
      .next_full   (feed_next_full),
      .adv_pulse   (feed_adv),
      .advance     (feed_advance),
      .shift       (feed_shift),
      .primed_out  (feed_primed),
      .head_data   (feed_head_data),
      .head_valid  (feed_head_valid)
  );

  qn_dist_wgrad_stream #(
      .STREAMS(N),
      .WORD_W (WORD_W)
  ) u_err_stream (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .wr_valid    (err_wr),
      .wr_index    (ret_tag[1][T_INDEX+:NW]),
      .wr_data     (ret_word[1]),
      .wr_row_valid(1'b1),
      .wr_iter_last(ret_tag[1][T_LAST]),
      .next_full   (err_next_full),
      .adv_pulse   (err_adv),
      .advance     (err_advance),
      .shift       (err_shift),
      .primed_out  (err_primed),
      .head_data   (err_head_data),
      .head_valid  (err_head_valid)
  );

  // preloads
  wire pre_vec_valid;
  wire [N*32-1:0] pre_vec_data;
  wire [N-1:0] pre_vec_full;
  wire pre_vec_pop;
  wire pre_stream_left;

  qn_dist_wgrad_pre #(
      .N     (N),
      .AW    (AW),
      .WORD_W(WORD_W),
      .REC_W (R_WIDTH)
  ) u_pre (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (pre_rec_valid),
      .rec          (pre_rec),
      .rec_pop      (pre_rec_pop),
      .item_valid   (pre_item_valid),
      .item_ready   (pre_item_ready),
      .item_addr    (pre_item_addr),
      .item_index   (pre_item_index),
      .item_read    (pre_item_read),
      .ret_valid    (pre_wr),
      .ret_index    (ret_tag[1][T_INDEX+:NW+2]),
      .ret_row_valid(ret_tag[1][T_READ]),
      .ret_data     (ret_word[1]),
      .vec_valid    (pre_vec_valid),
      .vec_data     (pre_vec_data),
      .vec_full     (pre_vec_full),
      .vec_pop      (pre_vec_pop),
      .walk_left    (cst_acc && walk_busy),
      .stream_left  (pre_stream_left)
  );

  // slot issue
  wire issue_idle;

  qn_dist_wgrad_issue #(
      .N    (N),
      .AW   (AW),
      .TAG_W(TAG_W),
      .REC_W(R_WIDTH)
  ) u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .restart               (restart),
      .cst_k                 (cst_k),
      .cst_oh                (cst_oh),
      .cst_ow                (cst_ow),
      .cst_w                 (cst_w),
      .cst_r                 (cst_r),
      .cst_pl                (cst_pl),
      .cst_pr                (cst_pr),
      .cst_tag               (cst_tag),
      .rec_valid             (iss_rec_valid),
      .rec                   (iss_rec),
      .rec_pop               (iss_rec_pop),
      .feed_head_data        (feed_head_data),
      .feed_head_valid       (feed_head_valid),
      .feed_next_full        (feed_next_full),
      .feed_primed           (feed_primed),
      .feed_advance          (feed_advance),
      .feed_shift            (feed_shift),
      .err_head_data         (err_head_data),
      .err_next_full         (err_next_full),
      .err_primed            (err_primed),
      .err_advance           (err_advance),
      .err_shift             (err_shift),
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
      .pre_vec_valid         (pre_vec_valid),
      .pre_vec_data          (pre_vec_data),
      .pre_vec_full          (pre_vec_full),
      .pre_vec_pop           (pre_vec_pop),
      .pre_stream_left       (pre_stream_left),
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

  assign idle = !walk_busy && issue_idle && (port_pend == 2'b00);

endmodule

