// Burst generator for strided DMA transfers
//
// We walk one DMA command at a time through its planes and rows and cut every memory row into
// INCR bursts of at most eight beats that stop at each 4 KiB boundary. Row and plane bases are
// advanced by adding the strides, so no multiply is needed. One burst leaves per cycle on a
// valid/ready register, tagged with the command's entry index and the scratchpad address of its
// first word.
module qn_dma_agen (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start_valid,
    output wire         start_ready,
    // FMT and the reserved bits play no part in addressing
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] start_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  2:0] start_index,
    input  wire         abort,
    output wire         active,
    output wire [  2:0] active_index,
    output reg          burst_valid,
    input  wire         burst_ready,
    output reg  [ 34:0] burst_addr,
    output reg  [  3:0] burst_beats,
    output reg  [  3:0] burst_words,
    output reg  [ 12:0] burst_spad,
    output reg          burst_last
);

  // shared headers carry more constants than one module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer UNIT_W = QN_F_DMA_MEM_W;
  localparam integer EDGE_BIT = 7;
  localparam integer ROW_W = 8;
  localparam integer BEAT_W = 4;
  localparam integer ENTRY_W = 3;
  localparam integer CAP_BIT = 3;
  localparam [BEAT_W-1:0] MAX_BEATS = QN_AXI_MAX_BEATS[BEAT_W-1:0];

  // command fields
  wire [7:0] start_op = start_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire start_cvt = (start_op == QN_OP_LOAD_CVT) || (start_op == QN_OP_STORE_CVT);
  wire [UNIT_W-1:0] start_mem = start_cmd[QN_F_DMA_MEM_LSB+:UNIT_W];
  wire [QN_SPAD_AW-1:0] start_spad = start_cmd[QN_F_DMA_SPAD_LSB+:QN_SPAD_AW];
  wire [QN_F_DMA_LEN0_W-1:0] start_last_word = start_cmd[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W];

  reg busy;
  reg [ENTRY_W-1:0] index;
  reg cvt;
  reg [QN_F_DMA_LEN0_W-1:0] last_word;
  reg [QN_F_DMA_LEN1_W-1:0] last_row;
  reg [QN_F_DMA_LEN2_W-1:0] last_plane;
  reg [QN_F_DMA_MSTR1_W-1:0] mem_row_stride;
  reg [QN_F_DMA_MSTR2_W-1:0] mem_plane_stride;
  reg [QN_F_DMA_SSTR1_W-1:0] spad_row_stride;
  reg [QN_F_DMA_SSTR2_W-1:0] spad_plane_stride;

  // walk state
  reg [UNIT_W-1:0] plane_mem;
  reg [UNIT_W-1:0] row_mem;
  reg [UNIT_W-1:0] addr;
  reg [QN_SPAD_AW-1:0] plane_spad;
  reg [QN_SPAD_AW-1:0] row_spad;
  reg [QN_SPAD_AW-1:0] spad;
  reg [ROW_W-1:0] row_left;
  reg [QN_F_DMA_LEN1_W-1:0] row_count;
  reg [QN_F_DMA_LEN2_W-1:0] plane_count;

  assign start_ready  = !busy && !burst_valid;
  assign active       = busy || burst_valid;
  assign active_index = index;

  wire start_fire = start_valid && start_ready;
  wire step = busy && !abort && (!burst_valid || burst_ready);

  // beats in a full row
  wire [ROW_W-1:0] words_per_row = {{(ROW_W - QN_F_DMA_LEN0_W) {1'b0}}, last_word} + 1'b1;
  wire [ROW_W-1:0] beats_per_row = cvt ? {words_per_row[ROW_W-2:0], 1'b0} : words_per_row;
  wire [ROW_W-1:0] start_words = {{(ROW_W - QN_F_DMA_LEN0_W) {1'b0}}, start_last_word} + 1'b1;
  wire [ROW_W-1:0] start_beats = start_cvt ? {start_words[ROW_W-2:0], 1'b0} : start_words;

  // burst cut at row end, 4 KiB edge or eight beats
  wire [ROW_W-1:0] to_edge = {1'b1, {EDGE_BIT{1'b0}}} - {1'b0, addr[EDGE_BIT-1:0]};
  wire [BEAT_W-1:0] row_cap = (row_left[ROW_W-1:CAP_BIT] == 0) ? row_left[BEAT_W-1:0] : MAX_BEATS;
  wire [BEAT_W-1:0] edge_cap = (to_edge[ROW_W-1:CAP_BIT] == 0) ? to_edge[BEAT_W-1:0] : MAX_BEATS;
  wire [BEAT_W-1:0] beats = (row_cap < edge_cap) ? row_cap : edge_cap;
  wire [BEAT_W-1:0] words = cvt ? {1'b0, beats[BEAT_W-1:1]} : beats;
  wire row_done = (row_left == {{(ROW_W - BEAT_W) {1'b0}}, beats});
  wire plane_done = (row_count == last_row);
  wire last = row_done && plane_done && (plane_count == last_plane);

  // Only the low seven bits carry inside a burst, because bursts stop at 4 KiB edges. We add
  // there and select a precomputed upper increment to keep the adder short.
  wire [EDGE_BIT:0] low_sum = {1'b0, addr[EDGE_BIT-1:0]} +
      {{(EDGE_BIT + 1 - BEAT_W) {1'b0}}, beats};
  wire [UNIT_W-EDGE_BIT-1:0] high_inc = addr[UNIT_W-1:EDGE_BIT] + 1'b1;
  wire [UNIT_W-1:0] addr_next = {
    low_sum[EDGE_BIT] ? high_inc : addr[UNIT_W-1:EDGE_BIT], low_sum[EDGE_BIT-1:0]
  };

  // next row and plane bases
  wire [UNIT_W-1:0] next_row_mem = row_mem + {{(UNIT_W - QN_F_DMA_MSTR1_W) {1'b0}}, mem_row_stride};
  wire [UNIT_W-1:0] next_plane_mem =
      plane_mem + {{(UNIT_W - QN_F_DMA_MSTR2_W) {1'b0}}, mem_plane_stride};
  wire [QN_SPAD_AW-1:0] next_row_spad =
      row_spad + {{(QN_SPAD_AW - QN_F_DMA_SSTR1_W) {1'b0}}, spad_row_stride};
  wire [QN_SPAD_AW-1:0] next_plane_spad =
      plane_spad + {{(QN_SPAD_AW - QN_F_DMA_SSTR2_W) {1'b0}}, spad_plane_stride};

  // command registers
  always @(posedge clk) begin
    if (start_fire) begin
      index             <= start_index;
      cvt               <= start_cvt;
      last_word         <= start_last_word;
      last_row          <= start_cmd[QN_F_DMA_LEN1_LSB+:QN_F_DMA_LEN1_W];
      last_plane        <= start_cmd[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
      mem_row_stride    <= start_cmd[QN_F_DMA_MSTR1_LSB+:QN_F_DMA_MSTR1_W];
      mem_plane_stride  <= start_cmd[QN_F_DMA_MSTR2_LSB+:QN_F_DMA_MSTR2_W];
      spad_row_stride   <= start_cmd[QN_F_DMA_SSTR1_LSB+:QN_F_DMA_SSTR1_W];
      spad_plane_stride <= start_cmd[QN_F_DMA_SSTR2_LSB+:QN_F_DMA_SSTR2_W];
    end
  end

  // walk
  always @(posedge clk) begin
    if (start_fire) begin
      plane_mem   <= start_mem;
      row_mem     <= start_mem;
      addr        <= start_mem;
      plane_spad  <= start_spad;
      row_spad    <= start_spad;
      spad        <= start_spad;
      row_left    <= start_beats;
      row_count   <= {QN_F_DMA_LEN1_W{1'b0}};
      plane_count <= {QN_F_DMA_LEN2_W{1'b0}};
    end else if (step) begin
      if (!row_done) begin
        addr     <= addr_next;
        spad     <= spad + {{(QN_SPAD_AW - BEAT_W) {1'b0}}, words};
        row_left <= row_left - {{(ROW_W - BEAT_W) {1'b0}}, beats};
      end else if (!plane_done) begin
        row_mem   <= next_row_mem;
        addr      <= next_row_mem;
        row_spad  <= next_row_spad;
        spad      <= next_row_spad;
        row_left  <= beats_per_row;
        row_count <= row_count + 1'b1;
      end else begin
        plane_mem   <= next_plane_mem;
        row_mem     <= next_plane_mem;
        addr        <= next_plane_mem;
        plane_spad  <= next_plane_spad;
        row_spad    <= next_plane_spad;
        spad        <= next_plane_spad;
        row_left    <= beats_per_row;
        row_count   <= {QN_F_DMA_LEN1_W{1'b0}};
        plane_count <= plane_count + 1'b1;
      end
    end
  end

  // burst register
  always @(posedge clk) begin
    if (step) begin
      burst_addr  <= addr;
      burst_beats <= beats;
      burst_words <= words;
      burst_spad  <= spad;
      burst_last  <= last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      burst_valid <= 1'b0;
    end else if (abort) begin
      busy        <= 1'b0;
      burst_valid <= 1'b0;
    end else begin
      if (start_fire) busy <= 1'b1;
      else if (step && last) busy <= 1'b0;

      if (step) burst_valid <= 1'b1;
      else if (burst_ready) burst_valid <= 1'b0;
    end
  end

endmodule
