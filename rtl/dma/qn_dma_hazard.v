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
    output wire [127:0] hz_cmd,
    output wire [  2:0] hz_tag,
    input  wire         ld_done,
    input  wire         st_done,
    output wire         hz_busy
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

  // intake stage
  reg                 a_valid;
  reg  [QN_CMD_W-1:0] a_cmd;
  reg  [         2:0] a_tag;

  // extent stage
  reg                 b_valid;
  reg  [QN_CMD_W-1:0] b_cmd;
  reg  [         2:0] b_tag;
  reg  [   EXT_W-1:0] b_plane_ext;
  reg  [   EXT_W-1:0] b_row_ext;
  reg  [         6:0] b_word_ext;

  // span stage
  reg                 c_valid;
  reg  [QN_CMD_W-1:0] c_cmd;
  reg  [         2:0] c_tag;
  reg  [  SPAN_W-1:0] c_span;

  // candidate stage
  reg                 d_valid;
  reg  [QN_CMD_W-1:0] d_cmd;
  reg  [         2:0] d_tag;
  reg                 d_store;
  reg  [  UNIT_W-1:0] d_low;
  reg  [  HULL_W-1:0] d_high;
  reg                 d_checked;
  reg  [ ENTRIES-1:0] d_hit;

  // hull tables
  reg  [ ENTRIES-1:0] ld_live;
  reg  [  UNIT_W-1:0] ld_low                                                         [0:ENTRIES-1];
  reg  [  HULL_W-1:0] ld_high                                                        [0:ENTRIES-1];
  reg  [ ENTRY_W-1:0] ld_head;
  reg  [ ENTRY_W-1:0] ld_tail;
  reg  [ ENTRIES-1:0] st_live;
  reg  [  UNIT_W-1:0] st_low                                                         [0:ENTRIES-1];
  reg  [  HULL_W-1:0] st_high                                                        [0:ENTRIES-1];
  reg  [ ENTRY_W-1:0] st_head;
  reg  [ ENTRY_W-1:0] st_tail;

  // dispatch
  wire [ ENTRIES-1:0] other_live = d_store ? ld_live : st_live;
  wire                clear = d_checked && ((d_hit & other_live) == {ENTRIES{1'b0}});
  wire                room = d_store ? !st_live[st_tail] : !ld_live[ld_tail];

  assign ld_valid = d_valid && !d_store && clear && room;
  assign st_valid = d_valid && d_store && clear && room;
  assign hz_cmd   = d_cmd;
  assign hz_tag   = d_tag;

  wire ld_fire = ld_valid && ld_ready;
  wire st_fire = st_valid && st_ready;
  wire d_move = ld_fire || st_fire;
  wire c_move = c_valid && (!d_valid || d_move);
  wire b_move = b_valid && (!c_valid || c_move);
  wire a_move = a_valid && (!b_valid || b_move);
  wire take = cmd_dma_valid && dma_cmd_ready;

  // stage valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid       <= 1'b0;
      b_valid       <= 1'b0;
      c_valid       <= 1'b0;
      d_valid       <= 1'b0;
      d_checked     <= 1'b0;
      dma_cmd_ready <= 1'b0;
    end else begin
      a_valid       <= take || (a_valid && !a_move);
      b_valid       <= a_move || (b_valid && !b_move);
      c_valid       <= b_move || (c_valid && !c_move);
      d_valid       <= c_move || (d_valid && !d_move);
      d_checked     <= !c_move && d_valid && !d_move;
      dma_cmd_ready <= !take && !(a_valid && !a_move);
    end
  end

  // intake
  always @(posedge clk) begin
    if (take) begin
      a_cmd <= cmd_dma_cmd;
      a_tag <= cmd_dma_tag;
    end
  end

  // extents
  wire [7:0] a_op = a_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire a_cvt = (a_op == QN_OP_LOAD_CVT) || (a_op == QN_OP_STORE_CVT);
  wire [QN_F_DMA_LEN0_W-1:0] a_len0 = a_cmd[QN_F_DMA_LEN0_LSB+:QN_F_DMA_LEN0_W];
  wire [QN_F_DMA_LEN1_W-1:0] a_len1 = a_cmd[QN_F_DMA_LEN1_LSB+:QN_F_DMA_LEN1_W];
  wire [QN_F_DMA_LEN2_W-1:0] a_len2 = a_cmd[QN_F_DMA_LEN2_LSB+:QN_F_DMA_LEN2_W];
  wire [QN_F_DMA_MSTR1_W-1:0] a_mstr1 = a_cmd[QN_F_DMA_MSTR1_LSB+:QN_F_DMA_MSTR1_W];
  wire [QN_F_DMA_MSTR2_W-1:0] a_mstr2 = a_cmd[QN_F_DMA_MSTR2_LSB+:QN_F_DMA_MSTR2_W];

  always @(posedge clk) begin
    if (a_move) begin
      b_cmd       <= a_cmd;
      b_tag       <= a_tag;
      b_plane_ext <= a_len2 * a_mstr2;
      b_row_ext   <= a_len1 * a_mstr1;
      b_word_ext  <= a_cvt ? {a_len0, 1'b1} : {1'b0, a_len0};
    end
  end

  always @(posedge clk) begin
    if (b_move) begin
      c_cmd <= b_cmd;
      c_tag <= b_tag;
      c_span <= {{(SPAN_W - EXT_W) {1'b0}}, b_plane_ext} + {{(SPAN_W - EXT_W) {1'b0}}, b_row_ext}
                + {{(SPAN_W - 7) {1'b0}}, b_word_ext};
    end
  end

  wire [7:0] c_op = c_cmd[QN_F_OP_LSB+:QN_F_OP_W];
  wire [UNIT_W-1:0] c_mem = c_cmd[QN_F_DMA_MEM_LSB+:UNIT_W];

  always @(posedge clk) begin
    if (c_move) begin
      d_cmd   <= c_cmd;
      d_tag   <= c_tag;
      d_store <= (c_op == QN_OP_STORE) || (c_op == QN_OP_STORE_CVT);
      d_low   <= c_mem;
      d_high  <= {1'b0, c_mem} + {{(HULL_W - SPAN_W) {1'b0}}, c_span};
    end
  end

  // We recompute the hit vector every cycle while the candidate waits. Only a dispatch adds table
  // entries, so none can appear unseen, and completions take effect through the live mask.
  integer i;
  always @(posedge clk) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if (d_store) d_hit[i] <= ({1'b0, d_low} <= ld_high[i]) && ({1'b0, ld_low[i]} <= d_high);
      else d_hit[i] <= ({1'b0, d_low} <= st_high[i]) && ({1'b0, st_low[i]} <= d_high);
    end
  end

  // tables
  always @(posedge clk) begin
    if (ld_fire) begin
      ld_low[ld_tail]  <= d_low;
      ld_high[ld_tail] <= d_high;
    end
    if (st_fire) begin
      st_low[st_tail]  <= d_low;
      st_high[st_tail] <= d_high;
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

  assign hz_busy = a_valid || b_valid || c_valid || d_valid;

endmodule
