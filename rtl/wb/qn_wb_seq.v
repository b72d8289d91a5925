// Pairs drained array vectors with their swap-group descriptor. A group drains 4N vectors from
// (row N-1, phase 3) down to (row 0, phase 0), so we start at the address of the first one and
// step down by the phase stride, and by the row stride at every row change. The start address
// of the next descriptor is prepared in the background while the current group drains.
module qn_wb_seq #(
    parameter integer N = 16
) (
    clk,
    rst_n,
    en,
    arr_wb_valid,
    arr_wb_data,
    arr_wb_full,
    wb_arr_ready,
    dist_wb_desc_valid,
    wb_dist_desc_ready,
    dist_wb_desc_base,
    dist_wb_desc_row_stride,
    dist_wb_desc_phase_stride,
    dist_wb_desc_fp32,
    dist_wb_desc_words,
    dist_wb_desc_rows,
    dist_wb_desc_phases,
    dist_wb_desc_cols,
    dist_wb_desc_lane_tile,
    dist_wb_desc_complete,
    dist_wb_desc_combine,
    dist_wb_desc_transpose,
    dist_wb_desc_discard,
    dist_wb_desc_grad,
    dist_wb_desc_last,
    dist_wb_desc_tag,
    seq_valid_s0,
    seq_combine_s0,
    seq_transpose_s0,
    seq_group_end_s0,
    seq_phase_s0,
    seq_data_s0,
    seq_full_s0,
    seq_addr_s0,
    seq_write_s0,
    seq_fp32_s0,
    seq_two_words_s0,
    seq_lanes_s0,
    seq_lane_tile_s0,
    seq_complete_s0,
    seq_index_s0,
    seq_grad_s0,
    seq_end_s0,
    seq_tag_s0
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 32;
  localparam integer VECTOR_W = N * VALUE_W;
  localparam integer LANES = QN_WORD_W / 16;
  localparam integer MIN_ARRAY_DIM = 4;
  localparam integer ROW_W = $clog2(N);
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer LANE_COUNT_W = $clog2(LANES + 1);
  localparam integer PHASE_COUNT_W = $clog2(QN_PHASES + 1);
  localparam integer WORDS_W = 2;
  localparam integer LANE_TILE_W = $clog2(LANES / MIN_ARRAY_DIM);
  localparam integer IN_FIFO_DEPTH = 4;
  localparam integer DESC_FIFO_DEPTH = 2;
  localparam [31:0] ROW_LAST_U = N - 1;
  localparam [31:0] PHASE_LAST_U = QN_PHASES - 1;
  localparam [ROW_W-1:0] ROW_FIRST = ROW_LAST_U[ROW_W-1:0];
  localparam [PHASE_W-1:0] PHASE_FIRST = PHASE_LAST_U[PHASE_W-1:0];
  localparam [WORDS_W-1:0] WORDS_TWO = 2'd2;

  // descriptor packing
  localparam integer DESC_TAG = 0;
  localparam integer DESC_LAST = DESC_TAG + QN_TAG_W;
  localparam integer DESC_GRAD = DESC_LAST + 1;
  localparam integer DESC_DISCARD = DESC_GRAD + 1;
  localparam integer DESC_TRANSPOSE = DESC_DISCARD + 1;
  localparam integer DESC_COMBINE = DESC_TRANSPOSE + 1;
  localparam integer DESC_COMPLETE = DESC_COMBINE + 1;
  localparam integer DESC_LANE_TILE = DESC_COMPLETE + 1;
  localparam integer DESC_COLS = DESC_LANE_TILE + LANE_TILE_W;
  localparam integer DESC_PHASES = DESC_COLS + LANE_COUNT_W;
  localparam integer DESC_ROWS = DESC_PHASES + PHASE_COUNT_W;
  localparam integer DESC_WORDS = DESC_ROWS + LANE_COUNT_W;
  localparam integer DESC_FP32 = DESC_WORDS + WORDS_W;
  localparam integer DESC_PHASE_STRIDE = DESC_FP32 + 1;
  localparam integer DESC_ROW_STRIDE = DESC_PHASE_STRIDE + QN_SPAD_AW;
  localparam integer DESC_BASE = DESC_ROW_STRIDE + QN_SPAD_AW;
  localparam integer DESC_W = DESC_BASE + QN_SPAD_AW;

  // prepare states
  localparam integer PREPARE_W = 2;
  localparam [PREPARE_W-1:0] PREPARE_EMPTY = 2'd0;
  localparam [PREPARE_W-1:0] PREPARE_STRIDES = 2'd1;
  localparam [PREPARE_W-1:0] PREPARE_BASE = 2'd2;
  localparam [PREPARE_W-1:0] PREPARE_READY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire arr_wb_valid;
  input wire [VECTOR_W-1:0] arr_wb_data;
  input wire [N-1:0] arr_wb_full;
  output wire wb_arr_ready;
  input wire dist_wb_desc_valid;
  output wire wb_dist_desc_ready;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_base;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_row_stride;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_phase_stride;
  input wire dist_wb_desc_fp32;
  input wire [WORDS_W-1:0] dist_wb_desc_words;
  input wire [LANE_COUNT_W-1:0] dist_wb_desc_rows;
  input wire [PHASE_COUNT_W-1:0] dist_wb_desc_phases;
  input wire [LANE_COUNT_W-1:0] dist_wb_desc_cols;
  input wire [LANE_TILE_W-1:0] dist_wb_desc_lane_tile;
  input wire dist_wb_desc_complete;
  input wire dist_wb_desc_combine;
  input wire dist_wb_desc_transpose;
  input wire dist_wb_desc_discard;
  input wire dist_wb_desc_grad;
  input wire dist_wb_desc_last;
  input wire [QN_TAG_W-1:0] dist_wb_desc_tag;
  output reg seq_valid_s0;
  output reg seq_combine_s0;
  output reg seq_transpose_s0;
  output reg seq_group_end_s0;
  output reg [PHASE_W-1:0] seq_phase_s0;
  output reg [VECTOR_W-1:0] seq_data_s0;
  output reg [N-1:0] seq_full_s0;
  output reg [QN_SPAD_AW-1:0] seq_addr_s0;
  output reg seq_write_s0;
  output reg seq_fp32_s0;
  output reg seq_two_words_s0;
  output reg [LANE_COUNT_W-1:0] seq_lanes_s0;
  output reg [LANE_TILE_W-1:0] seq_lane_tile_s0;
  output reg seq_complete_s0;
  output reg [ROW_W+PHASE_W-1:0] seq_index_s0;
  output reg seq_grad_s0;
  output reg seq_end_s0;
  output reg [QN_TAG_W-1:0] seq_tag_s0;

  // drained vectors
  wire                vector_valid;
  wire                vector_take;
  wire [VECTOR_W-1:0] vector_data;
  wire [       N-1:0] vector_full;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill level is not needed
  qn_fifo #(
      .WIDTH(VECTOR_W + N),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_vector_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(arr_wb_valid),
      .push_ready(wb_arr_ready),
      .push_data ({arr_wb_full, arr_wb_data}),
      .pop_valid (vector_valid),
      .pop_ready (vector_take),
      .pop_data  ({vector_full, vector_data}),
      .count     ()
  );

  // descriptors
  wire              desc_valid;
  wire              desc_pop;
  wire [DESC_W-1:0] desc_head;

  qn_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_FIFO_DEPTH)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(dist_wb_desc_valid),
      .push_ready(wb_dist_desc_ready),
      .push_data({
        dist_wb_desc_base,
        dist_wb_desc_row_stride,
        dist_wb_desc_phase_stride,
        dist_wb_desc_fp32,
        dist_wb_desc_words,
        dist_wb_desc_rows,
        dist_wb_desc_phases,
        dist_wb_desc_cols,
        dist_wb_desc_lane_tile,
        dist_wb_desc_complete,
        dist_wb_desc_combine,
        dist_wb_desc_transpose,
        dist_wb_desc_discard,
        dist_wb_desc_grad,
        dist_wb_desc_last,
        dist_wb_desc_tag
      }),
      .pop_valid(desc_valid),
      .pop_ready(desc_pop),
      .pop_data(desc_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // next descriptor and its start address
  reg  [ PREPARE_W-1:0] prepare_state;
  reg  [    DESC_W-1:0] next_desc;
  reg  [QN_SPAD_AW-1:0] next_row_span;
  reg  [QN_SPAD_AW-1:0] next_phase_span;
  reg  [QN_SPAD_AW-1:0] next_start;
  wire                  next_take;

  wire [QN_SPAD_AW-1:0] next_base = next_desc[DESC_BASE+:QN_SPAD_AW];
  wire [QN_SPAD_AW-1:0] next_row_stride = next_desc[DESC_ROW_STRIDE+:QN_SPAD_AW];
  wire [QN_SPAD_AW-1:0] next_phase_stride = next_desc[DESC_PHASE_STRIDE+:QN_SPAD_AW];
  wire                  next_combine = next_desc[DESC_COMBINE];

  assign desc_pop = (prepare_state == PREPARE_EMPTY) && desc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prepare_state <= PREPARE_EMPTY;
    end else begin
      case (prepare_state)
        PREPARE_EMPTY:   if (desc_valid) prepare_state <= PREPARE_STRIDES;
        PREPARE_STRIDES: prepare_state <= PREPARE_BASE;
        PREPARE_BASE:    prepare_state <= PREPARE_READY;
        default:         if (next_take) prepare_state <= PREPARE_EMPTY;
      endcase
    end
  end

  // Combine groups write one word per row, so their start leaves out the phase term.
  always @(posedge clk) begin
    if (desc_pop) next_desc <= desc_head;
    if (prepare_state == PREPARE_STRIDES) begin
      next_row_span <= (next_row_stride << ROW_W) - next_row_stride;
      next_phase_span <=
          next_combine ? {QN_SPAD_AW{1'b0}} : (next_phase_stride << 1) + next_phase_stride;
    end
    if (prepare_state == PREPARE_BASE) next_start <= next_base + next_row_span + next_phase_span;
  end

  // current group
  reg                      current_valid;
  reg  [        ROW_W-1:0] current_row;
  reg  [      PHASE_W-1:0] current_phase;
  reg  [   QN_SPAD_AW-1:0] current_addr;
  reg  [   QN_SPAD_AW-1:0] current_row_addr;
  reg  [   QN_SPAD_AW-1:0] current_row_stride;
  reg  [   QN_SPAD_AW-1:0] current_phase_stride;
  reg                      current_fp32;
  reg                      current_two_words;
  reg  [ LANE_COUNT_W-1:0] current_rows;
  reg  [PHASE_COUNT_W-1:0] current_phases;
  reg  [ LANE_COUNT_W-1:0] current_cols;
  reg  [  LANE_TILE_W-1:0] current_lane_tile;
  reg                      current_complete;
  reg                      current_combine;
  reg                      current_transpose;
  reg                      current_discard;
  reg                      current_grad;
  reg                      current_last;
  reg  [     QN_TAG_W-1:0] current_tag;

  wire                     current_row_end = (current_phase == {PHASE_W{1'b0}});
  wire                     current_group_end = current_row_end && (current_row == {ROW_W{1'b0}});
  wire [   QN_SPAD_AW-1:0] next_row_addr = current_row_addr - current_row_stride;

  assign vector_take = en && current_valid && vector_valid;
  assign next_take = (prepare_state == PREPARE_READY) &&
      (!current_valid || (vector_take && current_group_end));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid <= 1'b0;
      current_row   <= {ROW_W{1'b0}};
      current_phase <= {PHASE_W{1'b0}};
    end else if (next_take) begin
      current_valid <= 1'b1;
      current_row   <= ROW_FIRST;
      current_phase <= PHASE_FIRST;
    end else if (vector_take) begin
      if (current_group_end) current_valid <= 1'b0;
      current_row   <= current_row_end ? current_row - 1'b1 : current_row;
      current_phase <= current_phase - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (next_take) begin
      current_addr         <= next_start;
      current_row_addr     <= next_start;
      current_row_stride   <= next_row_stride;
      current_phase_stride <= next_combine ? {QN_SPAD_AW{1'b0}} : next_phase_stride;
      current_fp32         <= next_desc[DESC_FP32];
      current_two_words    <= next_desc[DESC_WORDS+:WORDS_W] == WORDS_TWO;
      current_rows         <= next_desc[DESC_ROWS+:LANE_COUNT_W];
      current_phases       <= next_desc[DESC_PHASES+:PHASE_COUNT_W];
      current_cols         <= next_desc[DESC_COLS+:LANE_COUNT_W];
      current_lane_tile    <= next_desc[DESC_LANE_TILE+:LANE_TILE_W];
      current_complete     <= next_desc[DESC_COMPLETE];
      current_combine      <= next_combine;
      current_transpose    <= next_desc[DESC_TRANSPOSE];
      current_discard      <= next_desc[DESC_DISCARD];
      current_grad         <= next_desc[DESC_GRAD];
      current_last         <= next_desc[DESC_LAST];
      current_tag          <= next_desc[DESC_TAG+:QN_TAG_W];
    end else if (vector_take) begin
      if (current_row_end) begin
        current_addr     <= next_row_addr;
        current_row_addr <= next_row_addr;
      end else begin
        current_addr <= current_addr - current_phase_stride;
      end
    end
  end

  // group output stage
  wire phase_in = ({1'b0, current_phase} < current_phases);
  wire phase_last = ({1'b0, current_phase} + 1'b1 == current_phases);
  wire row_in = ({{(LANE_COUNT_W - ROW_W) {1'b0}}, current_row} < current_rows);
  wire col_in = ({{(LANE_COUNT_W - ROW_W) {1'b0}}, current_row} < current_cols);
  wire col_whole = !current_combine && !phase_last;
  wire line_in = current_transpose ? col_in || col_whole : row_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_valid_s0 <= 1'b0;
    else if (en) seq_valid_s0 <= vector_take;
  end

  // Phases past the count are left out of a combine as if empty. A transposed group writes one
  // word per column, so there the row counter selects the column and the rows limit the lanes.
  // Its column count holds only for the last phase, the phases before it write all N columns,
  // so a ragged weight-gradient pass fits one group. Discarded groups skip the tile store.
  always @(posedge clk) begin
    if (vector_take) begin
      seq_combine_s0 <= current_combine;
      seq_transpose_s0 <= current_transpose && !current_discard;
      seq_group_end_s0 <= current_group_end;
      seq_phase_s0 <= current_phase;
      seq_data_s0 <= vector_data;
      seq_full_s0 <= vector_full & {N{!current_combine || phase_in}};
      seq_addr_s0 <= current_addr;
      seq_write_s0 <= !current_discard && line_in && (current_combine || phase_in);
      seq_fp32_s0 <= current_fp32;
      seq_two_words_s0 <= current_fp32 && current_two_words;
      seq_lanes_s0 <= current_transpose ? current_rows : current_cols;
      seq_lane_tile_s0 <= current_lane_tile;
      seq_complete_s0 <= current_complete;
      seq_index_s0 <= {current_row, current_phase};
      seq_grad_s0 <= current_grad;
      seq_end_s0 <= current_last && current_group_end;
      seq_tag_s0 <= current_tag;
    end
  end

endmodule
