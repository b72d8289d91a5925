// DMA command intake and memory-range interlock
//
// Commands pass in order through a short pipeline that works out the memory hull of each one,
// from MEM to the last 32-byte unit it touches. A load then waits while its hull meets the hull of
// an unfinished older store, and a store while it meets an unfinished older load. Hulls of commands
// handed to the engines are kept in one table per direction until their completion.
module qn_dma_hazard (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         cmd_dma_valid,
    output reg          dma_cmd_ready,
    input  wire [127:0] cmd_dma_cmd,
    input  wire [  2:0] cmd_dma_tag,
    output wire         ld_valid,
    input  wire         ld_ready,
    output wire         st_valid,
    input  wire         st_ready,
    output wire [127:0] hazard_cmd,
    output wire [  2:0] hazard_tag,
    input  wire         ld_done,
    input  wire         st_done,
    output wire         hazard_busy
);

  // shared headers carry more constants than one module uses
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 8;
  localparam integer ENTRY_W = 3;
  localparam integer UNIT_W = QN_F_DMA_MEM_W;
  localparam integer HULL_W = UNIT_W + 1;
  localparam integer SPAN_W = 24;
  localparam integer EXT_W = QN_F_DMA_LEN2_W + QN_F_DMA_MSTR2_W;
  localparam integer WORD_EXT_W = QN_F_DMA_LEN0_W + 1;

  // intake stage
  reg intake_valid;
  reg [QN_CMD_W-1:0] intake_cmd;
  reg [QN_TAG_W-1:0] intake_tag;

  // extent stage
  reg extent_valid;
  reg [QN_CMD_W-1:0] extent_cmd;
  reg [QN_TAG_W-1:0] extent_tag;
  reg [EXT_W-1:0] plane_extent;
  reg [EXT_W-1:0] row_extent;
  reg [WORD_EXT_W-1:0] word_extent;

  // span stage
  reg span_valid;
  reg [QN_CMD_W-1:0] span_cmd;
  reg [QN_TAG_W-1:0] span_tag;
  reg [SPAN_W-1:0] span_units;

  // candidate stage
  reg candidate_valid;
  reg [QN_CMD_W-1:0] candidate_cmd;
  reg [QN_TAG_W-1:0] candidate_tag;
  reg candidate_store;
  reg [UNIT_W-1:0] candidate_low;
  reg [HULL_W-1:0] candidate_high;
  reg candidate_checked;
  reg [ENTRIES-1:0] candidate_hit;

  // hull tables
  reg [ENTRIES-1:0] ld_live;
  reg [UNIT_W-1:0] ld_low[0:ENTRIES-1];
  reg [HULL_W-1:0] ld_high[0:ENTRIES-1];
  reg [ENTRY_W-1:0] ld_head;
  reg [ENTRY_W-1:0] ld_tail;
  reg [ENTRIES-1:0] st_live;
  reg [UNIT_W-1:0] st_low[0:ENTRIES-1];
  reg [HULL_W-1:0] st_high[0:ENTRIES-1];
  reg [ENTRY_W-1:0] st_head;
  reg [ENTRY_W-1:0] st_tail;

  // dispatch
  wire [ENTRIES-1:0] other_live = candidate_store ? ld_live : st_live;
  wire clear = candidate_checked && ((candidate_hit & other_live) == {ENTRIES{1'b0}});
  wire room = candidate_store ? !st_live[st_tail] : !ld_live[ld_tail];

  assign ld_valid   = candidate_valid && !candidate_store && clear && room;
  assign st_valid   = candidate_valid && candidate_store && clear && room;
  assign hazard_cmd = candidate_cmd;
  assign hazard_tag = candidate_tag;

  wire ld_fire = ld_valid && ld_ready;
  wire st_fire = st_valid && st_ready;
  wire candidate_move = ld_fire || st_fire;
  wire span_move = span_valid && (!candidate_valid || candidate_move);
  wire extent_move = extent_valid && (!span_valid || span_move);
  wire intake_move = intake_valid && (!extent_valid || extent_move);
  wire take = cmd_dma_valid && dma_cmd_ready;

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_valid      <= 1'b0;
      extent_valid      <= 1'b0;
      span_valid        <= 1'b0;
      candidate_valid   <= 1'b0;
      candidate_checked <= 1'b0;
      dma_cmd_ready     <= 1'b0;
    end else begin
      intake_valid      <= take || (intake_valid && !intake_move);
      extent_valid      <= intake_move || (extent_valid && !extent_move);
      span_valid        <= extent_move || (span_valid && !span_move);
      candidate_valid   <= span_move || (candidate_valid && !candidate_move);
      candidate_checked <= !span_move && candidate_valid && !candidate_move;
      dma_cmd_ready     <= !take && !(intake_valid && !intake_move);
    end
  end

  // intake
  always @(posedge clk) begin
    if (take) begin
      intake_cmd <= cmd_dma_cmd;
      intake_tag <= cmd_dma_tag;
    end
  end

  // extents
  wire [QN_F_OP_W-1:0] intake_op = intake_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire intake_cvt = (intake_op == QN_OP_LOAD_CVT) || (intake_op == QN_OP_STORE_CVT);
  wire [QN_F_DMA_LEN0_W-1:0] intake_last_word = intake_cmd[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W];
  wire [QN_F_DMA_LEN1_W-1:0] intake_last_row = intake_cmd[QN_F_DMA_LEN1_LSB+:QN_F_DMA_LEN1_W];
  wire [QN_F_DMA_LEN2_W-1:0] intake_last_plane = intake_cmd[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [QN_F_DMA_MSTR1_W-1:0] intake_row_stride = intake_cmd[QN_F_DMA_MSTR1_LSB+:QN_F_DMA_MSTR1_W];
  wire [QN_F_DMA_MSTR2_W-1:0] intake_plane_stride =
      intake_cmd[QN_F_DMA_MSTR2_LSB+:QN_F_DMA_MSTR2_W];

  always @(posedge clk) begin
    if (intake_move) begin
      extent_cmd   <= intake_cmd;
      extent_tag   <= intake_tag;
      plane_extent <= intake_last_plane * intake_plane_stride;
      row_extent   <= intake_last_row * intake_row_stride;
      word_extent  <= intake_cvt ? {intake_last_word, 1'b1} : {1'b0, intake_last_word};
    end
  end

  always @(posedge clk) begin
    if (extent_move) begin
      span_cmd <= extent_cmd;
      span_tag <= extent_tag;
      span_units <= {{(SPAN_W - EXT_W) {1'b0}}, plane_extent} +
          {{(SPAN_W - EXT_W) {1'b0}}, row_extent} +
          {{(SPAN_W - WORD_EXT_W) {1'b0}}, word_extent};
    end
  end

  wire [QN_F_OP_W-1:0] span_op = span_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire [UNIT_W-1:0] span_mem = span_cmd[QN_F_DMA_MEM_LSB+:UNIT_W];

  always @(posedge clk) begin
    if (span_move) begin
      candidate_cmd   <= span_cmd;
      candidate_tag   <= span_tag;
      candidate_store <= (span_op == QN_OP_STORE) || (span_op == QN_OP_STORE_CVT);
      candidate_low   <= span_mem;
      candidate_high  <= {1'b0, span_mem} + {{(HULL_W - SPAN_W) {1'b0}}, span_units};
    end
  end

  // We recompute the hit vector every cycle while the candidate waits. Only a dispatch adds table
  // entries, so none can appear unseen, and completions take effect through the live mask.
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (candidate_store)
        candidate_hit[i] <= ({1'b0, candidate_low} <= ld_high[i]) &&
            ({1'b0, ld_low[i]} <= candidate_high);
      else
        candidate_hit[i] <= ({1'b0, candidate_low} <= st_high[i]) &&
            ({1'b0, st_low[i]} <= candidate_high);
    end
  end

  // tables
  always @(posedge clk) begin
    if (ld_fire) begin
      ld_low[ld_tail]  <= candidate_low;
      ld_high[ld_tail] <= candidate_high;
    end
    if (st_fire) begin
      st_low[st_tail]  <= candidate_low;
      st_high[st_tail] <= candidate_high;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_live <= {ENTRIES{1'b0}};
      ld_head <= {ENTRY_W{1'b0}};
      ld_tail <= {ENTRY_W{1'b0}};
      st_live <= {ENTRIES{1'b0}};
      st_head <= {ENTRY_W{1'b0}};
      st_tail <= {ENTRY_W{1'b0}};
    end else begin
      if (ld_done) begin
        ld_live[ld_head] <= 1'b0;
        ld_head          <= ld_head + 1'b1;
      end
      if (ld_fire) begin
        ld_live[ld_tail] <= 1'b1;
        ld_tail          <= ld_tail + 1'b1;
      end
      if (st_done) begin
        st_live[st_head] <= 1'b0;
        st_head          <= st_head + 1'b1;
      end
      if (st_fire) begin
        st_live[st_tail] <= 1'b1;
        st_tail          <= st_tail + 1'b1;
      end
    end
  end

  assign hazard_busy = intake_valid || extent_valid || span_valid || candidate_valid;

endmodule
