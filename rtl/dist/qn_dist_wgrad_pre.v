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
    input wire clk,
    input wire rst_n,

    // block records
    input  wire             rec_valid,
    input  wire [REC_W-1:0] rec,
    output wire             rec_pop,

    // reads
    output wire          item_valid,
    input  wire          item_ready,
    output wire [AW-1:0] item_addr,
    output wire [   6:0] item_index,
    output wire          item_read,

    input wire              ret_valid,
    input wire [$clog2(N)+1:0] ret_index,
    input wire              ret_row_valid,
    input wire [WORD_W-1:0] ret_data,

    // preload vectors
    output reg             vec_valid,
    output reg  [N*32-1:0] vec_data,
    output reg  [   N-1:0] vec_full,
    input  wire            vec_pop,

    input  wire walk_left,
    output wire stream_left
);

  `include "qn_dist_wgrad_rec.vh"

  localparam integer NW = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam [6:0] SLOT_CNT = SLOTS[6:0];
  localparam [6:0] N_CNT = N[6:0];
  localparam integer ROW_W = (N == 16) ? 3 : NW;
  localparam integer ROW_MAX = (N == 16) ? 7 : N - 1;
  localparam [ROW_W-1:0] ROW_TOP = ROW_MAX[ROW_W-1:0];

  wire [6:0] r_slots = rec[R_SLOTS+:7];
  wire r_split = rec[R_SPLIT];
  wire [4:0] r_rows = rec[R_ROWS+:5];
  wire [AW-1:0] r_cbase = rec[R_CBASE+:AW];
  wire [1:0] r_tile = rec[R_TILE+:2];
  wire [6:0] entries = r_split ? N_CNT : SLOT_CNT;

  // half walk
  reg busy;
  reg half;
  reg filling;
  reg [6:0] sent;
  reg [6:0] landed;
  reg emitting;
  reg [ROW_W-1:0] row;
  reg [1:0] phase;

  wire first_half = (N == 16) ? 1'b1 : r_tile[1];
  wire last_half = (N == 16) ? !half : 1'b1;
  wire fill_done = filling && (sent == entries) && (landed == entries);
  wire emit = emitting && (!vec_valid || vec_pop);
  wire emit_last = emit && (row == {ROW_W{1'b0}}) && (phase == 2'd0);

  assign item_valid = filling && (sent != entries);
  assign item_addr = r_cbase + {{(AW - 8) {1'b0}}, sent, 1'b0} + {{(AW - 1) {1'b0}}, half};
  assign item_index = sent;
  assign item_read = (sent < r_slots) && (r_rows != 5'd0);
  assign rec_pop = emit_last && last_half;
  assign stream_left = walk_left || rec_valid || vec_valid;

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
      if (!busy && rec_valid) begin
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
      if (ret_valid && !(fill_done || emit_last)) landed <= landed + 7'd1;
    end
  end

  // word buffer
  reg [WORD_W-1:0] buffer[0:SLOTS-1];
  reg [SLOTS-1:0] buffer_vld;

  always @(posedge clk) begin
    if (ret_valid) buffer[ret_index] <= ret_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_vld <= {SLOTS{1'b0}};
    else if (ret_valid) buffer_vld[ret_index] <= ret_row_valid;
  end

  // vector of (row, phase)
  wire [2:0] sub;
  wire [4:0] row_chan;

  generate
    if (N == 16) begin : g_two_halves
      wire unused_tile = r_tile[0];
      assign sub = row;
      assign row_chan = {1'b0, half, row};
    end else begin : g_one_half
      assign sub = {r_tile[0], row};
      assign row_chan = {{(5 - NW) {1'b0}}, row};
    end
  endgenerate
  wire row_ok = (row_chan < r_rows) && (!r_split || phase == 2'd0);
  wire [N*32-1:0] lanes;
  wire [N-1:0] lanes_full;

  genvar gc;
  generate
    for (gc = 0; gc < N; gc = gc + 1) begin : g_lane
      wire [NW+1:0] entry = r_split ? gc : {phase, {NW{1'b0}}} + gc;
      wire [WORD_W-1:0] word = buffer[entry];
      assign lanes[gc*32+:32] = word[{sub, 5'd0}+:32];
      assign lanes_full[gc] = buffer_vld[entry] && row_ok;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) vec_valid <= 1'b0;
    else if (emit) vec_valid <= 1'b1;
    else if (vec_pop) vec_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (emit) begin
      vec_data <= lanes;
      vec_full <= lanes_full;
    end
  end

endmodule
