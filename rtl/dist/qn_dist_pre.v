// Preload stream for accumulating outer products.
// For every block we read the FP32 target values of its 4N accumulators from the scratchpad and
// hand them out as preload vectors in the order the chain takes them, (row N-1, phase 3) first.
// Rows and phases outside the block give empty vectors without a read. All reads use port 0, so
// the words come back in order and a vector takes one or two of them, or half of one for N = 4.
module qn_dist_pre #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TILE_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire              start,
    input wire [    AW-1:0] cst_target,
    input wire [       7:0] cst_target_words,
    input wire [      10:0] cst_neurons,
    input wire [TILE_W-1:0] cst_neuron_tiles,
    input wire [       6:0] cst_full_tiles,
    input wire [       3:0] cst_partial_features,

    // scratchpad reads
    output wire              pre_req,
    output wire [    AW-1:0] pre_addr,
    input  wire              pre_take,
    input  wire              pre_ret_valid,
    input  wire [WORD_W-1:0] pre_ret_data,

    // preload vectors
    output reg             vec_valid,
    output reg  [N*32-1:0] vec_data,
    output reg  [   N-1:0] vec_full,
    input  wire            vec_pop,

    output wire stream_left
);

  `include "qn_params.vh"

  localparam integer NW = $clog2(N);
  localparam integer Q_DEPTH = 8;
  localparam integer Q_CNT_W = $clog2(Q_DEPTH + 1);
  localparam [Q_CNT_W-1:0] Q_FULL = Q_DEPTH[Q_CNT_W-1:0];
  localparam [Q_CNT_W-1:0] TWO_WORDS = 2;
  localparam [NW-1:0] ROW_LAST = N[NW-1:0] - 1'b1;
  localparam [10:0] N_NEURONS = N[10:0];
  localparam [4:0] N_ROWS = N[4:0];
  localparam [6:0] PHASE_CNT = QN_PHASES[6:0];
  localparam integer SLICE_W = (N < 16) ? $clog2(16 / N) : 1;
  localparam integer SLICES = 16 / N;
  localparam [SLICE_W-1:0] SLICE_LAST = SLICES[SLICE_W-1:0] - 1'b1;
  localparam integer DESC_W = N + 4;

  // block walk
  reg active;
  reg [TILE_W-1:0] neuron_tile;
  reg [SLICE_W-1:0] slice;
  reg [6:0] column_tile;
  reg partial_tile;
  reg [AW-1:0] tile_target_base;
  reg [4:0] block_rows;
  reg [2:0] block_phases;
  reg [4:0] block_cols;
  reg [1:0] block_lane_tile;
  reg block_ready;

  // vector walk
  reg [NW-1:0] vector_row;
  reg [1:0] vector_phase;
  reg [AW-1:0] row_addr;
  reg second;

  wire [6:0] next_column_block = column_tile + 7'd4;
  wire last_tile_block = partial_tile ||
      (next_column_block >= cst_full_tiles && cst_partial_features == 4'd0);
  wire last_neuron_tile = (neuron_tile == cst_neuron_tiles - 1'b1);
  wire [10:0] first_neuron = {{(11 - TILE_W) {1'b0}}, neuron_tile} << NW;
  wire [3:0] slice_first = {{(4 - SLICE_W) {1'b0}}, slice} * N_ROWS[3:0];
  wire [3:0] slice_end = slice_first + N_ROWS[3:0];
  wire last_slice = (slice == SLICE_LAST) || (partial_tile && slice_end >= cst_partial_features);
  wire [3:0] slice_features = cst_partial_features - slice_first;
  wire [10:0] neurons_left = cst_neurons - first_neuron;
  wire [6:0] tiles_left = cst_full_tiles - column_tile;
  wire [AW-1:0] row_words = {{(AW - 8) {1'b0}}, cst_target_words};
  wire [AW-1:0] tile_words = row_words << NW;

  wire row_ok = ({{(5 - NW) {1'b0}}, vector_row} < block_rows);
  wire phase_ok = ({1'b0, vector_phase} < block_phases);
  wire need_low = row_ok && phase_ok;
  wire need_high = need_low && (block_cols > 5'd8);
  wire [N-1:0] col_therm;
  wire [    AW-1:0] word_addr = row_addr + {{(AW - 3) {1'b0}}, vector_phase, 1'b0} +
      {{(AW - 1) {1'b0}}, second};
  wire vec_last = (vector_row == {NW{1'b0}}) && (vector_phase == 2'd0);

  genvar gc;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_cols
      assign col_therm[gc] = (gc < block_cols);
    end
  endgenerate

  // word credit and descriptor room
  reg  [Q_CNT_W-1:0] credit;
  wire               desc_ready;
  wire               word_valid;
  wire               word_pop;
  wire [ WORD_W-1:0] word_data;
  wire [Q_CNT_W-1:0] word_count;
  wire               word_push_ready;
  wire               desc_valid;
  wire               desc_pop;
  wire [ DESC_W-1:0] desc_head;
  wire [Q_CNT_W-1:0] desc_count;

  wire               room = (credit >= TWO_WORDS) && desc_ready;
  wire               walking = active && block_ready;
  wire               first_take = walking && !second && room && need_low && pre_take;
  assign pre_req  = walking && (second || (room && need_low));
  assign pre_addr = word_addr;
  wire vec_done = walking &&
      (second ? pre_take : (room && (!need_low || (pre_take && !need_high))));
  wire desc_push = vec_done;
  wire [DESC_W-1:0] desc_in = {
    block_lane_tile, need_high, need_low, (need_low ? col_therm : {N{1'b0}})
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit <= Q_FULL;
    else
      credit <= credit -
          (first_take ? {{(Q_CNT_W - 2) {1'b0}}, need_high, !need_high} : {Q_CNT_W{1'b0}}) +
          {{(Q_CNT_W - 1) {1'b0}}, word_pop};
  end

  // walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      block_ready <= 1'b0;
      second <= 1'b0;
    end else begin
      if (start) begin
        active <= 1'b1;
        block_ready <= 1'b0;
        second <= 1'b0;
      end else if (active && !block_ready) begin
        block_ready <= 1'b1;
      end else if (vec_done && vec_last) begin
        block_ready <= 1'b0;
        if (last_neuron_tile && last_tile_block && last_slice) active <= 1'b0;
      end
      if (vec_done) second <= 1'b0;
      else if (first_take && need_high) second <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      neuron_tile <= {TILE_W{1'b0}};
      slice <= {SLICE_W{1'b0}};
      column_tile <= 7'd0;
      partial_tile <= (cst_full_tiles == 7'd0);
      tile_target_base <= cst_target;
    end else if (active && !block_ready) begin
      block_rows <= (neurons_left >= N_NEURONS) ? N_ROWS : neurons_left[4:0];
      block_phases <= partial_tile ? 3'd1 :
          (tiles_left >= PHASE_CNT) ? PHASE_CNT[2:0] : tiles_left[2:0];
      block_cols <= (partial_tile && {1'b0, slice_features} < N_ROWS) ? {1'b0, slice_features} :
          N_ROWS;
      block_lane_tile <= {1'b0, slice_first[2]};
      vector_row <= ROW_LAST;
      vector_phase <= 2'd3;
      row_addr <= tile_target_base + tile_words - row_words +
          {{(AW - 8) {1'b0}}, column_tile, slice_first[3]};
    end else if (vec_done) begin
      vector_phase <= vector_phase - 2'd1;
      if (vector_phase == 2'd0) begin
        vector_row <= vector_row - 1'b1;
        row_addr   <= row_addr - row_words;
      end
      if (vec_last && !last_slice) begin
        slice <= slice + 1'b1;
      end else if (vec_last) begin
        slice <= {SLICE_W{1'b0}};
        if (last_tile_block) begin
          neuron_tile <= neuron_tile + 1'b1;
          column_tile <= 7'd0;
          partial_tile <= (cst_full_tiles == 7'd0);
          tile_target_base <= tile_target_base + tile_words;
        end else if (!partial_tile && next_column_block < cst_full_tiles) begin
          column_tile <= next_column_block;
        end else begin
          column_tile  <= cst_full_tiles;
          partial_tile <= 1'b1;
        end
      end
    end
  end

  // returned words and vector descriptors
  qn_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(Q_DEPTH)
  ) u_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pre_ret_valid),
      .push_ready(word_push_ready),
      .push_data (pre_ret_data),
      .pop_valid (word_valid),
      .pop_ready (word_pop),
      .pop_data  (word_data),
      .count     (word_count)
  );

  qn_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(Q_DEPTH)
  ) u_desc (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(desc_push),
      .push_ready(desc_ready),
      .push_data (desc_in),
      .pop_valid (desc_valid),
      .pop_ready (desc_pop),
      .pop_data  (desc_head),
      .count     (desc_count)
  );

  // vector assembly, low word first
  reg high;
  reg [WORD_W-1:0] low_word;
  wire [1:0] head_lane_tile = desc_head[N+2+:2];
  wire head_need_high = desc_head[N+1];
  wire head_need_low = desc_head[N];
  wire [N-1:0] head_full = desc_head[N-1:0];
  wire out_free = !vec_valid || vec_pop;
  wire emit_empty = !high && desc_valid && out_free && !head_need_low;
  wire emit_low = !high && desc_valid && out_free && head_need_low && !head_need_high && word_valid;
  wire take_low = !high && desc_valid && head_need_low && head_need_high && word_valid;
  wire emit_high = high && desc_valid && out_free && word_valid;
  wire [N*32-1:0] pair;

  generate
    if (N * 32 == 2 * WORD_W) begin : g_two_words
      wire unused_lane_tile = ^head_lane_tile;
      assign pair = emit_high ? {word_data, low_word} : {{WORD_W{1'b0}}, word_data};
    end else begin : g_one_word
      // a narrow array takes its lanes from one word, at the block's lane tile
      wire unused_high = ^low_word;
      assign pair = word_data[head_lane_tile*N*32+:N*32];
    end
  endgenerate

  assign word_pop = emit_low || take_low || emit_high;
  assign desc_pop = emit_empty || emit_low || emit_high;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high <= 1'b0;
      vec_valid <= 1'b0;
    end else begin
      if (take_low) high <= 1'b1;
      else if (emit_high) high <= 1'b0;
      if (emit_empty || emit_low || emit_high) vec_valid <= 1'b1;
      else if (vec_pop) vec_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_low) low_word <= word_data;
    if (emit_empty || emit_low || emit_high) begin
      vec_data <= emit_empty ? {(N * 32) {1'b0}} : pair;
      vec_full <= head_full;
    end
  end

  assign stream_left = active || desc_valid || high || vec_valid;

  // queue fills are bounded by the reservations above
  wire unused_counts = ^{word_count, desc_count, word_push_ready};

endmodule
