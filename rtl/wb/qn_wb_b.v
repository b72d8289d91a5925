// Mode B results of FC_BWD. Each array vector holds one input feature for N images, and a word
// column holds the vectors of up to 16 features, so we collect a column in one of two tile buffers
// and then write it out image by image, one word a cycle, as BF16 or FP32 words of the image-major
// output. With N < 16 a feature arrives as one vector per group of N neurons, and the groups are
// added as ((T0 + T1) + (T2 + T3)), which is the same 16-term tree as for N = 16.
module qn_wb_b #(
    parameter integer N = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [7:0] ovf_exp,
    input wire       ovf_off,

    input wire            arr_wb_b_valid,
    input wire [N*32-1:0] arr_wb_b_data,

    input  wire         dist_wb_b_valid,
    input  wire         dist_wb_b_head,
    input  wire [ 12:0] dist_wb_b_base,
    input  wire [  7:0] dist_wb_b_stride,
    input  wire [  4:0] dist_wb_b_feats,
    input  wire [  4:0] dist_wb_b_cols,
    input  wire [  1:0] dist_wb_b_groups,
    input  wire         dist_wb_b_fp32,
    input  wire         dist_wb_b_acc,
    input  wire         dist_wb_b_last,
    input  wire [  2:0] dist_wb_b_tag,
    input  wire [255:0] dist_wb_b_data,
    output reg          wb_dist_b_credit,
    output reg          wb_dist_b_word_credit,

    // entries for the array write ports
    input  wire [  1:0] port_ready,
    input  wire [  1:0] port_busy,
    input  wire         fence_clear,
    output wire [  1:0] ent_push,
    output wire         ent_word,
    output wire         ent_fence,
    output wire [  2:0] ent_tag,
    output wire [ 12:0] ent_addr,
    output wire [255:0] ent_data,
    output wire         ent_numeric,
    output wire [  4:0] ent_nonfinite,
    output wire         ent_overflow
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VEC_W = N * 32;
  localparam integer FEATS = 16;
  localparam integer AW = QN_SPAD_AW;
  localparam integer TAG_W = QN_TAG_W;
  localparam integer STRIDE_W = 8;
  localparam integer COUNT_W = 5;
  localparam integer GROUPS_W = 2;
  localparam integer NF_W = 5;
  localparam integer SLOT_W = 5;
  localparam integer SLOTS = 2 * FEATS;
  localparam integer COL_W = $clog2(N);

  // column header fields
  localparam integer HDR_TAG = 0;
  localparam integer HDR_LAST = HDR_TAG + TAG_W;
  localparam integer HDR_ACC = HDR_LAST + 1;
  localparam integer HDR_FP32 = HDR_ACC + 1;
  localparam integer HDR_GROUPS = HDR_FP32 + 1;
  localparam integer HDR_COLS = HDR_GROUPS + GROUPS_W;
  localparam integer HDR_FEATS = HDR_COLS + COUNT_W;
  localparam integer HDR_STRIDE = HDR_FEATS + COUNT_W;
  localparam integer HDR_BASE = HDR_STRIDE + STRIDE_W;
  localparam integer HDR_W = HDR_BASE + AW;

  // group-add tags
  localparam integer ADD_SLOT = 0;
  localparam integer ADD_END = ADD_SLOT + SLOT_W;
  localparam integer ADD_LOWER = ADD_END + 1;
  localparam integer ADD_TAG_W = ADD_LOWER + 1;
  localparam integer WORD_DEPTH = 16;
  localparam integer OUT_DEPTH = 8;
  localparam integer OUT_W = 1 + 1 + TAG_W + AW + QN_WORD_W + 1 + NF_W + 1;
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer DRAIN_LAT = QN_FADD_LAT + 1;
  localparam [31:0] NEG_ZERO = 32'h8000_0000;

  // column headers, one per tile buffer
  reg  [HDR_W-1:0] hdr_0;
  reg  [HDR_W-1:0] hdr_1;
  reg              hdr_wr;
  wire [HDR_W-1:0] hdr_in = {
    dist_wb_b_base,
    dist_wb_b_stride,
    dist_wb_b_feats,
    dist_wb_b_cols,
    dist_wb_b_groups,
    dist_wb_b_fp32,
    dist_wb_b_acc,
    dist_wb_b_last,
    dist_wb_b_tag
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hdr_wr <= 1'b0;
    else if (dist_wb_b_valid && dist_wb_b_head) hdr_wr <= !hdr_wr;
  end

  always @(posedge clk) begin
    if (dist_wb_b_valid && dist_wb_b_head) begin
      if (hdr_wr) hdr_1 <= hdr_in;
      else hdr_0 <= hdr_in;
    end
  end

  // partial-sum words, in drain order
  wire         word_valid;
  wire [255:0] word_head;
  wire         word_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // room is the credit count of the distributor
  qn_fifo #(
      .WIDTH(256),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dist_wb_b_valid && !dist_wb_b_head),
      .push_ready(),
      .push_data (dist_wb_b_data),
      .pop_valid (word_valid),
      .pop_ready (word_pop),
      .pop_data  (word_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tile slots. Slot {tile, feature} holds the vector of one feature. The drain reads up to 16
  // slots in a cycle, so each slot is a register of its own and we decode every read from the slot
  // index. Keep variable part-selects off tile_slots, because their shift logic made the m13 miter
  // (dv/mutants/sby/m13.sby) too slow to build.
  wire [SLOTS*VEC_W-1:0] tile_slots;

  // fill side
  reg  [      1:0] tile_full;
  reg              fill_tile;
  reg  [      3:0] fill_feat;
  reg  [      1:0] fill_group;

  wire [HDR_W-1:0] fill_hdr = fill_tile ? hdr_1 : hdr_0;
  wire [COUNT_W-1:0] fill_feats = fill_hdr[HDR_FEATS+:COUNT_W];
  wire [GROUPS_W-1:0] fill_groups = (N >= 16) ? 2'd0 : fill_hdr[HDR_GROUPS+:GROUPS_W];
  wire             fill_end_feat = ({1'b0, fill_feat} == fill_feats - 5'd1);
  wire             fill_end = fill_end_feat && (fill_group == fill_groups);
  wire [ SLOT_W-1:0] fill_slot = {fill_tile, fill_feat};

  // Group adds. The first adder takes T1 + T0 and T3 + T2 (or T2 alone when there are three
  // groups), the second adds the upper pair into the lower one. A tile is full once its last
  // write has landed.
  wire            add1_in = arr_wb_b_valid && (fill_group == 2'd1 || fill_group == 2'd3 ||
      (fill_group == 2'd2 && fill_groups == 2'd2));
  wire            direct = arr_wb_b_valid && !add1_in && !(fill_group == 2'd2);
  reg [QN_FADD_LAT-1:0] add1_pipe;
  reg [QN_FADD_LAT-1:0] add2_pipe;
  reg [   ADD_TAG_W-1:0] add1_tag [0:QN_FADD_LAT-1];
  reg [   ADD_TAG_W-1:0] add2_tag [0:QN_FADD_LAT-1];
  wire [VEC_W-1:0] add1_sum;
  wire [VEC_W-1:0] add2_sum;
  wire [ADD_TAG_W-1:0] add1_out_tag = add1_tag[QN_FADD_LAT-1];
  wire [ADD_TAG_W-1:0] add2_out_tag = add2_tag[QN_FADD_LAT-1];
  wire             add1_out = add1_pipe[QN_FADD_LAT-1];
  wire             add2_out = add2_pipe[QN_FADD_LAT-1];
  wire             add1_to_lower = add1_out && add1_out_tag[ADD_LOWER];
  wire             add1_tile = add1_out_tag[ADD_SLOT+SLOT_W-1];
  wire             add2_tile = add2_out_tag[ADD_SLOT+SLOT_W-1];
  wire [SLOT_W-1:0] add1_slot = add1_out_tag[ADD_SLOT+:SLOT_W];
  wire [SLOT_W-1:0] add2_slot = add2_out_tag[ADD_SLOT+:SLOT_W];

  genvar lane;
  genvar slot;
  generate
    if (N < 16) begin : g_groups
      // upper slots, T2 of a four-group column
      wire [SLOTS*VEC_W-1:0] upper_slots;
      wire upper_wr = arr_wb_b_valid && fill_group == 2'd2 && fill_groups == 2'd3;

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_upper
        localparam [SLOT_W-1:0] INDEX = slot;
        reg [VEC_W-1:0] upper;

        always @(posedge clk) begin
          if (upper_wr && fill_slot == INDEX) upper <= arr_wb_b_data;
        end

        assign upper_slots[slot*VEC_W+:VEC_W] = upper;
      end

      // adder operands
      reg [VEC_W-1:0] fill_lower;
      reg [VEC_W-1:0] fill_upper;
      reg [VEC_W-1:0] add1_lower;
      integer index;

      always @(*) begin
        fill_lower = {VEC_W{1'b0}};
        fill_upper = {VEC_W{1'b0}};
        add1_lower = {VEC_W{1'b0}};
        for (index = 0; index < SLOTS; index = index + 1) begin
          fill_lower = fill_lower |
              ({VEC_W{fill_slot == index[SLOT_W-1:0]}} & tile_slots[index*VEC_W+:VEC_W]);
          fill_upper = fill_upper |
              ({VEC_W{fill_slot == index[SLOT_W-1:0]}} & upper_slots[index*VEC_W+:VEC_W]);
          add1_lower = add1_lower |
              ({VEC_W{add1_slot == index[SLOT_W-1:0]}} & tile_slots[index*VEC_W+:VEC_W]);
        end
      end

      for (lane = 0; lane < N; lane = lane + 1) begin : g_lane
        qn_fp_add u_add1 (
            .clk    (clk),
            .en     (1'b1),
            .in_a   (arr_wb_b_data[lane*32+:32]),
            .in_b   ((fill_group == 2'd1) ? fill_lower[lane*32+:32] :
                     (fill_group == 2'd3) ? fill_upper[lane*32+:32] : NEG_ZERO),
            .out_sum(add1_sum[lane*32+:32])
        );
        qn_fp_add u_add2 (
            .clk    (clk),
            .en     (1'b1),
            .in_a   (add1_lower[lane*32+:32]),
            .in_b   (add1_sum[lane*32+:32]),
            .out_sum(add2_sum[lane*32+:32])
        );
      end
    end else begin : g_no_groups
      assign add1_sum = {VEC_W{1'b0}};
      assign add2_sum = {VEC_W{1'b0}};
    end
  endgenerate

  integer stage;
  integer tag_stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add1_pipe <= {QN_FADD_LAT{1'b0}};
      add2_pipe <= {QN_FADD_LAT{1'b0}};
    end else begin
      add1_pipe <= {add1_pipe[QN_FADD_LAT-2:0], (N < 16) && add1_in};
      add2_pipe <= {add2_pipe[QN_FADD_LAT-2:0], (N < 16) && add1_out && !add1_out_tag[ADD_LOWER]};
    end
  end

  always @(posedge clk) begin
    add1_tag[0] <= {fill_group == 2'd1, fill_end, fill_slot};
    add2_tag[0] <= add1_out_tag;
    for (tag_stage = 1; tag_stage < QN_FADD_LAT; tag_stage = tag_stage + 1) begin
      add1_tag[tag_stage] <= add1_tag[tag_stage-1];
      add2_tag[tag_stage] <= add2_tag[tag_stage-1];
    end
  end

  // slot writes, a group sum ahead of a direct vector
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [SLOT_W-1:0] INDEX = slot;
      reg [VEC_W-1:0] tile;

      always @(posedge clk) begin
        if (add2_out && add2_slot == INDEX) tile <= add2_sum;
        else if (add1_to_lower && add1_slot == INDEX) tile <= add1_sum;
        else if (direct && fill_slot == INDEX) tile <= arr_wb_b_data;
      end

      assign tile_slots[slot*VEC_W+:VEC_W] = tile;
    end
  endgenerate

  // Each source sets the flag of the tile it names, because a column that ends in the group adders
  // and a younger column with fewer groups can finish in the same cycle or ahead of it.
  wire tile_done_direct = direct && fill_end;
  wire tile_done_add1 = add1_to_lower && add1_out_tag[ADD_END];
  wire tile_done_add2 = add2_out && add2_out_tag[ADD_END];
  wire [1:0] tile_set = ({1'b0, tile_done_direct} << fill_tile) |
      ({1'b0, tile_done_add1} << add1_tile) | ({1'b0, tile_done_add2} << add2_tile);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_tile  <= 1'b0;
      fill_feat  <= 4'd0;
      fill_group <= 2'd0;
    end else if (arr_wb_b_valid) begin
      if (fill_end) begin
        fill_tile  <= !fill_tile;
        fill_feat  <= 4'd0;
        fill_group <= 2'd0;
      end else if (fill_end_feat) begin
        fill_feat  <= 4'd0;
        fill_group <= fill_group + 2'd1;
      end else begin
        fill_feat <= fill_feat + 4'd1;
      end
    end
  end

  // drain side
  reg              drain_tile;
  reg  [      4:0] drain_col;
  reg              drain_half;
  reg  [   AW-1:0] drain_row;
  reg  [DRAIN_LAT-1:0] drain_pipe;
  wire [OUT_CNT_W-1:0] out_count;

  wire [HDR_W-1:0] drain_hdr = drain_tile ? hdr_1 : hdr_0;
  wire [     AW-1:0] d_base = drain_hdr[HDR_BASE+:AW];
  wire [STRIDE_W-1:0] d_stride = drain_hdr[HDR_STRIDE+:STRIDE_W];
  wire [ COUNT_W-1:0] d_feats = drain_hdr[HDR_FEATS+:COUNT_W];
  wire [ COUNT_W-1:0] d_cols = drain_hdr[HDR_COLS+:COUNT_W];
  wire               d_fp32 = drain_hdr[HDR_FP32];
  wire               d_acc = drain_hdr[HDR_ACC];
  wire               d_last = drain_hdr[HDR_LAST];
  wire [   TAG_W-1:0] d_tag = drain_hdr[HDR_TAG+:TAG_W];
  wire             d_two = d_fp32 && (d_feats > 5'd8);
  wire             d_end_col = !d_two || drain_half;
  wire             d_end = d_end_col && (drain_col == d_cols - 5'd1);

  // We start a word only with room in the output queue for every word in flight, and we send the
  // fence of the last column through the same queue.
  reg              fence_due;
  reg  [  TAG_W-1:0] fence_tag;
  reg  [OUT_CNT_W-1:0] in_flight;
  wire [OUT_CNT_W:0] out_claim = {1'b0, out_count} + {1'b0, in_flight};
  wire             out_room = out_claim < OUT_DEPTH[OUT_CNT_W:0];
  wire             drain_go = tile_full[drain_tile] && out_room && !fence_due &&
      (!d_acc || word_valid);
  wire             fence_go = fence_due && out_room && (drain_pipe == {DRAIN_LAT{1'b0}});
  wire [1:0] tile_clear = {1'b0, drain_go && d_end} << drain_tile;

  assign word_pop = drain_go && d_acc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_full             <= 2'b00;
      drain_tile            <= 1'b0;
      drain_col             <= 5'd0;
      drain_half            <= 1'b0;
      fence_due             <= 1'b0;
      wb_dist_b_credit      <= 1'b0;
      wb_dist_b_word_credit <= 1'b0;
    end else begin
      wb_dist_b_credit      <= drain_go && d_end;
      wb_dist_b_word_credit <= word_pop;
      tile_full             <= (tile_full & ~tile_clear) | tile_set;
      if (drain_go) begin
        drain_half <= d_two && !drain_half;
        if (d_end_col) drain_col <= d_end ? 5'd0 : drain_col + 5'd1;
        if (d_end) begin
          drain_tile <= !drain_tile;
          fence_due <= d_last;
        end
      end else if (fence_go) begin
        fence_due <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= {OUT_CNT_W{1'b0}};
      drain_row <= {AW{1'b0}};
    end else begin
      in_flight <= in_flight + {{(OUT_CNT_W - 1) {1'b0}}, drain_go} -
          {{(OUT_CNT_W - 1) {1'b0}}, drain_pipe[DRAIN_LAT-1]};
      if (drain_go && d_end) drain_row <= {AW{1'b0}};
      else if (drain_go && d_end_col)
        drain_row <= drain_row + {{(AW - STRIDE_W) {1'b0}}, d_stride};
    end
  end

  always @(posedge clk) begin
    if (drain_go && d_end && d_last) fence_tag <= d_tag;
  end

  wire [AW-1:0] drain_addr = d_base + drain_row + {{(AW - 1) {1'b0}}, drain_half};

  // drain column of every slot
  reg [SLOTS*32-1:0] slot_lanes;
  integer slot_index;
  integer col;

  always @(*) begin
    slot_lanes = {SLOTS * 32{1'b0}};
    for (slot_index = 0; slot_index < SLOTS; slot_index = slot_index + 1) begin
      for (col = 0; col < N; col = col + 1) begin
        slot_lanes[slot_index*32+:32] = slot_lanes[slot_index*32+:32] |
            ({32{drain_col[COL_W-1:0] == col[COL_W-1:0]}} &
             tile_slots[(slot_index*N+col)*32+:32]);
      end
    end
  end

  // lanes of the drain tile, feature f in slot f
  wire [FEATS*32-1:0] tile_lanes = drain_tile ? slot_lanes[SLOTS*32-1:FEATS*32] :
      slot_lanes[FEATS*32-1:0];

  // word stage: the values of one image and up to 16 features
  reg  [  16*32-1:0] word_vals;
  reg  [       15:0] word_on;
  integer feat;

  always @(*) begin
    word_vals = {16 * 32{1'b0}};
    word_on   = 16'd0;
    for (feat = 0; feat < FEATS; feat = feat + 1) begin
      if (d_fp32) begin
        if (feat < 8) begin
          word_vals[feat*32+:32] = drain_half ? tile_lanes[(feat+8)*32+:32] :
              tile_lanes[feat*32+:32];
          word_on[feat] = {1'b0, drain_half, feat[2:0]} < d_feats;
        end
      end else begin
        word_vals[feat*32+:32] = tile_lanes[feat*32+:32];
        word_on[feat] = feat[4:0] < d_feats;
      end
    end
  end

  reg [16*32-1:0] dv_vals;
  reg [     15:0] dv_on;
  reg [    255:0] dv_part;
  reg             dv_fp32;
  reg             dv_acc;
  reg [   AW-1:0] dv_addr;
  reg [TAG_W-1:0] dv_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_pipe <= {DRAIN_LAT{1'b0}};
    else drain_pipe <= {drain_pipe[DRAIN_LAT-2:0], drain_go};
  end

  always @(posedge clk) begin
    if (drain_go) begin
      dv_vals <= word_vals;
      dv_on   <= word_on;
      dv_part <= word_head;
      dv_fp32 <= d_fp32;
      dv_acc  <= d_acc;
      dv_addr <= drain_addr;
      dv_tag  <= d_tag;
    end
  end

  // partial sums at C, only FP32 words accumulate
  wire [255:0] acc_sum;

  generate
    for (lane = 0; lane < 8; lane = lane + 1) begin : g_acc
      qn_fp_add u_acc (
          .clk    (clk),
          .en     (1'b1),
          .in_a   (dv_vals[lane*32+:32]),
          .in_b   (dv_acc ? dv_part[lane*32+:32] : NEG_ZERO),
          .out_sum(acc_sum[lane*32+:32])
      );
    end
  endgenerate

  reg [16*32-1:0] dl_vals [0:QN_FADD_LAT-1];
  reg [     15:0] dl_on   [0:QN_FADD_LAT-1];
  reg             dl_fp32 [0:QN_FADD_LAT-1];
  reg             dl_acc  [0:QN_FADD_LAT-1];
  reg [   AW-1:0] dl_addr [0:QN_FADD_LAT-1];
  reg [TAG_W-1:0] dl_tag  [0:QN_FADD_LAT-1];

  always @(posedge clk) begin
    dl_vals[0] <= dv_vals;
    dl_on[0]   <= dv_on;
    dl_fp32[0] <= dv_fp32;
    dl_acc[0]  <= dv_acc;
    dl_addr[0] <= dv_addr;
    dl_tag[0]  <= dv_tag;
    for (stage = 1; stage < QN_FADD_LAT; stage = stage + 1) begin
      dl_vals[stage] <= dl_vals[stage-1];
      dl_on[stage]   <= dl_on[stage-1];
      dl_fp32[stage] <= dl_fp32[stage-1];
      dl_acc[stage]  <= dl_acc[stage-1];
      dl_addr[stage] <= dl_addr[stage-1];
      dl_tag[stage]  <= dl_tag[stage-1];
    end
  end

  // conversion, pad lanes at +0
  wire [16*32-1:0] fin_vals = dl_vals[QN_FADD_LAT-1];
  wire [     15:0] fin_on = dl_on[QN_FADD_LAT-1];
  wire             fin_fp32 = dl_fp32[QN_FADD_LAT-1];
  wire             fin_acc = dl_acc[QN_FADD_LAT-1];
  wire [16*16-1:0] fin_bf16;
  reg  [    255:0] fin_word;

  generate
    for (lane = 0; lane < 16; lane = lane + 1) begin : g_cvt
      qn_f32_to_bf16 u_cvt (
          .in_value (fin_vals[lane*32+:32]),
          .out_value(fin_bf16[lane*16+:16])
      );
    end
  endgenerate

  integer out_lane;

  always @(*) begin
    fin_word = 256'd0;
    for (out_lane = 0; out_lane < 16; out_lane = out_lane + 1) begin
      if (fin_fp32) begin
        if (out_lane < 8 && fin_on[out_lane]) begin
          fin_word[out_lane*32+:32] = fin_acc ? acc_sum[out_lane*32+:32] :
              fin_vals[out_lane*32+:32];
        end
      end else if (fin_on[out_lane]) begin
        fin_word[out_lane*16+:16] = fin_bf16[out_lane*16+:16];
      end
    end
  end

  wire       fin_numeric;
  wire [4:0] fin_nonfinite;
  wire       fin_overflow;

  qn_wb_screen u_screen (
      .word             (fin_word),
      .format           (fin_fp32 ? QN_FMT_FP32 : QN_FMT_BF16),
      .grad             (1'b1),
      .overflow_exp     (ovf_exp),
      .overflow_disabled(ovf_off),
      .numeric          (fin_numeric),
      .nonfinite        (fin_nonfinite),
      .overflow         (fin_overflow)
  );

  // output queue to the ports, a word to the port of its address bit 0, a fence to both
  wire           out_valid;
  wire [OUT_W-1:0] out_head;
  wire           out_pop;
  wire [OUT_W-1:0] fence_entry = {
    1'b0, 1'b1, fence_tag, {AW{1'b0}}, {QN_WORD_W{1'b0}}, 1'b0, {NF_W{1'b0}}, 1'b0
  };
  wire [OUT_W-1:0] word_entry = {
    1'b1,
    1'b0,
    dl_tag[QN_FADD_LAT-1],
    dl_addr[QN_FADD_LAT-1],
    fin_word,
    fin_numeric,
    fin_nonfinite,
    fin_overflow
  };

  /* verilator lint_off PINCONNECTEMPTY */
  // room is reserved before a word enters the drain pipeline
  qn_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drain_pipe[DRAIN_LAT-1] || fence_go),
      .push_ready(),
      .push_data (fence_go ? fence_entry : word_entry),
      .pop_valid (out_valid),
      .pop_ready (out_pop),
      .pop_data  (out_head),
      .count     (out_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign {ent_word, ent_fence, ent_tag, ent_addr, ent_data, ent_numeric, ent_nonfinite,
          ent_overflow} = out_head;

  wire [1:0] port_free = port_ready & ~port_busy;
  wire       to_port1 = ent_addr[0];

  assign ent_push = !out_valid ? 2'b00 :
      ent_fence ? ((&port_free && fence_clear) ? 2'b11 : 2'b00) :
      (to_port1 ? {port_free[1], 1'b0} : {1'b0, port_free[0]});
  assign out_pop = |ent_push;

  // verilator lint_off UNUSEDSIGNAL
  wire unused = &{1'b0, drain_hdr[HDR_GROUPS+:GROUPS_W], fill_hdr, add2_out_tag[ADD_LOWER]};
  // verilator lint_on UNUSEDSIGNAL

endmodule
