// Slot issue of the weight-gradient sequencer.
// Column lanes come from a chain of slot registers, the skewed window, which shifts once per
// output position and takes a new input value at the last kx tap of every (ci, ky) group. A full
// pass shows one position per quad, four slots of 16 columns each, and the split last pass one
// position per slot in phase q mod 4. Every block closes with a quad of last slots.
module qn_dist_wgrad_issue #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 8
) (
    clk,
    rst_n,
    restart,
    cmd_kernel,
    cmd_out_height,
    cmd_out_width,
    cmd_width,
    cmd_row_words,
    cmd_pad_left,
    cmd_pad_right,
    cmd_tag,
    record_valid,
    record,
    record_pop,
    feed_head_data,
    feed_head_valid,
    feed_next_full,
    feed_primed,
    feed_advance,
    feed_shift,
    error_head_data,
    error_next_full,
    error_primed,
    error_advance,
    error_shift,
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
    preload_vector_valid,
    preload_vector_data,
    preload_vector_full,
    preload_vector_pop,
    preload_stream_left,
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
  `include "qn_dist_wgrad_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer LANE_W = 16;
  localparam [3:0] LAST_LANE = 4'hF;
  localparam integer CHAIN = SLOTS + 15;
  localparam integer COUNT_W = $clog2(N + 1);
  localparam integer MACS_W = $clog2(N * N + 1);
  localparam integer DESC_COUNT_W = 5;

  input wire clk;
  input wire rst_n;

  input wire restart;

  // command constants
  input wire [WG_KERNEL_W-1:0] cmd_kernel;
  input wire [WG_DIM_W-1:0] cmd_out_height;
  input wire [WG_DIM_W-1:0] cmd_out_width;
  input wire [WG_DIM_W-1:0] cmd_width;
  input wire [WG_WORD_W-1:0] cmd_row_words;
  input wire [WG_PAD_W-1:0] cmd_pad_left;
  input wire [WG_PAD_W-1:0] cmd_pad_right;
  input wire [TAG_W-1:0] cmd_tag;

  // block records
  input wire record_valid;
  input wire [REC_W-1:0] record;
  output wire record_pop;

  // input feed streams
  input wire [(SLOTS+1)*LANE_W-1:0] feed_head_data;
  input wire [SLOTS:0] feed_head_valid;
  input wire feed_next_full;
  input wire feed_primed;
  output wire feed_advance;
  output wire feed_shift;

  // error streams
  input wire [N*LANE_W-1:0] error_head_data;
  input wire error_next_full;
  input wire error_primed;
  output wire error_advance;
  output wire error_shift;

  // array slots
  output reg dist_arr_valid;
  output reg dist_arr_last;
  output reg [N*LANE_W-1:0] dist_arr_row_data;
  output reg [N-1:0] dist_arr_row_act;
  output reg [N*LANE_W-1:0] dist_arr_col_data;
  output reg [N-1:0] dist_arr_col_act;
  output wire dist_arr_pre_valid;
  output wire [N*QN_FP32_W-1:0] dist_arr_pre_data;
  output wire [N-1:0] dist_arr_pre_full;
  input wire arr_dist_pre_ready;

  // preload vectors
  input wire preload_vector_valid;
  input wire [N*QN_FP32_W-1:0] preload_vector_data;
  input wire [N-1:0] preload_vector_full;
  output wire preload_vector_pop;
  input wire preload_stream_left;

  // writeback descriptors
  output reg dist_wb_desc_valid;
  input wire wb_dist_desc_ready;
  output reg [AW-1:0] dist_wb_desc_base;
  output reg [DESC_COUNT_W-1:0] dist_wb_desc_rows;
  output reg [WG_PHASES_W-1:0] dist_wb_desc_phases;
  output reg [DESC_COUNT_W-1:0] dist_wb_desc_cols;
  output reg [WG_TILE_W-1:0] dist_wb_desc_lane_tile;
  output reg dist_wb_desc_complete;
  output reg dist_wb_desc_combine;
  output reg dist_wb_desc_discard;
  output reg dist_wb_desc_last;
  output reg [TAG_W-1:0] dist_wb_desc_tag;

  output reg [MACS_W-1:0] dist_regs_macs;

  input wire [PHASE_W-1:0] slot_phase;
  input wire chain_credit;
  output wire credit_spend;
  output reg cmd_done;
  output wire idle;

  // record fields
  wire [SLOTS-1:0] record_feed_mask = record[WG_FEED_MASK+:SLOTS];
  wire record_tail = record[WG_TAIL];
  wire [WG_TAP_W-1:0] record_tail_offset = record[WG_TAIL_OFFSET+:WG_TAP_W];
  wire [WG_DIM_W-1:0] record_slots = record[WG_SLOTS+:WG_DIM_W];
  wire record_split = record[WG_SPLIT];
  wire [WG_ROWS_W-1:0] record_rows = record[WG_ROWS+:WG_ROWS_W];
  wire record_discard = record[WG_DISCARD];
  wire record_arm = record[WG_ARM];
  wire record_last = record[WG_LAST];
  wire record_stream_last = record[WG_STREAM_LAST];

  // block state
  reg loaded;
  reg positions_done;
  reg [WG_DIM_W-1:0] out_col;
  reg [WG_DIM_W-1:0] out_row;
  reg [PHASE_W-1:0] split_phase;
  reg [WG_KERNEL_W-1:0] pops_due;
  reg quad;
  reg swap;

  wire [PHASE_W-1:0] next_phase = slot_phase + 2'd1;
  wire quad_start = (next_phase == 2'd0);
  wire quad_end = (next_phase == 2'd3);
  wire row_end = (out_col == cmd_out_width - 7'd1);
  wire block_end = row_end && (out_row == cmd_out_height - 7'd1);

  // error stream step after a position
  wire error_word_end = (out_col[3:0] == LAST_LANE) || row_end;
  wire error_final = record_stream_last && block_end;
  wire error_ready = !error_word_end || error_final || error_next_full;
  wire no_positions = record_discard || (record_rows == 5'd0);
  wire data_ok = loaded && !positions_done && !no_positions && (pops_due == 5'd0) && feed_primed &&
      error_primed && error_ready;

  // position issue
  wire full_issue = !record_split && quad_start && data_ok;
  wire split_quad = record_split && quad_start && data_ok;
  wire split_active = record_split && (split_quad || (quad && !swap));
  wire split_issue = split_active && data_ok && (split_phase == next_phase);
  wire position_issue = full_issue || split_issue;
  wire position_end = record_split ? split_issue : (quad && !swap && quad_end);

  // swap quad
  wire swap_issue = quad_start && loaded && (positions_done || no_positions) && chain_credit &&
      !dist_wb_desc_valid;
  wire slot_active = full_issue || split_quad || swap_issue || quad;
  wire slot_last = swap_issue || (quad && swap);

  assign credit_spend = swap_issue;
  assign record_pop   = quad && swap && quad_end;

  // feed pops: one per position, K more before each output row
  reg signed [WG_IY_W-1:0] input_col;
  reg [WG_DIM_W-1:0] feed_row;
  wire signed [WG_IY_W-1:0] width_signed = $signed({1'b0, cmd_width});
  wire signed [WG_IY_W-1:0] input_col_last = width_signed - 8'sd1 + $signed({5'd0, cmd_pad_right});
  wire signed [WG_IY_W-1:0] input_col_first = -$signed({5'd0, cmd_pad_left});
  wire signed [WG_IY_W-1:0] word_top = $signed({1'b0, cmd_row_words - 3'd1, LAST_LANE});
  wire signed [WG_IY_W-1:0] last_word = $signed({1'b0, cmd_row_words - 3'd1, 4'h0});
  wire input_col_inside = (input_col >= 8'sd0) && (input_col < width_signed);
  wire input_col_word = (input_col >= 8'sd0) && (input_col <= word_top);
  wire feed_word_end = input_col_word &&
      ((input_col[3:0] == LAST_LANE) || (input_col == input_col_last));
  wire feed_final = record_stream_last && (feed_row == cmd_out_height - 7'd1) &&
      (input_col >= last_word);
  wire [WG_KERNEL_W-1:0] pops_added = !position_end ? 5'd0 : !row_end ? 5'd1 :
      (out_row == cmd_out_height - 7'd1) ? 5'd0 : cmd_kernel;
  wire [WG_KERNEL_W:0] pops_wanted = {1'b0, pops_due} + {1'b0, pops_added};
  wire hold = !record_split && ((full_issue || quad) && !quad_end);
  wire pop = (pops_wanted != 6'd0) && !hold && feed_primed &&
      (!feed_word_end || feed_final || feed_next_full);

  assign feed_advance = pop && feed_word_end;
  assign feed_shift = pop && !feed_word_end && input_col_word;
  assign error_advance = position_end && error_word_end;
  assign error_shift = position_end && !error_word_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_col <= 8'sd0;
      feed_row  <= 7'd0;
    end else if (restart) begin
      input_col <= input_col_first;
      feed_row  <= 7'd0;
    end else if (pop) begin
      input_col <= (input_col == input_col_last) ? input_col_first : input_col + 8'sd1;
      if (input_col == input_col_last)
        feed_row <= (feed_row == cmd_out_height - 7'd1) ? 7'd0 : feed_row + 7'd1;
    end
  end

  // skewed window
  reg [LANE_W-1:0] chain_data  [0:CHAIN-1];
  reg [ CHAIN-1:0] chain_valid;

  genvar link;
  generate
    for (link = 0; link < CHAIN; link = link + 1) begin : g_chain
      wire [LANE_W-1:0] upper_data;
      wire upper_valid;
      wire feed_here;
      wire [LANE_W-1:0] feed_data;
      wire feed_valid;
      if (link < SLOTS) begin : g_real
        assign feed_here  = record_feed_mask[link];
        assign feed_data  = feed_head_data[link*LANE_W+:LANE_W];
        assign feed_valid = feed_head_valid[link];
      end else begin : g_virtual
        localparam integer OFFSET_VALUE = link - SLOTS;
        localparam [WG_TAP_W-1:0] OFFSET = OFFSET_VALUE[3:0];
        assign feed_here  = record_tail && (record_tail_offset == OFFSET);
        assign feed_data  = feed_head_data[SLOTS*LANE_W+:LANE_W];
        assign feed_valid = feed_head_valid[SLOTS];
      end
      if (link < CHAIN - 1) begin : g_upper
        assign upper_data  = chain_data[link+1];
        assign upper_valid = chain_valid[link+1];
      end else begin : g_top
        assign upper_data  = {LANE_W{1'b0}};
        assign upper_valid = 1'b0;
      end
      always @(posedge clk) begin
        if (pop) chain_data[link] <= feed_here ? feed_data : upper_data;
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) chain_valid[link] <= 1'b0;
        else if (pop)
          chain_valid[link] <= feed_here ? (feed_valid && input_col_inside) : upper_valid;
      end
    end
  endgenerate

  // lanes of the next slot
  wire [PHASE_W-1:0] column_group = record_split ? 2'd0 : next_phase;
  wire [N*LANE_W-1:0] col_data_next;
  wire [N-1:0] col_act_next;
  wire [N-1:0] row_act_next;
  wire lanes_active = position_issue || (!record_split && quad && !swap);

  genvar column;
  generate
    for (column = 0; column < N; column = column + 1) begin : g_col
      localparam [LOGN-1:0] COLUMN = column;
      wire [LOGN+2:0] slot = {1'b0, column_group, COLUMN};
      assign col_data_next[column*LANE_W+:LANE_W] = chain_data[slot];
      assign col_act_next[column] = chain_valid[slot] &&
          ({{(4 - LOGN) {1'b0}}, slot} < record_slots) && lanes_active;
      assign row_act_next[column] = (column < record_rows) && lanes_active;
    end
  endgenerate

  reg [COUNT_W-1:0] col_count;
  reg [COUNT_W-1:0] row_count;
  integer lane;
  always @* begin
    col_count = {COUNT_W{1'b0}};
    row_count = {COUNT_W{1'b0}};
    for (lane = 0; lane < N; lane = lane + 1) begin
      col_count = col_count + {{(COUNT_W - 1) {1'b0}}, col_act_next[lane]};
      row_count = row_count + {{(COUNT_W - 1) {1'b0}}, row_act_next[lane]};
    end
  end
  wire [MACS_W-1:0] macs_next = {{(MACS_W - COUNT_W) {1'b0}}, row_count} *
      {{(MACS_W - COUNT_W) {1'b0}}, col_count};

  // slot registers and block walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_arr_valid <= 1'b0;
      dist_arr_last <= 1'b0;
      dist_arr_row_act <= {N{1'b0}};
      dist_arr_col_act <= {N{1'b0}};
      dist_regs_macs <= {MACS_W{1'b0}};
      cmd_done <= 1'b0;
      loaded <= 1'b0;
      positions_done <= 1'b0;
      quad <= 1'b0;
      swap <= 1'b0;
      out_col <= 7'd0;
      out_row <= 7'd0;
      split_phase <= 2'd0;
      pops_due <= 5'd0;
    end else begin
      dist_arr_valid <= slot_active;
      dist_arr_last <= slot_last;
      dist_arr_row_act <= row_act_next;
      dist_arr_col_act <= col_act_next;
      dist_regs_macs <= macs_next;
      cmd_done <= 1'b0;

      if (quad_start) begin
        quad <= full_issue || split_quad || swap_issue;
        swap <= swap_issue;
      end else if (quad_end) begin
        quad <= 1'b0;
        swap <= 1'b0;
      end

      if (restart) begin
        loaded <= 1'b0;
      end else if (record_pop) begin
        loaded   <= 1'b0;
        cmd_done <= record_last;
      end else if (!loaded && record_valid) begin
        loaded <= 1'b1;
        positions_done <= 1'b0;
        out_col <= 7'd0;
        out_row <= 7'd0;
        split_phase <= 2'd0;
      end

      if (!loaded && record_valid && !restart) pops_due <= no_positions ? 5'd0 : cmd_kernel;
      else pops_due <= pops_wanted[4:0] - {4'd0, pop};

      if (position_end) begin
        split_phase <= split_phase + 2'd1;
        out_col <= row_end ? 7'd0 : out_col + 7'd1;
        if (row_end) out_row <= out_row + 7'd1;
        if (block_end) positions_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    dist_arr_row_data <= error_head_data;
    dist_arr_col_data <= col_data_next;
  end

  // preload feed
  /* verilator lint_off PINCONNECTEMPTY */
  qn_dist_preload #(
      .N(N)
  ) u_preload (
      .clk               (clk),
      .rst_n             (rst_n),
      .swap              (swap_issue),
      .arm               (record_arm),
      .pre_vec_valid     (preload_vector_valid),
      .pre_vec_data      (preload_vector_data),
      .pre_vec_full      (preload_vector_full),
      .pre_vec_pop       (preload_vector_pop),
      .pre_stream_left   (preload_stream_left),
      .dist_arr_pre_valid(dist_arr_pre_valid),
      .dist_arr_pre_data (dist_arr_pre_data),
      .dist_arr_pre_full (dist_arr_pre_full),
      .arr_dist_pre_ready(arr_dist_pre_ready),
      .chain_fed         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // descriptor of the swap group, phases past the slots of a last pass are not written
  wire [WG_DIM_W-1:0] phases_used = (record_slots + N[6:0] - 7'd1) >> LOGN;
  // The writeback applies cols to the last phase alone and writes every column of the phases
  // before it, so a ragged last pass fits one block.
  // verilator lint_off UNUSEDSIGNAL
  // at most N columns are left in the last phase
  wire [WG_DIM_W-1:0] cols_last = record_slots - ((phases_used - 7'd1) << LOGN);
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_wb_desc_valid <= 1'b0;
    else if (swap_issue) dist_wb_desc_valid <= 1'b1;
    else if (wb_dist_desc_ready) dist_wb_desc_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (swap_issue) begin
      dist_wb_desc_base <= record[WG_GRAD_BASE+:AW] +
          {{(AW - 1) {1'b0}}, (N == 4) && record[WG_ROW_TILE+1]};
      dist_wb_desc_rows <= record_rows;
      dist_wb_desc_phases <= record_split ? 3'd4 : phases_used[2:0];
      dist_wb_desc_cols <= record_split ? record_slots[4:0] : cols_last[4:0];
      dist_wb_desc_lane_tile <= (N == 4) ? {1'b0, record[WG_ROW_TILE]} : 2'd0;
      dist_wb_desc_complete <= record[WG_COMPLETE];
      dist_wb_desc_combine <= record_split;
      dist_wb_desc_discard <= record_discard;
      dist_wb_desc_last <= record_last;
      dist_wb_desc_tag <= cmd_tag;
    end
  end

  assign idle = !loaded && !quad;

endmodule
