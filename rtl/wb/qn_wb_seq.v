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

  localparam integer ROW_W = $clog2(N);
  localparam integer PHASE_W = 2;
  localparam integer VEC_W = N * 32;
  localparam integer COLS_W = 5;
  localparam integer IN_FIFO_DEPTH = 4;
  localparam integer DESC_FIFO_DEPTH = 2;
  localparam [31:0] ROW_LAST_U = N - 1;
  localparam [31:0] PHASE_LAST_U = QN_PHASES - 1;
  localparam [ROW_W-1:0] ROW_FIRST = ROW_LAST_U[ROW_W-1:0];
  localparam [PHASE_W-1:0] PHASE_FIRST = PHASE_LAST_U[PHASE_W-1:0];
  localparam [1:0] WORDS_TWO = 2'd2;

  // descriptor packing
  localparam integer D_TAG = 0;
  localparam integer D_LAST = D_TAG + QN_TAG_W;
  localparam integer D_GRAD = D_LAST + 1;
  localparam integer D_DISCARD = D_GRAD + 1;
  localparam integer D_TRANSPOSE = D_DISCARD + 1;
  localparam integer D_COMBINE = D_TRANSPOSE + 1;
  localparam integer D_COMPLETE = D_COMBINE + 1;
  localparam integer D_LANE_TILE = D_COMPLETE + 1;
  localparam integer D_COLS = D_LANE_TILE + 2;
  localparam integer D_PHASES = D_COLS + COLS_W;
  localparam integer D_ROWS = D_PHASES + 3;
  localparam integer D_WORDS = D_ROWS + 5;
  localparam integer D_FP32 = D_WORDS + 2;
  localparam integer D_PSTRIDE = D_FP32 + 1;
  localparam integer D_RSTRIDE = D_PSTRIDE + QN_SPAD_AW;
  localparam integer D_BASE = D_RSTRIDE + QN_SPAD_AW;
  localparam integer DESC_W = D_BASE + QN_SPAD_AW;

  // prepare states
  localparam [1:0] PREP_EMPTY = 2'd0;
  localparam [1:0] PREP_STRIDES = 2'd1;
  localparam [1:0] PREP_BASE = 2'd2;
  localparam [1:0] PREP_READY = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire en;
  input wire arr_wb_valid;
  input wire [VEC_W-1:0] arr_wb_data;
  input wire [N-1:0] arr_wb_full;
  output wire wb_arr_ready;
  input wire dist_wb_desc_valid;
  output wire wb_dist_desc_ready;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_base;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_row_stride;
  input wire [QN_SPAD_AW-1:0] dist_wb_desc_phase_stride;
  input wire dist_wb_desc_fp32;
  input wire [1:0] dist_wb_desc_words;
  input wire [4:0] dist_wb_desc_rows;
  input wire [2:0] dist_wb_desc_phases;
  input wire [COLS_W-1:0] dist_wb_desc_cols;
  input wire [1:0] dist_wb_desc_lane_tile;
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
  output reg [VEC_W-1:0] seq_data_s0;
  output reg [N-1:0] seq_full_s0;
  output reg [QN_SPAD_AW-1:0] seq_addr_s0;
  output reg seq_write_s0;
  output reg seq_fp32_s0;
  output reg seq_two_words_s0;
  output reg [COLS_W-1:0] seq_lanes_s0;
  output reg [1:0] seq_lane_tile_s0;
  output reg seq_complete_s0;
  output reg [ROW_W+PHASE_W-1:0] seq_index_s0;
  output reg seq_grad_s0;
  output reg seq_end_s0;
  output reg [QN_TAG_W-1:0] seq_tag_s0;

  // drained vectors
  wire             vec_valid;
  wire             vec_take;
  wire [VEC_W-1:0] vec_data;
  wire [    N-1:0] vec_full;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill level is not needed
  qn_fifo #(
      .WIDTH(VEC_W + N),
      .DEPTH(IN_FIFO_DEPTH)
  ) u_vec_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(arr_wb_valid),
      .push_ready(wb_arr_ready),
      .push_data ({arr_wb_full, arr_wb_data}),
      .pop_valid (vec_valid),
      .pop_ready (vec_take),
      .pop_data  ({vec_full, vec_data}),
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
  reg  [           1:0] prep_state;
  reg  [    DESC_W-1:0] next_desc;
  reg  [QN_SPAD_AW-1:0] next_row_span;
  reg  [QN_SPAD_AW-1:0] next_phase_span;
  reg  [QN_SPAD_AW-1:0] next_start;
  wire                  next_take;

  wire [QN_SPAD_AW-1:0] next_base = next_desc[D_BASE+:QN_SPAD_AW];
  wire [QN_SPAD_AW-1:0] next_rstride = next_desc[D_RSTRIDE+:QN_SPAD_AW];
  wire [QN_SPAD_AW-1:0] next_pstride = next_desc[D_PSTRIDE+:QN_SPAD_AW];
  wire                  next_combine = next_desc[D_COMBINE];

  assign desc_pop = (prep_state == PREP_EMPTY) && desc_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_state <= PREP_EMPTY;
    end else begin
      case (prep_state)
        PREP_EMPTY:   if (desc_valid) prep_state <= PREP_STRIDES;
        PREP_STRIDES: prep_state <= PREP_BASE;
        PREP_BASE:    prep_state <= PREP_READY;
        default:      if (next_take) prep_state <= PREP_EMPTY;
      endcase
    end
  end

  // Combine groups write one word per row, so their start leaves out the phase term.
  always @(posedge clk) begin
    if (desc_pop) next_desc <= desc_head;
    if (prep_state == PREP_STRIDES) begin
      next_row_span   <= (next_rstride << ROW_W) - next_rstride;
      next_phase_span <= next_combine ? {QN_SPAD_AW{1'b0}} : (next_pstride << 1) + next_pstride;
    end
    if (prep_state == PREP_BASE) next_start <= next_base + next_row_span + next_phase_span;
  end

  // current group
  reg                   cur_valid;
  reg  [     ROW_W-1:0] cur_row;
  reg  [   PHASE_W-1:0] cur_phase;
  reg  [QN_SPAD_AW-1:0] cur_addr;
  reg  [QN_SPAD_AW-1:0] cur_row_addr;
  reg  [QN_SPAD_AW-1:0] cur_rstride;
  reg  [QN_SPAD_AW-1:0] cur_pstride;
  reg                   cur_fp32;
  reg                   cur_two_words;
  reg  [           4:0] cur_rows;
  reg  [           2:0] cur_phases;
  reg  [    COLS_W-1:0] cur_cols;
  reg  [           1:0] cur_lane_tile;
  reg                   cur_complete;
  reg                   cur_combine;
  reg                   cur_transpose;
  reg                   cur_discard;
  reg                   cur_grad;
  reg                   cur_last;
  reg  [  QN_TAG_W-1:0] cur_tag;

  wire                  cur_row_end = (cur_phase == {PHASE_W{1'b0}});
  wire                  cur_group_end = cur_row_end && (cur_row == {ROW_W{1'b0}});
  wire [QN_SPAD_AW-1:0] next_row_addr = cur_row_addr - cur_rstride;

  assign vec_take  = en && cur_valid && vec_valid;
  assign next_take = (prep_state == PREP_READY) && (!cur_valid || (vec_take && cur_group_end));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      cur_row   <= {ROW_W{1'b0}};
      cur_phase <= {PHASE_W{1'b0}};
    end else if (next_take) begin
      cur_valid <= 1'b1;
      cur_row   <= ROW_FIRST;
      cur_phase <= PHASE_FIRST;
    end else if (vec_take) begin
      if (cur_group_end) cur_valid <= 1'b0;
      cur_row   <= cur_row_end ? cur_row - 1'b1 : cur_row;
      cur_phase <= cur_phase - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (next_take) begin
      cur_addr      <= next_start;
      cur_row_addr  <= next_start;
      cur_rstride   <= next_rstride;
      cur_pstride   <= next_combine ? {QN_SPAD_AW{1'b0}} : next_pstride;
      cur_fp32      <= next_desc[D_FP32];
      cur_two_words <= next_desc[D_WORDS+:2] == WORDS_TWO;
      cur_rows      <= next_desc[D_ROWS+:5];
      cur_phases    <= next_desc[D_PHASES+:3];
      cur_cols      <= next_desc[D_COLS+:COLS_W];
      cur_lane_tile <= next_desc[D_LANE_TILE+:2];
      cur_complete  <= next_desc[D_COMPLETE];
      cur_combine   <= next_combine;
      cur_transpose <= next_desc[D_TRANSPOSE];
      cur_discard   <= next_desc[D_DISCARD];
      cur_grad      <= next_desc[D_GRAD];
      cur_last      <= next_desc[D_LAST];
      cur_tag       <= next_desc[D_TAG+:QN_TAG_W];
    end else if (vec_take) begin
      if (cur_row_end) begin
        cur_addr     <= next_row_addr;
        cur_row_addr <= next_row_addr;
      end else begin
        cur_addr <= cur_addr - cur_pstride;
      end
    end
  end

  // group output stage
  wire phase_in = ({1'b0, cur_phase} < cur_phases);
  wire row_in = ({{(5 - ROW_W) {1'b0}}, cur_row} < cur_rows);
  wire col_in = ({{(5 - ROW_W) {1'b0}}, cur_row} < cur_cols);
  wire line_in = cur_transpose ? col_in : row_in;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_valid_s0 <= 1'b0;
    else if (en) seq_valid_s0 <= vec_take;
  end

  // Phases past the count are left out of a combine as if empty. A transposed group writes one
  // word per column, so there the row counter selects the column and the rows limit the lanes.
  // Discarded groups skip the tile store.
  always @(posedge clk) begin
    if (vec_take) begin
      seq_combine_s0 <= cur_combine;
      seq_transpose_s0 <= cur_transpose && !cur_discard;
      seq_group_end_s0 <= cur_group_end;
      seq_phase_s0 <= cur_phase;
      seq_data_s0 <= vec_data;
      seq_full_s0 <= vec_full & {N{!cur_combine || phase_in}};
      seq_addr_s0 <= cur_addr;
      seq_write_s0 <= !cur_discard && line_in && (cur_combine || phase_in);
      seq_fp32_s0 <= cur_fp32;
      seq_two_words_s0 <= cur_fp32 && cur_two_words;
      seq_lanes_s0 <= cur_transpose ? cur_rows : cur_cols;
      seq_lane_tile_s0 <= cur_lane_tile;
      seq_complete_s0 <= cur_complete;
      seq_index_s0 <= {cur_row, cur_phase};
      seq_grad_s0 <= cur_grad;
      seq_end_s0 <= cur_last && cur_group_end;
      seq_tag_s0 <= cur_tag;
    end
  end

endmodule
