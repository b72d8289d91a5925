// Read side of the fully connected sequencer.
// We walk FC_FWD as (image tile, neuron tile, word of 16 features) and FC_BWD as (image tile, word,
// neuron group), and turn each step into a record for qn_dist_fc_slot together with the reads that
// fill its buffer bank: weight rows on port 0, activation or error words on port 1. A second
// stream on port 1 reads the FP32 values at C of accumulating commands, as chain preloads for
// FC_FWD and as partial-sum words for the writeback for FC_BWD.
module qn_dist_fc #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer CMD_W = 128,
    parameter integer TAG_W = 3,
    parameter integer REC_W = 42 + 2 * N + AW
) (
    clk,
    rst_n,
    start,
    start_cmd,
    start_tag,
    cst_fwd,
    cst_acc,
    cst_fp32,
    cst_tag,
    rec_push,
    rec_ready,
    rec_data,
    bank_ready,
    ret_row_valid,
    ret_row_index,
    ret_col_valid,
    ret_col_dest,
    ret_col_index,
    ret_data,
    pre_loaded,
    pre_more,
    pre_rows,
    pre_cols,
    pre_upper,
    pre_release,
    wb_word_credit,
    may_read,
    rd_req,
    rd_addr,
    rd_gnt,
    rd_ret_valid,
    rd_in_flight,
    rd_data,
    rd_tag,
    rd_ret_tag,
    idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_dist_fc_rec.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer IDX_W = $clog2(2 * N);
  localparam integer RD_TAG_W = FC_DEST_W + IDX_W;
  localparam integer PEND_W = $clog2(2 * N + 1);
  localparam integer IMG_W = QN_F_FC_IMG_W;
  localparam integer IN_W = QN_F_FC_IN_W;
  localparam integer OUT_W = QN_F_FC_OUT_W;
  localparam integer WORD_INDEX_W = IN_W - 4;
  localparam integer ROW_WORDS_W = WORD_INDEX_W + 1;
  localparam integer OUT_WORDS_W = OUT_W - 2;
  localparam integer IMAGE_TILE_W = 2;
  localparam integer IMAGE_COUNT_W = IMG_W + 2;
  localparam integer NEURON_TILE_W = OUT_W - LOGN;
  localparam integer DISCARD_W = 2;
  localparam [DISCARD_W-1:0] DISCARDS = 2'd2;
  localparam integer WORD_CREDITS = 16;
  localparam integer WORD_CREDIT_W = $clog2(WORD_CREDITS + 1);
  localparam [WORD_CREDIT_W-1:0] WORD_CREDIT_FULL = WORD_CREDITS[WORD_CREDIT_W-1:0];
  localparam [CNT_W-1:0] N_COUNT = N[CNT_W-1:0];
  localparam [31:0] N_LAST = N - 1;
  localparam [OUT_W:0] ROWS_LAST = N_LAST[OUT_W:0];
  localparam [IMAGE_COUNT_W-1:0] COLS_LAST = N_LAST[IMAGE_COUNT_W-1:0];
  localparam [OUT_W:0] FP32_LANES = 8;
  localparam [FC_FEATURES_W-1:0] WORD_FEATURES = 16;
  localparam integer LANE_TILES_BF16 = (N >= 16) ? 1 : 16 / N;
  localparam integer LANE_TILES_FP32 = (N >= 8) ? 1 : 8 / N;
  localparam [FC_LANE_TILE_W-1:0] TILE_MASK_BF16 = LANE_TILES_BF16[1:0] - 2'd1;
  localparam [FC_LANE_TILE_W-1:0] TILE_MASK_FP32 = LANE_TILES_FP32[1:0] - 2'd1;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [CMD_W-1:0] start_cmd;
  input wire [TAG_W-1:0] start_tag;

  // command constants for the slot side
  output reg cst_fwd;
  output reg cst_acc;
  output reg cst_fp32;
  output reg [TAG_W-1:0] cst_tag;

  // records
  output reg rec_push;
  input wire rec_ready;
  output reg [REC_W-1:0] rec_data;
  output wire [1:0] bank_ready;

  // read returns, registered
  output reg ret_row_valid;
  output reg [IDX_W-1:0] ret_row_index;
  output reg ret_col_valid;
  output reg [FC_DEST_W-1:0] ret_col_dest;
  output reg [IDX_W-1:0] ret_col_index;
  output reg [2*WORD_W-1:0] ret_data;

  // preload words of FC_FWD, one block at a time
  output reg pre_loaded;
  output wire pre_more;
  output reg [CNT_W-1:0] pre_rows;
  output reg [CNT_W-1:0] pre_cols;
  output reg pre_upper;
  input wire pre_release;

  // partial-sum word credits of the writeback
  input wire wb_word_credit;

  // scratchpad ports DIST_A0 and DIST_A1
  input wire may_read;
  output reg [1:0] rd_req;
  output reg [2*AW-1:0] rd_addr;
  input wire [1:0] rd_gnt;
  input wire [1:0] rd_ret_valid;
  input wire rd_in_flight;
  input wire [2*WORD_W-1:0] rd_data;

  // buffer indices of the reads, carried by the grant record of qn_dist_read
  output wire [2*RD_TAG_W-1:0] rd_tag;
  input wire [2*RD_TAG_W-1:0] rd_ret_tag;

  output wire idle;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_SETUP = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_DRAIN = 2'd3;

  // command fields
  reg [1:0] state;
  reg [AW-1:0] f_a;
  reg [AW-1:0] f_b;
  reg [AW-1:0] f_c;
  reg [IMG_W-1:0] f_img;
  reg [IN_W-1:0] f_in;
  reg [OUT_W-1:0] f_out;

  // derived constants
  reg [ROW_WORDS_W-1:0] weight_row_words;
  reg [OUT_WORDS_W-1:0] out_row_words;
  reg [WORD_INDEX_W-1:0] final_word;
  reg [NEURON_TILE_W-1:0] final_neuron_tile;
  reg [IMAGE_TILE_W-1:0] final_image_tile;

  // verilator lint_off UNUSEDSIGNAL
  wire [IMAGE_COUNT_W-1:0] image_tiles = {2'b00, f_img} >> LOGN;
  wire [OUT_W-1:0] out_features = cst_fwd ? f_out : f_in;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (start) begin
      f_a      <= start_cmd[QN_F_ARR_A_LSB+:AW];
      f_b      <= start_cmd[QN_F_ARR_B_LSB+:AW];
      f_c      <= start_cmd[QN_F_ARR_C_LSB+:AW];
      f_img    <= start_cmd[QN_F_FC_IMG_LSB+:IMG_W];
      f_in     <= start_cmd[QN_F_FC_IN_LSB+:IN_W];
      f_out    <= start_cmd[QN_F_FC_OUT_LSB+:OUT_W];
      cst_fwd  <= start_cmd[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_FC_FWD;
      cst_acc  <= start_cmd[QN_F_ARR_ACC];
      cst_fp32 <= start_cmd[QN_F_ARR_FP32];
      cst_tag  <= start_tag;
    end
    if (state == S_SETUP) begin
      weight_row_words <= {1'b0, f_in[IN_W-1:4]} + 1'b1;
      out_row_words <= cst_fp32 ? {1'b0, out_features[OUT_W-1:3]} + 1'b1 :
          {2'b00, out_features[OUT_W-1:4]} + 1'b1;
      final_word <= f_in[IN_W-1:4];
      final_neuron_tile <= f_out[OUT_W-1:LOGN];
      final_image_tile <= image_tiles[IMAGE_TILE_W-1:0];
    end
  end

  // loop position of the next record
  reg [IMAGE_TILE_W-1:0] image_tile;
  reg [NEURON_TILE_W-1:0] neuron_tile;
  reg [WORD_INDEX_W-1:0] feature_word;
  reg [DISCARD_W-1:0] discards_left;
  reg stat_due;
  reg records_done;
  reg [AW-1:0] row_base;
  reg [AW-1:0] col_base;
  reg [AW-1:0] stat_base;
  reg [AW-1:0] out_base;

  wire last_word = (feature_word == final_word);
  wire last_neuron_tile = (neuron_tile == final_neuron_tile);
  wire last_image_tile = (image_tile == final_image_tile);

  // active rows and columns of the step
  wire [OUT_W:0] rows_left = {1'b0, f_out} - {1'b0, neuron_tile, {LOGN{1'b0}}};
  wire [IMAGE_COUNT_W-1:0] first_image =
      {{(IMAGE_COUNT_W - IMAGE_TILE_W) {1'b0}}, image_tile} << LOGN;
  wire [IMAGE_COUNT_W-1:0] cols_left = {2'b00, f_img} - first_image;
  wire [CNT_W-1:0] active_rows = (rows_left >= ROWS_LAST) ? N_COUNT : rows_left[CNT_W-1:0] + 1'b1;
  wire [CNT_W-1:0] active_cols = (cols_left >= COLS_LAST) ? N_COUNT : cols_left[CNT_W-1:0] + 1'b1;
  wire [N-1:0] row_mask = ~({N{1'b1}} << active_rows);
  wire [N-1:0] col_mask = ~({N{1'b1}} << active_cols);
  wire [FC_FEATURES_W-1:0] features = last_word ? {1'b0, f_in[3:0]} + 1'b1 : WORD_FEATURES;

  // output placement, image-major words of OUT + 1 (FC_FWD) or IN + 1 (FC_BWD) values
  wire [FC_LANE_TILE_W-1:0] tile_mask = cst_fp32 ? TILE_MASK_FP32 : TILE_MASK_BF16;
  wire [FC_LANE_TILE_W-1:0] lane_tile = neuron_tile[FC_LANE_TILE_W-1:0] & tile_mask;
  wire tile_complete = last_neuron_tile || (lane_tile == tile_mask);
  // verilator lint_off UNUSEDSIGNAL
  wire [OUT_W-1:0] first_neuron = {neuron_tile, {LOGN{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [AW-1:0] fwd_out_word = cst_fp32 ? {{(AW - OUT_W + 3) {1'b0}}, first_neuron[OUT_W-1:3]} :
      {{(AW - OUT_W + 4) {1'b0}}, first_neuron[OUT_W-1:4]};
  wire [AW-1:0] bwd_out_word = cst_fp32 ? {{(AW - WORD_INDEX_W - 1) {1'b0}}, feature_word, 1'b0} :
      {{(AW - WORD_INDEX_W) {1'b0}}, feature_word};
  wire fwd_two_words = (N == 16) && cst_fp32 && (rows_left >= FP32_LANES);
  // verilator lint_off UNUSEDSIGNAL
  wire [FC_STAT_LANE_W+1:0] stat_lane = {neuron_tile[1:0], 4'd0} >> (4 - LOGN);
  // verilator lint_on UNUSEDSIGNAL

  // next record
  reg [FC_KIND_W-1:0] next_kind;
  reg step_last;
  reg [REC_W-1:0] next_record;
  reg [PEND_W-1:0] next_pending;
  wire [PEND_W-1:0] rows_pending = {{(PEND_W - CNT_W) {1'b0}}, active_rows};
  wire [PEND_W-1:0] cols_pending = {{(PEND_W - CNT_W) {1'b0}}, active_cols};

  always @(*) begin
    step_last = 1'b0;
    if (discards_left != {DISCARD_W{1'b0}}) begin
      next_kind = FC_KIND_DISCARD;
    end else if (stat_due) begin
      next_kind = FC_KIND_STAT;
    end else begin
      next_kind = cst_fwd ? FC_KIND_FWD : FC_KIND_BWD;
      step_last = last_word && last_neuron_tile && last_image_tile;
    end

    next_record = {REC_W{1'b0}};
    next_record[FC_KIND+:FC_KIND_W] = next_kind;
    next_record[FC_ARM] = (discards_left == DISCARDS);
    next_record[FC_STEP_LAST] = step_last;
    next_record[FC_FINAL_WORD] = last_word;
    next_record[FC_FEATURES+:FC_FEATURES_W] = features;
    next_record[FC_ROW_MASK+:N] = row_mask;
    next_record[FC_COL_MASK+:N] = col_mask;
    next_record[FC_STAT_LANE+:FC_STAT_LANE_W] = stat_lane[FC_STAT_LANE_W-1:0];
    next_record[FC_ROW_COUNT+:FC_COUNT_W] = {{(FC_COUNT_W - CNT_W) {1'b0}}, active_rows};
    next_record[FC_COL_COUNT+:FC_COUNT_W] = {{(FC_COUNT_W - CNT_W) {1'b0}}, active_cols};
    next_record[FC_BASE+:AW] = out_base + (cst_fwd ? fwd_out_word : bwd_out_word);
    next_record[FC_WORDS+:FC_WORDS_W] = fwd_two_words ? 2'd2 : 2'd1;
    next_record[FC_LANE_TILE+:FC_LANE_TILE_W] = cst_fwd ? lane_tile : {FC_LANE_TILE_W{1'b0}};
    next_record[FC_COMPLETE] = tile_complete;
    next_record[FC_FIRST] = (neuron_tile == {NEURON_TILE_W{1'b0}});
    next_record[FC_GROUPS+:FC_GROUPS_W] = {1'b0, final_neuron_tile[1:0]};
    next_record[FC_STRIDE+:FC_STRIDE_W] = out_row_words;
    next_record[FC_COLUMN_LAST] = last_word && last_image_tile;

    case (next_kind)
      FC_KIND_FWD: next_pending = rows_pending + cols_pending;
      FC_KIND_BWD: next_pending = rows_pending;
      FC_KIND_STAT: next_pending = cols_pending;
      default: next_pending = {PEND_W{1'b0}};
    endcase
  end

  // port jobs of the current record
  reg [AW-1:0] row_job_addr;
  reg [ROW_WORDS_W-1:0] row_job_step;
  reg [CNT_W-1:0] row_job_left;
  reg [IDX_W-1:0] row_job_index;
  reg [AW-1:0] col_job_addr;
  reg [ROW_WORDS_W-1:0] col_job_step;
  reg [CNT_W-1:0] col_job_left;
  reg [IDX_W-1:0] col_job_index;
  reg fill_bank;
  reg [PEND_W-1:0] bank0_pending;
  reg [PEND_W-1:0] bank1_pending;

  wire jobs_free = (row_job_left == {CNT_W{1'b0}}) && (col_job_left == {CNT_W{1'b0}});
  // The record queue sees a push one cycle after the emit, so we emit at most every other cycle.
  wire emit = (state == S_RUN) && !records_done && rec_ready && !rec_push && jobs_free && may_read;
  wire emit_reads = emit && (next_kind != FC_KIND_DISCARD);
  wire emit_rows = emit_reads && (next_kind == FC_KIND_FWD || next_kind == FC_KIND_BWD);
  wire emit_cols = emit_reads && (next_kind == FC_KIND_FWD || next_kind == FC_KIND_STAT);

  assign bank_ready = {bank1_pending == {PEND_W{1'b0}}, bank0_pending == {PEND_W{1'b0}}};

  // stream of FP32 words at C
  reg stream_on;
  reg stream_open;
  reg pre_busy;
  reg [IMAGE_TILE_W-1:0] stream_image_tile;
  reg [NEURON_TILE_W-1:0] stream_neuron_tile;
  reg [CNT_W-1:0] stream_image;
  reg stream_half;
  reg [AW-1:0] stream_tile_addr;
  reg [AW-1:0] stream_addr;
  reg [PEND_W-1:0] stream_pending;
  reg [WORD_CREDIT_W-1:0] word_credit;

  wire [OUT_W:0] stream_rows_left = {1'b0, f_out} - {1'b0, stream_neuron_tile, {LOGN{1'b0}}};
  wire [IMAGE_COUNT_W-1:0] stream_first_image =
      {{(IMAGE_COUNT_W - IMAGE_TILE_W) {1'b0}}, stream_image_tile} << LOGN;
  wire [IMAGE_COUNT_W-1:0] stream_cols_left = {2'b00, f_img} - stream_first_image;
  wire [CNT_W-1:0] stream_cols = (stream_cols_left >= COLS_LAST) ? N_COUNT :
      stream_cols_left[CNT_W-1:0] + 1'b1;
  wire [CNT_W-1:0] stream_rows = (stream_rows_left >= ROWS_LAST) ? N_COUNT :
      stream_rows_left[CNT_W-1:0] + 1'b1;
  // verilator lint_off UNUSEDSIGNAL
  wire [OUT_W-1:0] stream_first_neuron = {stream_neuron_tile, {LOGN{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [AW-1:0] stream_out_word = cst_fwd ?
      {{(AW - OUT_W + 3) {1'b0}}, stream_first_neuron[OUT_W-1:3]} :
      {{(AW - NEURON_TILE_W - 1) {1'b0}}, stream_neuron_tile, 1'b0};
  wire stream_last_tile = cst_fwd ? (stream_neuron_tile == final_neuron_tile) :
      (stream_neuron_tile[WORD_INDEX_W-1:0] == final_word);
  wire stream_two_words = cst_fwd ? ((N == 16) && (stream_rows_left >= FP32_LANES)) :
      (!stream_last_tile || f_in[3]);
  wire stream_last_word = (stream_image == stream_cols - 1'b1) &&
      (stream_half || !stream_two_words);
  wire stream_room = cst_fwd ? (stream_open || !pre_busy) : (word_credit != {WORD_CREDIT_W{1'b0}});
  wire stream_want = stream_on && stream_room;
  wire stream_end = stream_last_word && stream_last_tile && (stream_image_tile == final_image_tile);

  // port arbitration, record reads ahead of the stream
  wire row_want = (row_job_left != {CNT_W{1'b0}});
  wire col_job_want = (col_job_left != {CNT_W{1'b0}});
  wire stream_turn = !col_job_want;
  wire port1_want = col_job_want || stream_want;
  wire [1:0] load_req = {port1_want && (!rd_req[1] || rd_gnt[1]),
      row_want && (!rd_req[0] || rd_gnt[0])} & {2{may_read}};
  wire stream_take = load_req[1] && stream_turn;
  wire col_job_take = load_req[1] && !stream_turn;

  // buffer indices of the requested reads
  reg [FC_DEST_W-1:0] col_req_dest;
  reg [IDX_W-1:0] row_req_index;
  reg [IDX_W-1:0] col_req_index;

  wire reads_idle = jobs_free && !stream_on && (rd_req == 2'b00) && !rd_in_flight &&
      !ret_row_valid && !ret_col_valid && !pre_busy;

  assign idle = (state == S_IDLE) || ((state == S_DRAIN) && reads_idle);
  assign pre_more = stream_on;

  // loop advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= S_IDLE;
      image_tile <= {IMAGE_TILE_W{1'b0}};
      neuron_tile <= {NEURON_TILE_W{1'b0}};
      feature_word <= {WORD_INDEX_W{1'b0}};
      discards_left <= {DISCARD_W{1'b0}};
      stat_due <= 1'b0;
      records_done <= 1'b0;
      rec_push <= 1'b0;
    end else begin
      rec_push <= emit;
      case (state)
        S_IDLE: begin
          if (start) state <= S_SETUP;
        end
        S_SETUP: begin
          state <= S_RUN;
          image_tile <= {IMAGE_TILE_W{1'b0}};
          neuron_tile <= {NEURON_TILE_W{1'b0}};
          feature_word <= {WORD_INDEX_W{1'b0}};
          discards_left <= (cst_fwd && cst_acc) ? DISCARDS : {DISCARD_W{1'b0}};
          stat_due <= !cst_fwd;
          records_done <= 1'b0;
        end
        S_RUN: begin
          if (records_done) begin
            state <= S_DRAIN;
          end else if (emit) begin
            if (discards_left != {DISCARD_W{1'b0}}) begin
              discards_left <= discards_left - 1'b1;
            end else if (stat_due) begin
              stat_due <= 1'b0;
            end else if (cst_fwd) begin
              feature_word <= last_word ? {WORD_INDEX_W{1'b0}} : feature_word + 1'b1;
              if (last_word) begin
                neuron_tile <= last_neuron_tile ? {NEURON_TILE_W{1'b0}} : neuron_tile + 1'b1;
                if (last_neuron_tile) image_tile <= image_tile + 1'b1;
              end
              if (step_last) records_done <= 1'b1;
            end else begin
              // neuron groups innermost, so the writeback gets every group of a word together
              neuron_tile <= last_neuron_tile ? {NEURON_TILE_W{1'b0}} : neuron_tile + 1'b1;
              stat_due <= (final_neuron_tile != {NEURON_TILE_W{1'b0}}) ||
                  (last_neuron_tile && last_word);
              if (last_neuron_tile) begin
                feature_word <= last_word ? {WORD_INDEX_W{1'b0}} : feature_word + 1'b1;
                if (last_word) image_tile <= image_tile + 1'b1;
              end
              if (step_last) records_done <= 1'b1;
            end
          end
        end
        default: begin
          if (reads_idle) state <= S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (emit) rec_data <= next_record;
  end

  // running addresses
  wire [AW-1:0] weight_tile_step = {{(AW - ROW_WORDS_W) {1'b0}}, weight_row_words} << LOGN;
  wire [AW-1:0] out_tile_step = {{(AW - OUT_WORDS_W) {1'b0}}, out_row_words} << LOGN;
  wire [AW-1:0] word_offset = {{(AW - WORD_INDEX_W) {1'b0}}, feature_word};

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      row_base  <= f_a;
      col_base  <= f_b;
      stat_base <= f_b;
      out_base  <= f_c;
    end else if (emit && (next_kind == FC_KIND_FWD || next_kind == FC_KIND_BWD)) begin
      if (cst_fwd) begin
        if (last_word) begin
          row_base <= last_neuron_tile ? f_a : row_base + weight_tile_step;
          if (last_neuron_tile) begin
            col_base <= col_base + weight_tile_step;
            out_base <= out_base + out_tile_step;
          end
        end
      end else begin
        row_base <= last_neuron_tile ? f_a : row_base + weight_tile_step;
        if (last_neuron_tile && last_word) begin
          stat_base <= stat_base + {{(AW - CNT_W) {1'b0}}, N_COUNT};
          out_base  <= out_base + out_tile_step;
        end
      end
    end
  end

  // jobs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_job_left <= {CNT_W{1'b0}};
      col_job_left <= {CNT_W{1'b0}};
      fill_bank <= 1'b0;
    end else begin
      if (emit) fill_bank <= !fill_bank;
      if (emit_rows) row_job_left <= active_rows;
      else if (load_req[0]) row_job_left <= row_job_left - 1'b1;
      if (emit_cols) col_job_left <= active_cols;
      else if (col_job_take) col_job_left <= col_job_left - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      row_job_addr <= row_base + word_offset;
      row_job_step <= weight_row_words;
      row_job_index <= {fill_bank, {LOGN{1'b0}}};
      col_job_addr <= (next_kind == FC_KIND_STAT) ? stat_base : col_base + word_offset;
      col_job_step  <= (next_kind == FC_KIND_STAT) ? {{(ROW_WORDS_W - 1) {1'b0}}, 1'b1} :
          weight_row_words;
      col_job_index <= {fill_bank, {LOGN{1'b0}}};
    end else begin
      if (load_req[0]) begin
        row_job_addr  <= row_job_addr + {{(AW - ROW_WORDS_W) {1'b0}}, row_job_step};
        row_job_index <= row_job_index + 1'b1;
      end
      if (col_job_take) begin
        col_job_addr  <= col_job_addr + {{(AW - ROW_WORDS_W) {1'b0}}, col_job_step};
        col_job_index <= col_job_index + 1'b1;
      end
    end
  end

  // Bank fill counts drop when the word is registered for the slot side, so a bank reads as
  // ready only once its last word sits in the buffer.
  wire ret_col_fill = (ret_col_dest == FC_DEST_COL) && ret_col_valid;
  wire ret_row_upper = ret_row_index[IDX_W-1];
  wire ret_col_upper = ret_col_index[IDX_W-1];
  wire [PEND_W-1:0] bank0_filled = {{(PEND_W - 1) {1'b0}}, ret_row_valid && !ret_row_upper} +
      {{(PEND_W - 1) {1'b0}}, ret_col_fill && !ret_col_upper};
  wire [PEND_W-1:0] bank1_filled = {{(PEND_W - 1) {1'b0}}, ret_row_valid && ret_row_upper} +
      {{(PEND_W - 1) {1'b0}}, ret_col_fill && ret_col_upper};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank0_pending <= {PEND_W{1'b0}};
      bank1_pending <= {PEND_W{1'b0}};
    end else begin
      bank0_pending <= bank0_pending - bank0_filled;
      bank1_pending <= bank1_pending - bank1_filled;
      if (emit && !fill_bank) bank0_pending <= next_pending;
      if (emit && fill_bank) bank1_pending <= next_pending;
    end
  end

  // request registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req <= 2'b00;
    end else begin
      if (load_req[0]) rd_req[0] <= 1'b1;
      else if (rd_gnt[0]) rd_req[0] <= 1'b0;
      if (load_req[1]) rd_req[1] <= 1'b1;
      else if (rd_gnt[1]) rd_req[1] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_req[0]) begin
      rd_addr[0+:AW] <= row_job_addr;
      row_req_index  <= row_job_index;
    end
    if (load_req[1]) begin
      rd_addr[AW+:AW] <= stream_turn ?
          stream_addr + stream_out_word + {{(AW - 1) {1'b0}}, stream_half} : col_job_addr;
      col_req_dest <= stream_turn ? (cst_fwd ? FC_DEST_PRE : FC_DEST_WORD) : FC_DEST_COL;
      col_req_index <= stream_turn ? {stream_image[LOGN-1:0], stream_half} : col_job_index;
    end
  end

  // Stream units are blocks for FC_FWD and output word columns for FC_BWD. A FC_FWD unit waits
  // until the slot side has used the previous one, a FC_BWD word waits for a writeback credit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_on      <= 1'b0;
      stream_open    <= 1'b0;
      pre_busy       <= 1'b0;
      pre_loaded     <= 1'b0;
      stream_pending <= {PEND_W{1'b0}};
      word_credit    <= WORD_CREDIT_FULL;
    end else begin
      word_credit <= word_credit - {{(WORD_CREDIT_W - 1) {1'b0}}, stream_take && !cst_fwd} +
          {{(WORD_CREDIT_W - 1) {1'b0}}, wb_word_credit};
      if (state == S_SETUP) stream_on <= cst_acc;
      else if (stream_take && stream_end) stream_on <= 1'b0;
      if (stream_take && cst_fwd) stream_open <= !stream_last_word;
      if (stream_take && cst_fwd) pre_busy <= 1'b1;
      else if (pre_release) pre_busy <= 1'b0;
      stream_pending <= stream_pending + {{(PEND_W - 1) {1'b0}}, stream_take && cst_fwd} -
          {{(PEND_W - 1) {1'b0}}, ret_col_valid && ret_col_dest == FC_DEST_PRE};
      if (pre_release) pre_loaded <= 1'b0;
      else if (pre_busy && !stream_open && stream_pending == {PEND_W{1'b0}}) pre_loaded <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      stream_image_tile <= {IMAGE_TILE_W{1'b0}};
      stream_neuron_tile    <= {NEURON_TILE_W{1'b0}};
      stream_image    <= {CNT_W{1'b0}};
      stream_half    <= 1'b0;
      stream_tile_addr <= f_c;
      stream_addr  <= f_c;
    end else if (stream_take) begin
      if (stream_two_words && !stream_half) begin
        stream_half <= 1'b1;
      end else begin
        stream_half <= 1'b0;
        if (stream_last_word) begin
          stream_image <= {CNT_W{1'b0}};
          if (stream_last_tile) begin
            stream_neuron_tile    <= {NEURON_TILE_W{1'b0}};
            stream_image_tile <= stream_image_tile + 1'b1;
            stream_tile_addr <= stream_tile_addr + out_tile_step;
            stream_addr  <= stream_tile_addr + out_tile_step;
          end else begin
            stream_neuron_tile <= stream_neuron_tile + 1'b1;
            stream_addr <= stream_tile_addr;
          end
        end else begin
          stream_image <= stream_image + 1'b1;
          stream_addr  <= stream_addr + {{(AW - OUT_WORDS_W) {1'b0}}, out_row_words};
        end
      end
    end
    if (stream_take && cst_fwd && stream_image == {CNT_W{1'b0}} && !stream_half) begin
      pre_rows  <= stream_rows;
      pre_cols  <= stream_cols;
      pre_upper <= (N < 8) && stream_neuron_tile[0];
    end
  end

  assign rd_tag = {col_req_dest, col_req_index, {FC_DEST_W{1'b0}}, row_req_index};

  // returns
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_row_valid <= 1'b0;
      ret_col_valid <= 1'b0;
    end else begin
      ret_row_valid <= rd_ret_valid[0];
      ret_col_valid <= rd_ret_valid[1];
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  wire [FC_DEST_W-1:0] unused_row_dest = rd_ret_tag[IDX_W+:FC_DEST_W];
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    ret_row_index <= rd_ret_tag[0+:IDX_W];
    ret_col_dest  <= rd_ret_tag[RD_TAG_W+IDX_W+:FC_DEST_W];
    ret_col_index <= rd_ret_tag[RD_TAG_W+:IDX_W];
    ret_data      <= rd_data;
  end

endmodule
