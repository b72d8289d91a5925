// Slot side of the fully connected sequencer.
// Records from qn_dist_fc become slots: FC_FWD features go out in quads of four, so feature i lands
// in phase i mod 4, and the last quad of a block carries the four last slots. FC_BWD first loads
// the stationary registers one PE row a slot and then sends one mode B slot per feature, each a
// last slot, after the writeback has room for the whole output word column.
module qn_dist_fc_slot #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 42 + 2 * N + AW
) (
    input wire clk,
    input wire rst_n,

    input wire owner,

    input wire             cst_fwd,
    input wire             cst_acc,
    input wire             cst_fp32,
    input wire [TAG_W-1:0] cst_tag,

    // records and buffer fills
    input  wire                   rec_push,
    output wire                   rec_ready,
    input  wire [      REC_W-1:0] rec_data,
    input  wire [            1:0] bank_ready,
    input  wire                   ret_row_valid,
    input  wire [$clog2(2*N)-1:0] ret_row_index,
    input  wire                   ret_col_valid,
    input  wire [            1:0] ret_col_dest,
    input  wire [$clog2(2*N)-1:0] ret_col_index,
    input  wire [ 2*WORD_W-1:0]   ret_data,

    input  wire                   pre_loaded,
    input  wire                   pre_more,
    input  wire [$clog2(N+1)-1:0] pre_rows,
    input  wire [$clog2(N+1)-1:0] pre_cols,
    input  wire                   pre_upper,
    output wire                   pre_release,
    input  wire                   reader_idle,

    // slot rotation and chain credit
    input  wire [1:0] slot_phase,
    input  wire       chain_credit,
    output wire       credit_spend,

    // array
    output reg                  dist_arr_valid,
    output reg                  dist_arr_mode,
    output reg                  dist_arr_last,
    output reg  [     N*16-1:0] dist_arr_row_data,
    output reg  [        N-1:0] dist_arr_row_act,
    output reg  [     N*16-1:0] dist_arr_col_data,
    output reg  [        N-1:0] dist_arr_col_act,
    output reg                  dist_arr_stat_load,
    output reg  [$clog2(N)-1:0] dist_arr_stat_row,
    output reg                  dist_arr_pre_valid,
    output reg  [     N*32-1:0] dist_arr_pre_data,
    output reg  [        N-1:0] dist_arr_pre_full,
    input  wire                 arr_dist_pre_ready,

    // mode A descriptors
    output reg              dist_wb_desc_valid,
    input  wire             wb_dist_desc_ready,
    output reg  [   AW-1:0] dist_wb_desc_base,
    output reg  [   AW-1:0] dist_wb_desc_row_stride,
    output reg              dist_wb_desc_fp32,
    output reg  [      1:0] dist_wb_desc_words,
    output reg  [      4:0] dist_wb_desc_rows,
    output reg  [      4:0] dist_wb_desc_cols,
    output reg  [      1:0] dist_wb_desc_lane_tile,
    output reg              dist_wb_desc_complete,
    output reg              dist_wb_desc_discard,
    output reg              dist_wb_desc_last,
    output reg  [TAG_W-1:0] dist_wb_desc_tag,

    // mode B word columns and partial sums for the writeback
    output reg               dist_wb_b_valid,
    output reg               dist_wb_b_head,
    output reg  [    AW-1:0] dist_wb_b_base,
    output reg  [       7:0] dist_wb_b_stride,
    output reg  [       4:0] dist_wb_b_feats,
    output reg  [       4:0] dist_wb_b_cols,
    output reg  [       1:0] dist_wb_b_groups,
    output reg               dist_wb_b_fp32,
    output reg               dist_wb_b_acc,
    output reg               dist_wb_b_last,
    output reg  [ TAG_W-1:0] dist_wb_b_tag,
    output reg  [WORD_W-1:0] dist_wb_b_data,
    input  wire              wb_dist_b_credit,

    output reg [$clog2(N*N+1)-1:0] dist_regs_macs,
    output reg                     cmd_done,
    output wire                    idle
);

  `include "qn_params.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer IDX_W = $clog2(2 * N);
  localparam integer MAC_W = $clog2(N * N + 1);
  localparam integer CHAIN_LEN = 4 * N;
  localparam integer OWE_W = $clog2(2 * CHAIN_LEN + 1);
  localparam [OWE_W-1:0] OWE_CHAIN = CHAIN_LEN[OWE_W-1:0];
  localparam integer PK_W = $clog2(CHAIN_LEN);
  localparam [31:0] PK_LAST_U = CHAIN_LEN - 1;
  localparam [PK_W-1:0] PK_LAST = PK_LAST_U[PK_W-1:0];
  localparam integer B_TILES = 2;
  localparam [1:0] B_TILES_INIT = B_TILES[1:0];
  // Mode A slots may follow the last mode B slot only after the column trees have emptied.
  localparam integer B_SETTLE = 4 * LOGN + 1;
  localparam integer SETTLE_W = $clog2(B_SETTLE + 1);
  localparam [SETTLE_W-1:0] SETTLE_INIT = B_SETTLE[SETTLE_W-1:0];

  localparam [1:0] K_FWD = 2'd0;
  localparam [1:0] K_BWD = 2'd1;
  localparam [1:0] K_STAT = 2'd2;
  localparam [1:0] K_DISC = 2'd3;
  localparam [1:0] D_COL = 2'd0;
  localparam [1:0] D_PRE = 2'd1;
  localparam [1:0] D_WORD = 2'd2;

  // record queue, one entry per buffer bank
  wire                  head_valid;
  wire [     REC_W-1:0] head;
  wire                  rec_pop;
  reg                   head_bank;

  /* verilator lint_off PINCONNECTEMPTY */
  qn_fifo #(
      .WIDTH(REC_W),
      .DEPTH(2)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rec_push),
      .push_ready(rec_ready),
      .push_data (rec_data),
      .pop_valid (head_valid),
      .pop_ready (rec_pop),
      .pop_data  (head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [         1:0] h_kind = head[1:0];
  wire                h_arm = head[2];
  wire                h_step_last = head[3];
  wire                h_final = head[4];
  wire [         4:0] h_feats = head[9:5];
  wire [       N-1:0] h_rows = head[10+:N];
  wire [       N-1:0] h_cols = head[10+N+:N];
  wire [         3:0] h_stat_lane = head[10+2*N+:4];
  wire [         4:0] h_row_count = head[14+2*N+:5];
  wire [         4:0] h_col_count = head[19+2*N+:5];
  wire [      AW-1:0] h_base = head[24+2*N+:AW];
  wire [         1:0] h_words = head[24+2*N+AW+:2];
  wire [         1:0] h_lane_tile = head[26+2*N+AW+:2];
  wire                h_complete = head[28+2*N+AW];
  wire                h_first = head[29+2*N+AW];
  wire [         1:0] h_groups = head[30+2*N+AW+:2];
  wire [         7:0] h_stride = head[33+2*N+AW+:8];
  wire                h_column_last = head[41+2*N+AW];
  wire                loaded = head_valid && bank_ready[head_bank];

  // buffers
  reg  [  WORD_W-1:0] row_buf                               [0:2*N-1];
  reg  [  WORD_W-1:0] col_buf                               [0:2*N-1];
  reg  [  WORD_W-1:0] pre_buf                               [0:2*N-1];

  always @(posedge clk) begin
    if (ret_row_valid) row_buf[ret_row_index] <= ret_data[0+:WORD_W];
    if (ret_col_valid && ret_col_dest == D_COL) col_buf[ret_col_index] <= ret_data[WORD_W+:WORD_W];
    if (ret_col_valid && ret_col_dest == D_PRE) pre_buf[ret_col_index] <= ret_data[WORD_W+:WORD_W];
  end

  // position inside the record
  reg  [         4:0] pos;
  reg                 in_quad;
  reg                 quad_last;
  reg  [SETTLE_W-1:0] settle;
  reg                 hdr_sent;
  reg  [         1:0] tile_credit;
  reg  [ OWE_W-1:0]   owed;
  reg                 end_pending;

  wire [         1:0] next_phase = slot_phase + 2'd1;
  wire                quad_start = (next_phase == 2'd0);
  wire                word_back = ret_col_valid && (ret_col_dest == D_WORD);
  wire [         4:0] final_quad = {h_feats - 5'd1} & 5'b11100;
  wire                is_final_quad = h_final && (pos == final_quad);
  wire                desc_free = !dist_wb_desc_valid;
  wire                block_room = chain_credit && desc_free;
  wire                b_switch_ok = dist_arr_mode || (chain_credit && owed == {OWE_W{1'b0}});

  wire                a_ok = owner && !in_quad && quad_start && (settle == {SETTLE_W{1'b0}});
  wire                fwd_start = a_ok && head_valid && h_kind == K_FWD && loaded && (!is_final_quad || block_room);
  wire                disc_start = a_ok && head_valid && h_kind == K_DISC && block_room;
  wire                stat_go = owner && head_valid && h_kind == K_STAT && loaded;
  wire                hdr_go = owner && head_valid && h_kind == K_BWD && h_first && !hdr_sent &&
      (tile_credit != 2'd0) && !word_back;
  wire                bwd_go = owner && head_valid && h_kind == K_BWD && loaded && (hdr_sent || !h_first) &&
      b_switch_ok;
  wire                quad_go = in_quad || fwd_start || disc_start;
  wire                spend = (fwd_start && is_final_quad) || disc_start;

  assign credit_spend = spend;

  wire quad_done = in_quad && (next_phase == 2'd3);
  wire fwd_done = quad_done && (h_kind == K_DISC || quad_last || (pos == 5'd15));
  wire stat_done = stat_go && (pos == h_row_count - 5'd1);
  wire bwd_done = bwd_go && (pos == h_feats - 5'd1);

  assign rec_pop = fwd_done || stat_done || bwd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos <= 5'd0;
      in_quad <= 1'b0;
      quad_last <= 1'b0;
      head_bank <= 1'b0;
      hdr_sent <= 1'b0;
      settle <= {SETTLE_W{1'b0}};
      tile_credit <= B_TILES_INIT;
      end_pending <= 1'b0;
      cmd_done <= 1'b0;
    end else begin
      if (rec_pop) begin
        pos <= 5'd0;
        head_bank <= !head_bank;
        hdr_sent <= 1'b0;
      end else if (quad_go || stat_go || bwd_go) begin
        pos <= pos + 5'd1;
      end
      if (fwd_start || disc_start) begin
        in_quad   <= 1'b1;
        quad_last <= disc_start || is_final_quad;
      end else if (quad_done) begin
        in_quad <= 1'b0;
      end
      if (hdr_go) hdr_sent <= 1'b1;
      tile_credit <= tile_credit - {1'b0, hdr_go} + {1'b0, wb_dist_b_credit};
      if (bwd_go) settle <= SETTLE_INIT;
      else if (settle != {SETTLE_W{1'b0}}) settle <= settle - 1'b1;
      if (rec_pop && h_step_last) end_pending <= 1'b1;
      else if (cmd_done) end_pending <= 1'b0;
      cmd_done <= end_pending && !cmd_done && reader_idle && settle == {SETTLE_W{1'b0}} &&
          !head_valid && !in_quad;
    end
  end

  // slot contents
  wire [IDX_W-1:0] bank_base = {head_bank, {LOGN{1'b0}}};
  wire [      3:0] lane_index = (h_kind == K_STAT) ? h_stat_lane + pos[3:0] : pos[3:0];
  wire             feat_on = (pos < h_feats) && (h_kind == K_FWD || h_kind == K_BWD);
  reg  [ N*16-1:0] row_next;
  reg  [ N*16-1:0] col_next;
  reg  [IDX_W-1:0] buf_index;

  integer lane;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      buf_index = bank_base | lane[IDX_W-1:0];
      row_next[lane*16+:16] = row_buf[buf_index][lane_index*16+:16];
      col_next[lane*16+:16] = col_buf[buf_index][lane_index*16+:16];
    end
  end

  wire             slot_on = quad_go || bwd_go;
  wire [  N-1:0]   row_act_next = (slot_on && feat_on && h_kind != K_DISC) ? h_rows : {N{1'b0}};
  wire [  N-1:0]   col_act_next = (slot_on && feat_on && h_kind != K_DISC) ? h_cols : {N{1'b0}};

  function [CNT_W-1:0] count_ones;
    input [N-1:0] bits;
    integer i;
    begin
      count_ones = {CNT_W{1'b0}};
      for (i = 0; i < N; i = i + 1) count_ones = count_ones + {{(CNT_W - 1) {1'b0}}, bits[i]};
    end
  endfunction

  wire [MAC_W-1:0] macs_next = count_ones(row_act_next) * count_ones(col_act_next);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_arr_valid     <= 1'b0;
      dist_arr_mode      <= 1'b0;
      dist_arr_last      <= 1'b0;
      dist_arr_row_act   <= {N{1'b0}};
      dist_arr_col_act   <= {N{1'b0}};
      dist_arr_stat_load <= 1'b0;
      dist_regs_macs     <= {MAC_W{1'b0}};
    end else begin
      dist_arr_valid     <= slot_on;
      dist_arr_last      <= (quad_go && (in_quad ? quad_last : (disc_start || is_final_quad))) || bwd_go;
      dist_arr_row_act   <= row_act_next;
      dist_arr_col_act   <= col_act_next;
      dist_arr_stat_load <= stat_go;
      dist_regs_macs     <= slot_on ? macs_next : {MAC_W{1'b0}};
      if (!owner || fwd_start || disc_start) dist_arr_mode <= 1'b0;
      else if (bwd_go) dist_arr_mode <= 1'b1;
    end
  end

  always @(posedge clk) begin
    dist_arr_row_data <= row_next;
    dist_arr_col_data <= col_next;
    dist_arr_stat_row <= pos[LOGN-1:0];
  end

  // Each block end owes the chain 4N preloads. They carry the values at C only once an accumulating
  // FC_FWD has armed them with its first discard group.
  reg              armed;
  reg  [ PK_W-1:0] pre_index;
  wire             pre_take = dist_arr_pre_valid && arr_dist_pre_ready;
  wire             pre_load = (!dist_arr_pre_valid || pre_take) && (owed != {OWE_W{1'b0}}) &&
      (!armed || pre_loaded);
  wire             pre_unit_end = pre_load && armed && (pre_index == PK_LAST);

  assign pre_release = pre_unit_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= {OWE_W{1'b0}};
      armed <= 1'b0;
      pre_index <= {PK_W{1'b0}};
      dist_arr_pre_valid <= 1'b0;
    end else begin
      owed <= owed + (spend ? OWE_CHAIN : {OWE_W{1'b0}}) - {{(OWE_W - 1) {1'b0}}, pre_load};
      if (disc_start && h_arm) armed <= 1'b1;
      else if (pre_unit_end && !pre_more) armed <= 1'b0;
      if (pre_load && armed) pre_index <= pre_index + 1'b1;
      if (pre_load) dist_arr_pre_valid <= 1'b1;
      else if (pre_take) dist_arr_pre_valid <= 1'b0;
    end
  end

  // vector k of a block is (row N-1-k/4, phase 3-k%4), and only phase 0 carries the value at C
  wire [LOGN-1:0] pre_row = ~pre_index[PK_W-1:2];
  wire            pre_real = armed && (pre_index[1:0] == 2'b11) && ({1'b0, pre_row} < pre_rows);
  wire [     3:0] pre_row_wide = {{(4 - LOGN) {1'b0}}, pre_row};
  wire [     2:0] pre_lane = (N >= 16) ? pre_row_wide[2:0] : ({pre_upper, 2'b00} | {1'b0, pre_row_wide[1:0]});
  wire            pre_half = (N >= 16) && pre_row_wide[3];
  reg [IDX_W-1:0] pre_slot;
  reg [ N*32-1:0] pre_vec_data;
  reg [    N-1:0] pre_vec_full;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      pre_slot = {lane[LOGN-1:0], pre_half};
      pre_vec_data[lane*32+:32] = pre_real ? pre_buf[pre_slot][pre_lane*32+:32] : 32'd0;
      pre_vec_full[lane] = pre_real && (lane < pre_cols);
    end
  end

  always @(posedge clk) begin
    if (pre_load) begin
      dist_arr_pre_data <= pre_vec_data;
      dist_arr_pre_full <= pre_vec_full;
    end
  end

  // descriptor register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dist_wb_desc_valid <= 1'b0;
    else if (spend) dist_wb_desc_valid <= 1'b1;
    else if (wb_dist_desc_ready) dist_wb_desc_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (spend) begin
      dist_wb_desc_base       <= h_base;
      dist_wb_desc_row_stride <= {{(AW - 8) {1'b0}}, h_stride};
      dist_wb_desc_fp32       <= cst_fp32;
      dist_wb_desc_words      <= h_words;
      dist_wb_desc_rows       <= h_row_count;
      dist_wb_desc_cols       <= h_col_count;
      dist_wb_desc_lane_tile  <= disc_start ? 2'd0 : h_lane_tile;
      dist_wb_desc_complete   <= disc_start || h_complete;
      dist_wb_desc_discard    <= disc_start;
      dist_wb_desc_last       <= !disc_start && h_step_last;
      dist_wb_desc_tag        <= cst_tag;
    end
  end

  // mode B channel, partial-sum words ahead of column headers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_wb_b_valid <= 1'b0;
      dist_wb_b_head  <= 1'b0;
    end else begin
      dist_wb_b_valid <= word_back || hdr_go;
      dist_wb_b_head  <= !word_back;
    end
  end

  always @(posedge clk) begin
    if (word_back) dist_wb_b_data <= ret_data[WORD_W+:WORD_W];
    if (hdr_go) begin
      dist_wb_b_base   <= h_base;
      dist_wb_b_stride <= h_stride;
      dist_wb_b_feats  <= h_feats;
      dist_wb_b_cols   <= h_col_count;
      dist_wb_b_groups <= h_groups;
      dist_wb_b_fp32   <= cst_fp32;
      dist_wb_b_acc    <= cst_acc;
      dist_wb_b_last   <= h_column_last;
      dist_wb_b_tag    <= cst_tag;
    end
  end

  assign idle = !head_valid && !in_quad && !end_pending && settle == {SETTLE_W{1'b0}};

  // verilator lint_off UNUSEDSIGNAL
  wire unused = &{1'b0, cst_fwd};
  // verilator lint_on UNUSEDSIGNAL

endmodule
