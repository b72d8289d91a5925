// Block walker of the weight-gradient sequencer.
// We decode CONV_WGRAD in a four-stage setup and walk its blocks (output-channel tile, pass, row
// tile). For each pass a group walk finds the slot mask and the start of the next pass, and each
// block goes out as one record to the fetchers, the preload transposer and the slot issue.
module qn_dist_wgrad_walk #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 4 * N + 41 + 3 * AW
) (
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,
    input wire             port_idle,

    // command constants
    output wire [      4:0] cmd_kernel,
    output wire [      6:0] cmd_height,
    output wire [      6:0] cmd_width,
    output wire             cmd_accumulate,
    output reg  [TAG_W-1:0] cmd_tag,
    output reg  [      2:0] cmd_pad_left,
    output reg  [      2:0] cmd_pad_right,
    output reg  [      6:0] cmd_out_height,
    output reg  [      6:0] cmd_out_width,
    output reg  [      2:0] cmd_row_words,
    output reg  [      2:0] cmd_error_words,
    output reg  [   AW-1:0] cmd_channel_step,
    output reg  [   AW-1:0] cmd_error_plane,

    // block records
    output wire [REC_W-1:0] record,
    input  wire             fetch_ready,
    input  wire             preload_ready,
    input  wire             issue_ready,
    output wire             fetch_push,
    output wire             preload_push,
    output wire             issue_push,

    output wire restart,
    output wire busy
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_wgrad_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer SLOTS = 4 * N;
  localparam [WG_DIM_W-1:0] SLOT_COUNT = SLOTS[6:0];
  localparam [WG_TILE_SLOTS_W-1:0] SLOT_COUNT_WIDE = SLOTS[14:0];
  localparam [WG_TILE_SLOTS_W-1:0] N_COUNT_WIDE = N[14:0];
  localparam [WG_DIM_W-1:0] N_ROWS = N[6:0];
  localparam [WG_DIM_W-1:0] TILE_CHANNELS = 7'd16;
  localparam [WG_DIM_W-1:0] TWO_TILES = 7'd32;
  localparam integer TILE_CHANNELS_LOG = 4;

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_SETUP = 3'd1;
  localparam [STATE_W-1:0] S_DISCARD = 3'd2;
  localparam [STATE_W-1:0] S_PASS = 3'd3;
  localparam [STATE_W-1:0] S_EMIT = 3'd4;
  localparam [STATE_W-1:0] S_START = 3'd5;
  localparam [STATE_W-1:0] S_ZERO = 3'd6;

  // command fields
  reg [CMD_W-1:0] command;
  wire [3:0] field_edge = command[QN_F_ARR_EDGE_LSB+:QN_F_ARR_EDGE_W];
  wire [WG_PAD_W-1:0] field_pad = command[QN_F_ARR_PAD_LSB+:QN_F_ARR_PAD_W];
  wire [AW-1:0] field_input = command[QN_F_ARR_A_LSB+:AW];
  wire [AW-1:0] field_error = command[QN_F_ARR_B_LSB+:AW];
  wire [AW-1:0] field_grad = command[QN_F_ARR_C_LSB+:AW];
  wire field_accumulate = command[QN_F_ARR_ACC];
  wire [WG_DIM_W-1:0] field_cin = {1'b0, command[QN_F_CONV_CIN_LSB+:QN_F_CONV_CIN_W]} + 7'd1;
  wire [WG_DIM_W-1:0] field_cout = {1'b0, command[QN_F_CONV_COUT_LSB+:QN_F_CONV_COUT_W]} + 7'd1;
  wire [WG_DIM_W-1:0] field_height = {1'b0, command[QN_F_CONV_H_LSB+:QN_F_CONV_H_W]} + 7'd1;
  wire [WG_DIM_W-1:0] field_width = {1'b0, command[QN_F_CONV_W_LSB+:QN_F_CONV_W_W]} + 7'd1;
  wire [WG_KERNEL_W-1:0] field_kernel = {1'b0, command[QN_F_CONV_K_LSB+:QN_F_CONV_K_W]} + 5'd1;

  // setup, one stage a cycle
  localparam integer SETUP_STAGE_W = 2;
  localparam [SETUP_STAGE_W-1:0] SETUP_PADS = 2'd0;
  localparam [SETUP_STAGE_W-1:0] SETUP_SIZES = 2'd1;
  localparam [SETUP_STAGE_W-1:0] SETUP_ERROR_WORDS = 2'd2;
  localparam [SETUP_STAGE_W-1:0] SETUP_LAST = 2'd3;

  reg [WG_PAD_W-1:0] pad_top;
  reg [WG_SQUARE_W-1:0] kernel_square;
  reg [WG_TILE_SLOTS_W-1:0] tile_slots;
  reg [AW-1:0] input_row_first;
  reg [SETUP_STAGE_W-1:0] setup_stage;

  wire [WG_PAD_W-1:0] pad_bottom = field_edge[QN_EDGE_BOTTOM] ? field_pad : 3'd0;
  wire [WG_DIM_W-1:0] out_height_value = field_height + {4'd0, pad_top} + {4'd0, pad_bottom} -
      {2'd0, field_kernel} + 7'd1;
  wire [WG_DIM_W-1:0] out_width_value = field_width + {4'd0, cmd_pad_left} +
      {4'd0, cmd_pad_right} - {2'd0, field_kernel} + 7'd1;
  wire [AW-1:0] row_step = {{(AW - 3) {1'b0}}, cmd_row_words};
  wire [AW-1:0] rows_per_channel = {{(AW - 7) {1'b0}}, field_height} -
      {{(AW - 5) {1'b0}}, field_kernel} + 1'b1;

  always @(posedge clk) begin
    if (start) begin
      command <= start_cmd;
      cmd_tag <= start_tag;
    end
    case (setup_stage)
      SETUP_PADS: begin
        pad_top <= field_edge[QN_EDGE_TOP] ? field_pad : 3'd0;
        cmd_pad_left <= field_edge[QN_EDGE_LEFT] ? field_pad : 3'd0;
        cmd_pad_right <= field_edge[QN_EDGE_RIGHT] ? field_pad : 3'd0;
        cmd_row_words <= field_width[6:4] + {2'd0, field_width[3:0] != 4'd0};
        kernel_square <= {4'd0, field_kernel} * {4'd0, field_kernel};
      end
      SETUP_SIZES: begin
        cmd_out_height <= out_height_value;
        cmd_out_width <= out_width_value;
        tile_slots <= {8'd0, field_cin} * {6'd0, kernel_square};
        cmd_channel_step <= rows_per_channel * row_step;
        input_row_first <= field_input - {{(AW - 3) {1'b0}}, pad_top} * row_step;
      end
      SETUP_ERROR_WORDS: begin
        cmd_error_words <= cmd_out_width[6:4] + {2'd0, cmd_out_width[3:0] != 4'd0};
      end
      default: begin
        cmd_error_plane <= {{(AW - 7) {1'b0}}, cmd_out_height} *
            {{(AW - 3) {1'b0}}, cmd_error_words};
      end
    endcase
  end

  // block walk
  reg [STATE_W-1:0] state;
  reg discard_second;
  reg [WG_COUT_TILE_W-1:0] cout_tile;
  reg [WG_COUT_TILE_W-1:0] cout_tile_last;
  reg [WG_DIM_W-1:0] cout_rows_left;
  reg [WG_TILE_SLOTS_W-1:0] slots_left;
  reg [AW-1:0] grad_tile_base;
  reg [AW-1:0] grad_pass_base;
  reg [AW-1:0] error_tile_base;
  reg [AW-1:0] error_row_base;
  reg [WG_TILE_W-1:0] row_tile;
  reg [WG_DIM_W-1:0] rows_left;

  // pass start and the group walk that finds the next one
  reg [WG_TAP_W-1:0] pass_kx_first;
  reg [WG_TAP_W-1:0] pass_ky_first;
  reg [AW-1:0] pass_input_row;
  reg signed [WG_IY_W-1:0] pass_iy_first;
  reg [WG_DIM_W-1:0] group_slot;
  reg [WG_TAP_W-1:0] group_ky;
  reg [AW-1:0] group_input_row;
  reg signed [WG_IY_W-1:0] group_iy;
  reg [SLOTS-1:0] group_mask;
  reg group_tail;
  reg [WG_TAP_W-1:0] group_tail_offset;
  reg [WG_TAP_W-1:0] next_kx_first;

  wire [WG_TAP_W-1:0] kernel_last = field_kernel[3:0] - 4'd1;
  wire signed [WG_IY_W-1:0] iy_top = -$signed({5'd0, pad_top});
  wire [WG_DIM_W-1:0] group_first = group_slot - {2'd0, field_kernel} + 7'd1;
  // A last pass of more than N slots that are not a multiple of N goes as two blocks, the whole
  // phases and then the rest, because a transposed descriptor writes the same columns in every
  // phase. Both keep the sequential order of a full pass.
  reg tail_part;
  wire slots_fit = (slots_left <= SLOT_COUNT_WIDE);
  wire [LOGN-1:0] slots_left_low = slots_left[LOGN-1:0];
  wire ragged = slots_fit && (slots_left > N_COUNT_WIDE) && (slots_left_low != {LOGN{1'b0}}) &&
      !tail_part;
  wire [WG_DIM_W-1:0] pass_length = !slots_fit ? SLOT_COUNT :
      ragged ? slots_left[6:0] - {{(7 - LOGN) {1'b0}}, slots_left_low} : slots_left[6:0];
  wire walk_end = (group_slot >= pass_length);
  wire last_pass = slots_fit && !ragged;
  wire row_tile_last = (rows_left <= N_ROWS);

  // block records
  wire discard_block = (state == S_DISCARD);
  wire emit = (state == S_EMIT) && fetch_ready && (preload_ready || !field_accumulate) &&
      issue_ready;
  wire emit_discard = discard_block && issue_ready;
  wire final_pass = last_pass && (cout_tile == cout_tile_last);

  // At N = 4 an output-channel tile of at most eight channels never reaches its second FP32
  // word, so we close the pass with a block that has no rows and only writes that word as +0.
  wire need_zero = (N == 4) && !row_tile[1];
  wire zero_block = (state == S_ZERO);
  wire emit_zero = zero_block && issue_ready && (preload_ready || !field_accumulate);
  wire pass_done = (emit && row_tile_last && !need_zero) || emit_zero;

  assign record[WG_FEED_MASK+:SLOTS] = group_mask;
  assign record[WG_TAIL] = group_tail;
  assign record[WG_TAIL_OFFSET+:WG_TAP_W] = group_tail_offset;
  assign record[WG_SLOTS+:WG_DIM_W] = pass_length;
  assign record[WG_SPLIT] = (slots_left <= N_COUNT_WIDE) && !tail_part;
  assign record[WG_ROWS+:WG_ROWS_W] = zero_block ? 5'd0 :
      row_tile_last ? rows_left[4:0] : N_ROWS[4:0];
  assign record[WG_DISCARD] = discard_block;
  assign record[WG_ARM] = discard_block && !discard_second;
  assign record[WG_LAST] = !discard_block && final_pass &&
      (zero_block || (row_tile_last && !need_zero));
  assign record[WG_GRAD_BASE+:AW] = grad_pass_base;
  assign record[WG_ROW_TILE+:WG_TILE_W] = zero_block ? 2'd2 : row_tile;
  assign record[WG_COMPLETE] = discard_block || zero_block || row_tile_last ||
      ((N == 4) && row_tile[0]);
  assign record[WG_KX_FIRST+:WG_TAP_W] = pass_kx_first;
  assign record[WG_INPUT_ROW+:AW] = pass_input_row;
  assign record[WG_IY_FIRST+:WG_IY_W] = pass_iy_first;
  assign record[WG_ERROR_BASE+:AW] = error_row_base;
  assign record[WG_KY_FIRST+:WG_TAP_W] = pass_ky_first;
  assign record[WG_STREAM_LAST] = (state == S_EMIT) && final_pass && row_tile_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      setup_stage <= SETUP_PADS;
      discard_second <= 1'b0;
    end else begin
      case (state)
        S_IDLE: begin
          setup_stage <= SETUP_PADS;
          if (start) state <= S_SETUP;
        end
        S_SETUP: begin
          if (setup_stage != SETUP_LAST) setup_stage <= setup_stage + 2'd1;
          else if (port_idle) begin
            state <= field_accumulate ? S_DISCARD : S_START;
            discard_second <= 1'b0;
          end
        end
        S_DISCARD: begin
          if (emit_discard) begin
            discard_second <= 1'b1;
            if (discard_second) state <= S_START;
          end
        end
        S_START: begin
          state <= S_PASS;
        end
        S_PASS: begin
          if (walk_end) state <= S_EMIT;
        end
        S_ZERO: begin
          if (emit_zero) state <= final_pass ? S_IDLE : S_START;
        end
        default: begin
          if (emit && row_tile_last) state <= need_zero ? S_ZERO : final_pass ? S_IDLE : S_START;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      cout_tile <= 3'd0;
      cout_tile_last <= field_cout[6:4] - {2'd0, field_cout[3:0] == 4'd0};
      cout_rows_left <= field_cout;
      rows_left <= (field_cout > TILE_CHANNELS) ? TILE_CHANNELS : field_cout;
      row_tile <= 2'd0;
      slots_left <= tile_slots;
      tail_part <= 1'b0;
      grad_tile_base <= field_grad;
      grad_pass_base <= field_grad;
      error_tile_base <= field_error;
      error_row_base <= field_error;
      pass_kx_first <= 4'd0;
      pass_ky_first <= 4'd0;
      pass_input_row <= input_row_first;
      pass_iy_first <= iy_top;
    end

    // group walk from the pass start
    if (state == S_SETUP || pass_done) begin
      group_mask <= {SLOTS{1'b0}};
      group_tail <= 1'b0;
    end
    if (state == S_PASS) begin
      if (!walk_end) begin
        group_mask[group_slot[LOGN+1:0]] <= 1'b1;
        group_slot <= group_slot + {2'd0, field_kernel};
        if (group_ky == kernel_last) begin
          group_ky <= 4'd0;
          group_input_row <= group_input_row + cmd_channel_step;
          group_iy <= iy_top;
        end else begin
          group_ky <= group_ky + 4'd1;
          group_input_row <= group_input_row + row_step;
          group_iy <= group_iy + 8'sd1;
        end
      end else begin
        if (group_slot < SLOT_COUNT) group_mask[group_slot[LOGN+1:0]] <= 1'b1;
        group_tail <= (group_slot >= SLOT_COUNT) && (group_first < SLOT_COUNT);
        group_tail_offset <= group_slot[3:0] - SLOT_COUNT[3:0];
        next_kx_first <= pass_length[3:0] - group_first[3:0];
      end
    end else if (state == S_START) begin
      group_slot <= {3'd0, kernel_last} - {3'd0, pass_kx_first};
      group_ky <= pass_ky_first;
      group_input_row <= pass_input_row;
      group_iy <= pass_iy_first;
    end

    // row tiles, passes and output-channel tiles
    if (emit && !row_tile_last) begin
      row_tile <= row_tile + 2'd1;
      rows_left <= rows_left - N_ROWS;
      error_row_base <= error_row_base + (cmd_error_plane << LOGN);
    end
    if (pass_done) begin
      row_tile <= 2'd0;
      if (!last_pass) begin
        rows_left <= (cout_rows_left > TILE_CHANNELS) ? TILE_CHANNELS : cout_rows_left;
        error_row_base <= error_tile_base;
        slots_left <= slots_left - {8'd0, pass_length};
        grad_pass_base <= grad_pass_base + {{(AW - 8) {1'b0}}, pass_length, 1'b0};
        tail_part <= ragged;
        pass_kx_first <= next_kx_first;
        pass_ky_first <= group_ky;
        pass_input_row <= group_input_row;
        pass_iy_first <= group_iy;
      end else begin
        tail_part <= 1'b0;
        cout_tile <= cout_tile + 3'd1;
        cout_rows_left <= cout_rows_left - TILE_CHANNELS;
        rows_left <= (cout_rows_left > TWO_TILES) ? TILE_CHANNELS : cout_rows_left - TILE_CHANNELS;
        error_tile_base <= error_tile_base + (cmd_error_plane << TILE_CHANNELS_LOG);
        error_row_base <= error_tile_base + (cmd_error_plane << TILE_CHANNELS_LOG);
        slots_left <= tile_slots;
        grad_tile_base <= grad_tile_base + {tile_slots[AW-2:0], 1'b0};
        grad_pass_base <= grad_tile_base + {tile_slots[AW-2:0], 1'b0};
        pass_kx_first <= 4'd0;
        pass_ky_first <= 4'd0;
        pass_input_row <= input_row_first;
        pass_iy_first <= iy_top;
      end
    end
  end

  assign cmd_kernel = field_kernel;
  assign cmd_height = field_height;
  assign cmd_width = field_width;
  assign cmd_accumulate = field_accumulate;

  assign fetch_push = emit;
  assign preload_push = (emit || emit_zero) && field_accumulate;
  assign issue_push = emit || emit_discard || emit_zero;
  assign restart = (state == S_SETUP) && (setup_stage == SETUP_LAST) && port_idle;
  assign busy = (state != S_IDLE);

endmodule
