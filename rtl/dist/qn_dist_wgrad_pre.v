// Preload transposer of the accumulating weight gradient.
// A gradient word holds eight output channels of one slot, while a preload vector holds one
// channel across the slots of a phase. We read one half of the block's words (channels 8 to 15,
// then 0 to 7) into a buffer of 4N words and send its vectors in chain order, (row N-1, phase 3)
// first. At N = 4 the row tile lies inside one half and one fill serves the block.
module qn_dist_wgrad_pre #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer REC_W = 8
) (
    clk,
    rst_n,
    record_valid,
    record,
    record_pop,
    item_valid,
    item_ready,
    item_addr,
    item_index,
    item_read,
    return_valid,
    return_index,
    return_row_valid,
    return_data,
    vector_valid,
    vector_data,
    vector_full,
    vector_pop,
    walk_left,
    stream_left
);

  `include "qn_params.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam [WG_DIM_W-1:0] SLOT_COUNT = SLOTS[WG_DIM_W-1:0];
  localparam [WG_DIM_W-1:0] N_COUNT = N[WG_DIM_W-1:0];
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer ROW_W = (N == 16) ? 3 : LOGN;
  localparam integer ROW_MAX = (N == 16) ? 7 : N - 1;
  localparam [ROW_W-1:0] ROW_TOP = ROW_MAX[ROW_W-1:0];

  input wire clk;
  input wire rst_n;

  // block records
  input wire record_valid;
  input wire [REC_W-1:0] record;
  output wire record_pop;

  // reads
  output wire item_valid;
  input wire item_ready;
  output wire [AW-1:0] item_addr;
  output wire [WG_DIM_W-1:0] item_index;
  output wire item_read;

  input wire return_valid;
  input wire [LOGN+1:0] return_index;
  input wire return_row_valid;
  input wire [WORD_W-1:0] return_data;

  // preload vectors
  output reg vector_valid;
  output reg [N*QN_FP32_W-1:0] vector_data;
  output reg [N-1:0] vector_full;
  input wire vector_pop;

  input wire walk_left;
  output wire stream_left;

  wire [WG_DIM_W-1:0] record_slots = record[WG_SLOTS+:WG_DIM_W];
  wire record_split = record[WG_SPLIT];
  wire [WG_ROWS_W-1:0] record_rows = record[WG_ROWS+:WG_ROWS_W];
  wire [AW-1:0] record_grad_base = record[WG_GRAD_BASE+:AW];
  wire [WG_TILE_W-1:0] record_row_tile = record[WG_ROW_TILE+:WG_TILE_W];
  wire [WG_DIM_W-1:0] entries = record_split ? N_COUNT : SLOT_COUNT;

  // half walk
  reg busy;
  reg half;
  reg filling;
  reg [WG_DIM_W-1:0] sent;
  reg [WG_DIM_W-1:0] landed;
  reg emitting;
  reg [ROW_W-1:0] row;
  reg [PHASE_W-1:0] phase;

  wire first_half = (N == 16) ? 1'b1 : record_row_tile[1];
  wire last_half = (N == 16) ? !half : 1'b1;
  wire fill_done = filling && (sent == entries) && (landed == entries);
  wire emit = emitting && (!vector_valid || vector_pop);
  wire emit_last = emit && (row == {ROW_W{1'b0}}) && (phase == 2'd0);

  assign item_valid = filling && (sent != entries);
  assign item_addr = record_grad_base + {{(AW - 8) {1'b0}}, sent, 1'b0} + {{(AW - 1) {1'b0}}, half};
  assign item_index = sent;
  assign item_read = (sent < record_slots) && (record_rows != 5'd0);
  assign record_pop = emit_last && last_half;
  assign stream_left = walk_left || record_valid || vector_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      filling <= 1'b0;
      emitting <= 1'b0;
      half <= 1'b0;
      sent <= 7'd0;
      landed <= 7'd0;
      row <= {ROW_W{1'b0}};
      phase <= 2'd0;
    end else begin
      if (!busy && record_valid) begin
        busy <= 1'b1;
        filling <= 1'b1;
        half <= first_half;
        sent <= 7'd0;
        landed <= 7'd0;
      end else if (fill_done) begin
        filling <= 1'b0;
        emitting <= 1'b1;
        row <= ROW_TOP;
        phase <= 2'd3;
      end else if (emit) begin
        phase <= phase - 2'd1;
        if (phase == 2'd0) row <= row - 1'b1;
        if (emit_last) begin
          emitting <= 1'b0;
          if (last_half) begin
            busy <= 1'b0;
          end else begin
            filling <= 1'b1;
            half <= 1'b0;
            sent <= 7'd0;
            landed <= 7'd0;
          end
        end
      end
      if (item_valid && item_ready && !(fill_done || emit_last)) sent <= sent + 7'd1;
      if (return_valid && !(fill_done || emit_last)) landed <= landed + 7'd1;
    end
  end

  // Word buffer. Every vector reads one lane of N different words, so the words are registers of
  // their own rather than a RAM.
  wire [SLOTS*WORD_W-1:0] buffer;
  reg [SLOTS-1:0] buffer_valid;

  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      reg [WORD_W-1:0] word;

      always @(posedge clk) begin
        if (return_valid && return_index == slot) word <= return_data;
      end

      assign buffer[slot*WORD_W+:WORD_W] = word;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_valid <= {SLOTS{1'b0}};
    else if (return_valid) buffer_valid[return_index] <= return_row_valid;
  end

  // vector of (row, phase)
  wire [2:0] row_word;
  wire [WG_ROWS_W-1:0] row_channel;

  generate
    if (N == 16) begin : g_two_halves
      wire unused_tile = record_row_tile[0];
      assign row_word = row;
      assign row_channel = {1'b0, half, row};
    end else begin : g_one_half
      assign row_word = {record_row_tile[0], row};
      assign row_channel = {{(WG_ROWS_W - LOGN) {1'b0}}, row};
    end
  endgenerate
  wire row_active = (row_channel < record_rows) && (!record_split || phase == 2'd0);
  wire [N*32-1:0] lanes;
  wire [N-1:0] lanes_full;

  // column c of phase p reads word pN + c
  genvar column;
  genvar source;
  generate
    for (column = 0; column < N; column = column + 1) begin : g_lane
      wire [PHASE_W-1:0] entry_phase = record_split ? {PHASE_W{1'b0}} : phase;
      wire [QN_PHASES*WORD_W-1:0] phase_words;
      wire [QN_PHASES-1:0] phase_valid;

      for (source = 0; source < QN_PHASES; source = source + 1) begin : g_source
        assign phase_words[source*WORD_W+:WORD_W] = buffer[(source*N+column)*WORD_W+:WORD_W];
        assign phase_valid[source] = buffer_valid[source*N+column];
      end

      wire [WORD_W-1:0] word = phase_words[entry_phase*WORD_W+:WORD_W];
      assign lanes[column*32+:32] = word[{row_word, 5'd0}+:32];
      assign lanes_full[column]   = phase_valid[entry_phase] && row_active;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vector_valid <= 1'b0;
    else if (emit) vector_valid <= 1'b1;
    else if (vector_pop) vector_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (emit) begin
      vector_data <= lanes;
      vector_full <= lanes_full;
    end
  end

endmodule
