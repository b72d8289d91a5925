// Row window buffers and the two scratchpad read ports of the distributor.
// Every group record gets one staging buffer, which holds the input rows of its four phases already
// aligned to the first column of the block. The group's row words and forward kernel words are
// requested over both read ports, kernel words only on port 0 so that they return in order. The
// kernel transposer can borrow either port and has priority over the group reads.
module qn_dist_rows #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer RET_TAG_W = 13
) (
    input wire clk,
    input wire rst_n,

    // group records
    input  wire          grp_valid,
    output wire          grp_ready,
    input  wire [AW-1:0] grp_row_addr,
    input  wire [AW-1:0] grp_kern_addr,
    input  wire [  15:0] grp_need,
    input  wire [   2:0] grp_last_word,
    input  wire [   3:0] grp_shift,
    input  wire [   4:0] grp_kern_words,
    input  wire [   2:0] cst_row_words,
    input  wire [  15:0] cst_last_mask,

    // kernel words
    input  wire              kern_avail,
    output wire              kern_take,
    output reg               kern_push,
    output wire [WORD_W-1:0] kern_data,

    // preload reads, port 0 only
    input  wire          pre_req,
    input  wire [AW-1:0] pre_addr,
    output wire          pre_take,
    output reg           pre_ret_valid,

    // transposer reads
    input  wire [         1:0] tr_req,
    input  wire [    2*AW-1:0] tr_addr,
    input  wire [         7:0] tr_row,
    output wire [         1:0] tr_take,
    output reg  [         1:0] tr_ret_valid,
    output wire [         7:0] tr_ret_row,
    output wire [2*WORD_W-1:0] ret_data,

    // scratchpad
    output reg  [         1:0] dist_spad_rd_req,
    output reg  [    2*AW-1:0] dist_spad_rd_addr,
    input  wire [         1:0] spad_dist_rd_gnt,
    input  wire [         1:0] spad_dist_rd_valid,
    input  wire [2*WORD_W-1:0] spad_dist_rd_data,

    // read tags, carried through the read latency by qn_dist_read
    output reg  [2*RET_TAG_W-1:0] rd_tag,
    input  wire [2*RET_TAG_W-1:0] rd_ret_tag,

    // issue side
    input  wire                 stg_release,
    input  wire [          1:0] stg_phase,
    output wire                 stg_complete,
    output wire [(N+16)*16-1:0] stg_win_data,
    output wire [     N+16-1:0] stg_win_valid,

    output wire idle
);

  `include "qn_params.vh"
  `include "qn_dist_conv_rec.vh"

  localparam integer LANES = 16;
  localparam integer WINDOW_LANES = N + LANES;
  localparam integer ENTRIES = CONV_STAGES * QN_PHASES;
  localparam integer USED_W = $clog2(CONV_STAGES + 1);
  localparam [CONV_BUF_W-1:0] BUF_LAST = CONV_STAGES[CONV_BUF_W-1:0] - 1'b1;
  localparam [USED_W-1:0] STAGES_U = CONV_STAGES[USED_W-1:0];

  // staging ring
  reg [CONV_BUF_W-1:0] write_buffer;
  reg [CONV_BUF_W-1:0] read_buffer;
  reg [USED_W-1:0] buffers_used;
  reg [3:0] buf_need[0:CONV_STAGES-1];
  reg [3:0] buf_got[0:CONV_STAGES-1];
  reg [3:0] buf_shift[0:CONV_STAGES-1];

  // group being fetched
  reg cur_valid;
  reg [CONV_BUF_W-1:0] cur_buf;
  reg [AW-1:0] cur_row_addr;
  reg [AW-1:0] cur_kern_addr;
  reg [4:0] cur_kern_left;
  reg [15:0] cur_pending;
  reg [2:0] cur_last_word;

  // port registers
  reg [CONV_TAG_W-1:0] ret_tag[0:1];
  reg [WORD_W-1:0] ret_word[0:1];
  reg [1:0] ret_vld;

  wire [1:0] port_free = ~dist_spad_rd_req | spad_dist_rd_gnt;

  // need count of a new group
  reg [3:0] need_count;
  integer n;
  always @* begin
    need_count = 4'd0;
    for (n = 0; n < 16; n = n + 1) need_count = need_count + {3'd0, grp_need[n]};
  end

  assign grp_ready = !cur_valid && (buffers_used != STAGES_U);
  wire grp_take = grp_valid && grp_ready;

  // row picks, lowest for port 1 and highest for port 0
  reg [3:0] pick_lo;
  reg [3:0] pick_hi;
  integer m;
  always @* begin
    pick_lo = 4'd0;
    pick_hi = 4'd0;
    for (m = 15; m >= 0; m = m - 1) if (cur_pending[m]) pick_lo = m[3:0];
    for (m = 0; m < 16; m = m + 1) if (cur_pending[m]) pick_hi = m[3:0];
  end

  wire any_row = cur_valid && (cur_pending != 16'd0);
  wire port1_row = port_free[1] && !tr_req[1] && any_row;
  wire port0_kernel = port_free[0] && !tr_req[0] && !pre_req && cur_valid &&
      (cur_kern_left != 5'd0) && kern_avail;
  wire       port0_row = port_free[0] && !tr_req[0] && !pre_req && !port0_kernel && any_row &&
      !(port1_row && pick_lo == pick_hi);

  assign tr_take   = port_free & tr_req;
  assign kern_take = port0_kernel;
  assign pre_take  = port_free[0] && !tr_req[0] && pre_req;

  // row word address, phase times row pitch plus word
  function [AW-1:0] row_word_addr;
    input [AW-1:0] base;
    input [2:0] rin;
    input [3:0] pick;
    reg [4:0] offset;
    begin
      case (pick[3:2])
        2'd0: offset = 5'd0;
        2'd1: offset = {2'b00, rin};
        2'd2: offset = {1'b0, rin, 1'b0};
        default: offset = {2'b00, rin} + {1'b0, rin, 1'b0};
      endcase
      row_word_addr = base + {{(AW - 5) {1'b0}}, offset} + {{(AW - 2) {1'b0}}, pick[1:0]};
    end
  endfunction

  function [CONV_TAG_W-1:0] row_tag;
    input [CONV_BUF_W-1:0] buffer;
    input [3:0] pick;
    input [2:0] last_word;
    begin
      row_tag = {CONV_TAG_W{1'b0}};
      row_tag[CONV_KIND+:CONV_KIND_W] = CONV_KIND_ROW;
      row_tag[CONV_BUF+:CONV_BUF_W] = buffer;
      row_tag[CONV_PHASE+:2] = pick[3:2];
      row_tag[CONV_WORD+:2] = pick[1:0];
      row_tag[CONV_LAST_WORD] = last_word[pick[1:0]];
    end
  endfunction

  function [CONV_TAG_W-1:0] trans_tag;
    input [3:0] row;
    begin
      trans_tag = {CONV_TAG_W{1'b0}};
      trans_tag[CONV_KIND+:CONV_KIND_W] = CONV_KIND_TRANS;
      trans_tag[CONV_ROW+:4] = row;
    end
  endfunction

  // fetch control
  wire [15:0] pending_clear = (port1_row ? (16'd1 << pick_lo) : 16'd0) |
      (port0_row ? (16'd1 << pick_hi) : 16'd0);
  wire [15:0] pending_next = cur_pending & ~pending_clear;
  wire [4:0] kern_left_next = cur_kern_left - {4'd0, port0_kernel};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
      write_buffer <= {CONV_BUF_W{1'b0}};
      read_buffer <= {CONV_BUF_W{1'b0}};
      buffers_used <= {USED_W{1'b0}};
      dist_spad_rd_req <= 2'b00;
    end else begin
      if (grp_take) begin
        cur_valid <= 1'b1;
        write_buffer <= (write_buffer == BUF_LAST) ? {CONV_BUF_W{1'b0}} : write_buffer + 1'b1;
      end else if (cur_valid && pending_next == 16'd0 && kern_left_next == 5'd0) begin
        cur_valid <= 1'b0;
      end
      if (stg_release)
        read_buffer <= (read_buffer == BUF_LAST) ? {CONV_BUF_W{1'b0}} : read_buffer + 1'b1;
      if (grp_take && !stg_release) buffers_used <= buffers_used + 1'b1;
      else if (!grp_take && stg_release) buffers_used <= buffers_used - 1'b1;
      if (port_free[0]) dist_spad_rd_req[0] <= tr_req[0] || pre_req || port0_kernel || port0_row;
      if (port_free[1]) dist_spad_rd_req[1] <= tr_req[1] || port1_row;
    end
  end

  always @(posedge clk) begin
    if (grp_take) begin
      cur_buf <= write_buffer;
      cur_row_addr <= grp_row_addr;
      cur_kern_addr <= grp_kern_addr;
      cur_kern_left <= grp_kern_words;
      cur_pending <= grp_need;
      cur_last_word <= grp_last_word;
      buf_shift[write_buffer] <= grp_shift;
      buf_need[write_buffer] <= need_count;
    end else begin
      cur_pending   <= pending_next;
      cur_kern_left <= kern_left_next;
      if (port0_kernel) cur_kern_addr <= cur_kern_addr + 1'b1;
    end

    if (port_free[0]) begin
      if (tr_req[0]) begin
        dist_spad_rd_addr[0+:AW] <= tr_addr[0+:AW];
        rd_tag[0+:RET_TAG_W] <= trans_tag(tr_row[0+:4]);
      end else if (pre_req) begin
        dist_spad_rd_addr[0+:AW] <= pre_addr;
        rd_tag[0+:RET_TAG_W] <= {{(CONV_TAG_W - CONV_KIND_W) {1'b0}}, CONV_KIND_PRE};
      end else if (port0_kernel) begin
        dist_spad_rd_addr[0+:AW] <= cur_kern_addr;
        rd_tag[0+:RET_TAG_W] <= {{(CONV_TAG_W - CONV_KIND_W) {1'b0}}, CONV_KIND_KERNEL};
      end else begin
        dist_spad_rd_addr[0+:AW] <= row_word_addr(cur_row_addr, cst_row_words, pick_hi);
        rd_tag[0+:RET_TAG_W] <= row_tag(cur_buf, pick_hi, cur_last_word);
      end
    end
    if (port_free[1]) begin
      if (tr_req[1]) begin
        dist_spad_rd_addr[AW+:AW] <= tr_addr[AW+:AW];
        rd_tag[RET_TAG_W+:RET_TAG_W] <= trans_tag(tr_row[4+:4]);
      end else begin
        dist_spad_rd_addr[AW+:AW] <= row_word_addr(cur_row_addr, cst_row_words, pick_lo);
        rd_tag[RET_TAG_W+:RET_TAG_W] <= row_tag(cur_buf, pick_lo, cur_last_word);
      end
    end
  end

  // returned words and their tags
  integer q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_vld <= 2'b00;
    end else begin
      ret_vld <= spad_dist_rd_valid;
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 2; q = q + 1) begin
      ret_tag[q]  <= rd_ret_tag[q*RET_TAG_W+:RET_TAG_W];
      ret_word[q] <= spad_dist_rd_data[q*WORD_W+:WORD_W];
    end
  end

  // kernel words and transposer returns
  wire [CONV_KIND_W-1:0] ret_kind0 = rd_ret_tag[CONV_KIND+:CONV_KIND_W];
  wire [CONV_KIND_W-1:0] ret_kind1 = rd_ret_tag[RET_TAG_W+CONV_KIND+:CONV_KIND_W];
  wire ret_row0 = ret_vld[0] && ret_tag[0][CONV_KIND+:CONV_KIND_W] == CONV_KIND_ROW;
  wire ret_row1 = ret_vld[1] && ret_tag[1][CONV_KIND+:CONV_KIND_W] == CONV_KIND_ROW;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kern_push <= 1'b0;
      pre_ret_valid <= 1'b0;
      tr_ret_valid <= 2'b00;
    end else begin
      kern_push <= spad_dist_rd_valid[0] && ret_kind0 == CONV_KIND_KERNEL;
      pre_ret_valid <= spad_dist_rd_valid[0] && ret_kind0 == CONV_KIND_PRE;
      tr_ret_valid[0] <= spad_dist_rd_valid[0] && ret_kind0 == CONV_KIND_TRANS;
      tr_ret_valid[1] <= spad_dist_rd_valid[1] && ret_kind1 == CONV_KIND_TRANS;
    end
  end

  assign kern_data  = ret_word[0];
  assign tr_ret_row = {ret_tag[1][CONV_ROW+:4], ret_tag[0][CONV_ROW+:4]};
  assign ret_data   = {ret_word[1], ret_word[0]};

  // rotate returned words by the block shift
  wire [CONV_BUF_W-1:0] ret_buf0 = ret_tag[0][CONV_BUF+:CONV_BUF_W];
  wire [CONV_BUF_W-1:0] ret_buf1 = ret_tag[1][CONV_BUF+:CONV_BUF_W];
  wire [           3:0] shift0 = buf_shift[ret_buf0];
  wire [           3:0] shift1 = buf_shift[ret_buf1];
  wire [    WORD_W-1:0] rotated0;
  wire [    WORD_W-1:0] rotated1;
  wire [          15:0] mask0 = ret_tag[0][CONV_LAST_WORD] ? cst_last_mask : 16'hFFFF;
  wire [          15:0] mask1 = ret_tag[1][CONV_LAST_WORD] ? cst_last_mask : 16'hFFFF;
  wire [          15:0] rotated_valid0;
  wire [          15:0] rotated_valid1;
  wire [           5:0] position0 = {ret_tag[0][CONV_WORD+:2], 4'd0} - {2'b00, shift0};
  wire [           5:0] position1 = {ret_tag[1][CONV_WORD+:2], 4'd0} - {2'b00, shift1};
  wire [CONV_BUF_W+1:0] entry0 = {ret_buf0, ret_tag[0][CONV_PHASE+:2]};
  wire [CONV_BUF_W+1:0] entry1 = {ret_buf1, ret_tag[1][CONV_PHASE+:2]};

  genvar gr;
  generate
    for (gr = 0; gr < LANES; gr = gr + 1) begin : g_rot
      localparam [3:0] LANE = gr[3:0];
      wire [3:0] source0 = LANE + shift0;
      wire [3:0] source1 = LANE + shift1;
      assign rotated0[gr*16+:16] = ret_word[0][source0*16+:16];
      assign rotated1[gr*16+:16] = ret_word[1][source1*16+:16];
      assign rotated_valid0[gr]  = mask0[source0];
      assign rotated_valid1[gr]  = mask1[source1];
    end
  endgenerate

  // Staging entries, one per buffer and phase. Both returned words can land in the same cycle, lane
  // by lane, so every lane of every entry is a register of its own.
  localparam integer ENTRY_W = WINDOW_LANES * 16;

  wire [ENTRIES*ENTRY_W-1:0] stg_data;
  wire [ENTRIES*WINDOW_LANES-1:0] stg_vld;

  genvar ge;
  genvar gl;
  generate
    for (ge = 0; ge < ENTRIES; ge = ge + 1) begin : g_entry
      localparam [CONV_BUF_W+1:0] ENTRY = ge[CONV_BUF_W+1:0];
      localparam [CONV_BUF_W-1:0] ENTRY_BUF = ENTRY[CONV_BUF_W+1:2];
      wire hit0 = ret_row0 && (entry0 == ENTRY);
      wire hit1 = ret_row1 && (entry1 == ENTRY);
      wire clear = grp_take && (write_buffer == ENTRY_BUF);
      for (gl = 0; gl < WINDOW_LANES; gl = gl + 1) begin : g_lane
        // lane gl takes word lane gl - pos when that lies in 0..15
        localparam [5:0] LANE = gl[5:0];
        wire [ 5:0] off0 = LANE - position0;
        wire [ 5:0] off1 = LANE - position1;
        wire        wr0 = hit0 && (off0 < 6'd16);
        wire        wr1 = hit1 && (off1 < 6'd16);
        reg  [15:0] lane_data;
        reg         lane_valid;

        always @(posedge clk) begin
          if (wr0) lane_data <= rotated0[(gl%LANES)*16+:16];
          else if (wr1) lane_data <= rotated1[(gl%LANES)*16+:16];
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) lane_valid <= 1'b0;
          else if (clear) lane_valid <= 1'b0;
          else if (wr0) lane_valid <= rotated_valid0[gl%LANES];
          else if (wr1) lane_valid <= rotated_valid1[gl%LANES];
        end

        assign stg_data[ge*ENTRY_W+gl*16+:16] = lane_data;
        assign stg_vld[ge*WINDOW_LANES+gl] = lane_valid;
      end
    end
  endgenerate

  // returned row words per buffer
  genvar gb;
  generate
    for (gb = 0; gb < CONV_STAGES; gb = gb + 1) begin : g_count
      localparam [CONV_BUF_W-1:0] BUF = gb[CONV_BUF_W-1:0];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) buf_got[gb] <= 4'd0;
        else if (grp_take && write_buffer == BUF) buf_got[gb] <= 4'd0;
        else
          buf_got[gb] <= buf_got[gb] + {3'd0, ret_row0 && ret_buf0 == BUF} +
              {3'd0, ret_row1 && ret_buf1 == BUF};
      end
    end
  endgenerate

  assign stg_complete = (buffers_used != {USED_W{1'b0}}) &&
      (buf_got[read_buffer] == buf_need[read_buffer]);
  assign stg_win_data = stg_data[{read_buffer, stg_phase}*ENTRY_W+:ENTRY_W];
  assign stg_win_valid = stg_vld[{read_buffer, stg_phase}*WINDOW_LANES+:WINDOW_LANES];
  assign idle = !cur_valid && (buffers_used == {USED_W{1'b0}});

endmodule
