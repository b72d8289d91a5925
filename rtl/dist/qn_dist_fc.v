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
    input wire clk,
    input wire rst_n,

    input wire             start,
    input wire [CMD_W-1:0] start_cmd,
    input wire [TAG_W-1:0] start_tag,

    // command constants for the slot side
    output reg             cst_fwd,
    output reg             cst_acc,
    output reg             cst_fp32,
    output reg [TAG_W-1:0] cst_tag,

    // records
    output reg              rec_push,
    input  wire             rec_ready,
    output reg  [REC_W-1:0] rec_data,
    output wire [      1:0] bank_ready,

    // read returns, registered
    output reg                    ret_row_valid,
    output reg  [$clog2(2*N)-1:0] ret_row_index,
    output reg                    ret_col_valid,
    output reg  [            1:0] ret_col_dest,
    output reg  [$clog2(2*N)-1:0] ret_col_index,
    output reg  [ 2*WORD_W-1:0]   ret_data,

    // preload words of FC_FWD, one block at a time
    output reg                   pre_loaded,
    output wire                  pre_more,
    output reg [$clog2(N+1)-1:0] pre_rows,
    output reg [$clog2(N+1)-1:0] pre_cols,
    output reg                   pre_upper,
    input  wire                  pre_release,

    // partial-sum word credits of the writeback
    input wire wb_word_credit,

    // scratchpad ports DIST_A0 and DIST_A1
    input  wire                may_read,
    output reg  [         1:0] rd_req,
    output reg  [    2*AW-1:0] rd_addr,
    input  wire [         1:0] rd_gnt,
    input  wire [2*WORD_W-1:0] rd_data,

    output wire idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer LOGN = $clog2(N);
  localparam integer CNT_W = $clog2(N + 1);
  localparam integer IDX_W = $clog2(2 * N);
  localparam integer PEND_W = $clog2(2 * N + 1);
  localparam integer MT_W = 10 - LOGN;
  localparam integer WORD_CREDITS = 16;
  localparam integer WCRED_W = $clog2(WORD_CREDITS + 1);
  localparam [WCRED_W-1:0] WCRED_FULL = WORD_CREDITS[WCRED_W-1:0];
  localparam [CNT_W-1:0] CNT_N = N[CNT_W-1:0];
  localparam [31:0] N_M1 = N - 1;
  localparam [10:0] ROW_FULL = N_M1[10:0];
  localparam [5:0] COL_FULL = N_M1[5:0];
  localparam integer LANE_TILES_BF16 = (N >= 16) ? 1 : 16 / N;
  localparam integer LANE_TILES_FP32 = (N >= 8) ? 1 : 8 / N;
  localparam [1:0] TILE_MASK_BF16 = LANE_TILES_BF16[1:0] - 2'd1;
  localparam [1:0] TILE_MASK_FP32 = LANE_TILES_FP32[1:0] - 2'd1;

  // record kinds
  localparam [1:0] K_FWD = 2'd0;
  localparam [1:0] K_BWD = 2'd1;
  localparam [1:0] K_STAT = 2'd2;
  localparam [1:0] K_DISC = 2'd3;

  // return destinations of port 1
  localparam [1:0] D_COL = 2'd0;
  localparam [1:0] D_PRE = 2'd1;
  localparam [1:0] D_WORD = 2'd2;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_SETUP = 2'd1;
  localparam [1:0] S_RUN = 2'd2;
  localparam [1:0] S_DRAIN = 2'd3;

  // command fields
  reg  [     1:0] state;
  reg  [  AW-1:0] f_a;
  reg  [  AW-1:0] f_b;
  reg  [  AW-1:0] f_c;
  reg  [     3:0] f_img;
  reg  [     9:0] f_in;
  reg  [     9:0] f_out;

  // derived constants
  reg  [     6:0] c_rw;
  reg  [     7:0] c_rc;
  reg  [     5:0] c_last_k;
  reg  [MT_W-1:0] c_last_m;
  reg  [     1:0] c_last_nt;


  // verilator lint_off UNUSEDSIGNAL
  wire [          3:0] img_tiles = f_img >> LOGN;
  wire [          9:0] out_span = cst_fwd ? f_out : f_in;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    if (start) begin
      f_a      <= start_cmd[QN_F_ARR_A_LSB+:AW];
      f_b      <= start_cmd[QN_F_ARR_B_LSB+:AW];
      f_c      <= start_cmd[QN_F_ARR_C_LSB+:AW];
      f_img    <= start_cmd[QN_F_FC_IMG_LSB+:QN_F_FC_IMG_W];
      f_in     <= start_cmd[QN_F_FC_IN_LSB+:QN_F_FC_IN_W];
      f_out    <= start_cmd[QN_F_FC_OUT_LSB+:QN_F_FC_OUT_W];
      cst_fwd  <= start_cmd[QN_F_OP_LSB+:QN_F_OP_W] == QN_OP_FC_FWD;
      cst_acc  <= start_cmd[QN_F_ARR_ACC];
      cst_fp32 <= start_cmd[QN_F_ARR_FP32];
      cst_tag  <= start_tag;
    end
    if (state == S_SETUP) begin
      c_rw      <= {1'b0, f_in[9:4]} + 7'd1;
      c_rc      <= cst_fp32 ? {1'b0, out_span[9:3]} + 8'd1 : {2'b00, out_span[9:4]} + 8'd1;
      c_last_k  <= f_in[9:4];
      c_last_m  <= f_out[9:LOGN];
      c_last_nt <= img_tiles[1:0];
    end
  end

  // loop position of the next record
  reg  [          1:0] nt;
  reg  [     MT_W-1:0] m;
  reg  [          5:0] k;
  reg  [          1:0] disc_left;
  reg                  stat_due;
  reg                  recs_done;
  reg  [       AW-1:0] row_base;
  reg  [       AW-1:0] col_base;
  reg  [       AW-1:0] stat_base;
  reg  [       AW-1:0] out_base;

  wire                 last_k = (k == c_last_k);
  wire                 last_m = (m == c_last_m);
  wire                 last_nt = (nt == c_last_nt);

  // active rows and columns of the step
  wire [         10:0] row_rem = {1'b0, f_out} - {1'b0, m, {LOGN{1'b0}}};
  wire [          5:0] nt_first = {4'd0, nt} << LOGN;
  wire [          5:0] col_rem = {2'b00, f_img} - nt_first;
  wire [    CNT_W-1:0] rows_in = (row_rem >= ROW_FULL) ? CNT_N : row_rem[CNT_W-1:0] + 1'b1;
  wire [    CNT_W-1:0] cols_in = (col_rem >= COL_FULL) ? CNT_N : col_rem[CNT_W-1:0] + 1'b1;
  wire [        N-1:0] rows_mask = ~({N{1'b1}} << rows_in);
  wire [        N-1:0] cols_mask = ~({N{1'b1}} << cols_in);
  wire [          4:0] feats = last_k ? {1'b0, f_in[3:0]} + 5'd1 : 5'd16;

  // output placement, image-major words of OUT + 1 (FC_FWD) or IN + 1 (FC_BWD) values
  wire [          1:0] lane_tile = m[1:0] & (cst_fp32 ? TILE_MASK_FP32 : TILE_MASK_BF16);
  wire                 tile_complete = last_m || (lane_tile == (cst_fp32 ? TILE_MASK_FP32 : TILE_MASK_BF16));
  // verilator lint_off UNUSEDSIGNAL
  wire [          9:0] m_scaled = {m, {LOGN{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [       AW-1:0] fwd_col_word = cst_fp32 ? {{(AW - 7) {1'b0}}, m_scaled[9:3]} : {{(AW - 6) {1'b0}}, m_scaled[9:4]};
  wire [       AW-1:0] bwd_col_word = cst_fp32 ? {{(AW - 7) {1'b0}}, k, 1'b0} : {{(AW - 6) {1'b0}}, k};
  wire                 fwd_two_words = (N == 16) && cst_fp32 && (row_rem >= 11'd8);
  // verilator lint_off UNUSEDSIGNAL
  wire [          5:0] stat_lane = {m[1:0], 4'd0} >> (4 - LOGN);
  // verilator lint_on UNUSEDSIGNAL

  // next record, fields as decoded in qn_dist_fc_slot
  reg  [          1:0] kind_next;
  reg                  step_last;
  reg  [  REC_W-1:0]   rec_next;
  reg  [   PEND_W-1:0] pend_next;

  always @(*) begin
    step_last = 1'b0;
    if (disc_left != 2'd0) begin
      kind_next = K_DISC;
    end else if (stat_due) begin
      kind_next = K_STAT;
    end else begin
      kind_next = cst_fwd ? K_FWD : K_BWD;
      step_last = last_k && last_m && last_nt;
    end
    rec_next = {REC_W{1'b0}};
    rec_next[1:0] = kind_next;
    rec_next[2] = (disc_left == 2'd2);
    rec_next[3] = step_last;
    rec_next[4] = last_k;
    rec_next[9:5] = feats;
    rec_next[10+:N] = rows_mask;
    rec_next[10+N+:N] = cols_mask;
    rec_next[10+2*N+:4] = stat_lane[3:0];
    rec_next[14+2*N+:5] = {{(5 - CNT_W) {1'b0}}, rows_in};
    rec_next[19+2*N+:5] = {{(5 - CNT_W) {1'b0}}, cols_in};
    rec_next[24+2*N+:AW] = out_base + (cst_fwd ? fwd_col_word : bwd_col_word);
    rec_next[24+2*N+AW+:2] = fwd_two_words ? 2'd2 : 2'd1;
    rec_next[26+2*N+AW+:2] = cst_fwd ? lane_tile : 2'd0;
    rec_next[28+2*N+AW] = tile_complete;
    rec_next[29+2*N+AW] = (m == {MT_W{1'b0}});
    rec_next[30+2*N+AW+:3] = {1'b0, c_last_m[1:0]};
    rec_next[33+2*N+AW+:8] = c_rc;
    rec_next[41+2*N+AW] = last_k && last_nt;
    case (kind_next)
      K_FWD:   pend_next = {{(PEND_W - CNT_W) {1'b0}}, rows_in} + {{(PEND_W - CNT_W) {1'b0}}, cols_in};
      K_BWD:   pend_next = {{(PEND_W - CNT_W) {1'b0}}, rows_in};
      K_STAT:  pend_next = {{(PEND_W - CNT_W) {1'b0}}, cols_in};
      default: pend_next = {PEND_W{1'b0}};
    endcase
  end

  // port jobs of the current record
  reg  [       AW-1:0] job0_addr;
  reg  [          6:0] job0_step;
  reg  [    CNT_W-1:0] job0_left;
  reg  [    IDX_W-1:0] job0_index;
  reg  [       AW-1:0] job1_addr;
  reg  [          6:0] job1_step;
  reg  [    CNT_W-1:0] job1_left;
  reg  [    IDX_W-1:0] job1_index;
  reg                  tail_bank;
  reg  [   PEND_W-1:0] pend_0;
  reg  [   PEND_W-1:0] pend_1;

  wire                 jobs_free = (job0_left == {CNT_W{1'b0}}) && (job1_left == {CNT_W{1'b0}});
  // The record queue sees a push one cycle after the emit, so we emit at most every other cycle.
  wire                 emit = (state == S_RUN) && !recs_done && rec_ready && !rec_push && jobs_free && may_read;
  wire                 emit_reads = emit && (kind_next != K_DISC);

  assign bank_ready = {pend_1 == {PEND_W{1'b0}}, pend_0 == {PEND_W{1'b0}}};

  // stream of FP32 words at C
  reg                  s_on;
  reg                  s_open;
  reg                  pre_busy;
  reg  [          1:0] s_nt;
  reg  [     MT_W-1:0] s_m;
  reg  [    CNT_W-1:0] s_c;
  reg                  s_h;
  reg  [       AW-1:0] s_tile;
  reg  [       AW-1:0] s_img;
  reg  [   PEND_W-1:0] s_pend;
  reg  [  WCRED_W-1:0] word_credit;

  wire [         10:0] s_row_rem = {1'b0, f_out} - {1'b0, s_m, {LOGN{1'b0}}};
  wire [          5:0] s_nt_first = {4'd0, s_nt} << LOGN;
  wire [          5:0] s_col_rem = {2'b00, f_img} - s_nt_first;
  wire [    CNT_W-1:0] s_cols = (s_col_rem >= COL_FULL) ? CNT_N : s_col_rem[CNT_W-1:0] + 1'b1;
  wire [    CNT_W-1:0] s_rows = (s_row_rem >= ROW_FULL) ? CNT_N : s_row_rem[CNT_W-1:0] + 1'b1;
  // verilator lint_off UNUSEDSIGNAL
  wire [          9:0] s_m_scaled = {s_m, {LOGN{1'b0}}};
  // verilator lint_on UNUSEDSIGNAL
  wire [       AW-1:0] s_col = cst_fwd ? {{(AW - 7) {1'b0}}, s_m_scaled[9:3]} : {{(AW - MT_W - 1) {1'b0}}, s_m, 1'b0};
  wire                 s_last_m = cst_fwd ? (s_m == c_last_m) : (s_m[5:0] == c_last_k);
  wire                 s_two = cst_fwd ? ((N == 16) && (s_row_rem >= 11'd8)) : (!s_last_m || f_in[3]);
  wire                 s_last_word = (s_c == s_cols - 1'b1) && (s_h || !s_two);
  wire                 s_room = cst_fwd ? (s_open || !pre_busy) : (word_credit != {WCRED_W{1'b0}});
  wire                 s_want = s_on && s_room;

  // port arbitration, record reads ahead of the stream
  wire                 want0 = (job0_left != {CNT_W{1'b0}});
  wire                 want1_job = (job1_left != {CNT_W{1'b0}});
  wire                 stream_turn = !want1_job;
  wire                 want1 = want1_job || s_want;
  wire [          1:0] load_req = {want1 && (!rd_req[1] || rd_gnt[1]), want0 && (!rd_req[0] || rd_gnt[0])} &
      {2{may_read}};
  wire                 s_take = load_req[1] && stream_turn;
  wire                 job1_take = load_req[1] && !stream_turn;

  // returns at the fixed read latency
  reg  [QN_SPAD_RD_LAT-1:0] on_pipe0;
  reg  [QN_SPAD_RD_LAT-1:0] on_pipe1;
  reg  [    IDX_W-1:0] idx_pipe0 [0:QN_SPAD_RD_LAT-1];
  reg  [    IDX_W+1:0] idx_pipe1 [0:QN_SPAD_RD_LAT-1];
  reg  [          1:0] req_dest1;
  reg  [    IDX_W-1:0] req_index0;
  reg  [    IDX_W-1:0] req_index1;

  wire                 idle_reads = jobs_free && !s_on && (rd_req == 2'b00) && (on_pipe0 == {QN_SPAD_RD_LAT{1'b0}}) &&
      (on_pipe1 == {QN_SPAD_RD_LAT{1'b0}}) && !ret_row_valid && !ret_col_valid && !pre_busy;

  assign idle = (state == S_IDLE) || ((state == S_DRAIN) && idle_reads);
  assign pre_more = s_on;

  // loop advance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= S_IDLE;
      nt        <= 2'd0;
      m         <= {MT_W{1'b0}};
      k         <= 6'd0;
      disc_left <= 2'd0;
      stat_due  <= 1'b0;
      recs_done <= 1'b0;
      rec_push  <= 1'b0;
    end else begin
      rec_push <= emit;
      case (state)
        S_IDLE: begin
          if (start) state <= S_SETUP;
        end
        S_SETUP: begin
          state     <= S_RUN;
          nt        <= 2'd0;
          m         <= {MT_W{1'b0}};
          k         <= 6'd0;
          disc_left <= (cst_fwd && cst_acc) ? 2'd2 : 2'd0;
          stat_due  <= !cst_fwd;
          recs_done <= 1'b0;
        end
        S_RUN: begin
          if (recs_done) begin
            state <= S_DRAIN;
          end else if (emit) begin
            if (disc_left != 2'd0) begin
              disc_left <= disc_left - 2'd1;
            end else if (stat_due) begin
              stat_due <= 1'b0;
            end else if (cst_fwd) begin
              k <= last_k ? 6'd0 : k + 6'd1;
              if (last_k) begin
                m <= last_m ? {MT_W{1'b0}} : m + 1'b1;
                if (last_m) nt <= nt + 2'd1;
              end
              if (step_last) recs_done <= 1'b1;
            end else begin
              // neuron groups innermost, so the writeback gets every group of a word together
              m <= last_m ? {MT_W{1'b0}} : m + 1'b1;
              stat_due <= (c_last_m != {MT_W{1'b0}}) || (last_m && last_k);
              if (last_m) begin
                k <= last_k ? 6'd0 : k + 6'd1;
                if (last_k) nt <= nt + 2'd1;
              end
              if (step_last) recs_done <= 1'b1;
            end
          end
        end
        default: begin
          if (idle_reads) state <= S_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (emit) rec_data <= rec_next;
  end

  // running addresses
  wire [AW-1:0] rw_tile = {{(AW - 7) {1'b0}}, c_rw} << LOGN;
  wire [AW-1:0] rc_tile = {{(AW - 8) {1'b0}}, c_rc} << LOGN;

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      row_base  <= f_a;
      col_base  <= f_b;
      stat_base <= f_b;
      out_base  <= f_c;
    end else if (emit && (kind_next == K_FWD || kind_next == K_BWD)) begin
      if (cst_fwd) begin
        if (last_k) begin
          row_base <= last_m ? f_a : row_base + rw_tile;
          if (last_m) begin
            col_base <= col_base + rw_tile;
            out_base <= out_base + rc_tile;
          end
        end
      end else begin
        row_base <= last_m ? f_a : row_base + rw_tile;
        if (last_m && last_k) begin
          stat_base <= stat_base + {{(AW - CNT_W) {1'b0}}, CNT_N};
          out_base  <= out_base + rc_tile;
        end
      end
    end
  end

  // jobs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job0_left <= {CNT_W{1'b0}};
      job1_left <= {CNT_W{1'b0}};
      tail_bank <= 1'b0;
    end else begin
      if (emit) tail_bank <= !tail_bank;
      if (emit_reads && (kind_next == K_FWD || kind_next == K_BWD)) job0_left <= rows_in;
      else if (load_req[0]) job0_left <= job0_left - 1'b1;
      if (emit_reads && (kind_next == K_FWD || kind_next == K_STAT)) job1_left <= cols_in;
      else if (job1_take) job1_left <= job1_left - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      job0_addr  <= row_base + {{(AW - 6) {1'b0}}, k};
      job0_step  <= c_rw;
      job0_index <= {tail_bank, {LOGN{1'b0}}};
      job1_addr  <= (kind_next == K_STAT) ? stat_base : col_base + {{(AW - 6) {1'b0}}, k};
      job1_step  <= (kind_next == K_STAT) ? 7'd1 : c_rw;
      job1_index <= {tail_bank, {LOGN{1'b0}}};
    end else begin
      if (load_req[0]) begin
        job0_addr  <= job0_addr + {{(AW - 7) {1'b0}}, job0_step};
        job0_index <= job0_index + 1'b1;
      end
      if (job1_take) begin
        job1_addr  <= job1_addr + {{(AW - 7) {1'b0}}, job1_step};
        job1_index <= job1_index + 1'b1;
      end
    end
  end

  // Bank fill counts drop when the word is registered for the slot side, so a bank reads as
  // ready only once its last word sits in the buffer.
  wire ret_col_bank = (ret_col_dest == D_COL) && ret_col_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_0 <= {PEND_W{1'b0}};
      pend_1 <= {PEND_W{1'b0}};
    end else begin
      pend_0 <= pend_0 - {{(PEND_W - 1) {1'b0}}, ret_row_valid && !ret_row_index[IDX_W-1]}
          - {{(PEND_W - 1) {1'b0}}, ret_col_bank && !ret_col_index[IDX_W-1]};
      pend_1 <= pend_1 - {{(PEND_W - 1) {1'b0}}, ret_row_valid && ret_row_index[IDX_W-1]}
          - {{(PEND_W - 1) {1'b0}}, ret_col_bank && ret_col_index[IDX_W-1]};
      if (emit && !tail_bank) pend_0 <= pend_next;
      if (emit && tail_bank) pend_1 <= pend_next;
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
      rd_addr[0+:AW] <= job0_addr;
      req_index0     <= job0_index;
    end
    if (load_req[1]) begin
      rd_addr[AW+:AW] <= stream_turn ? s_img + s_col + {{(AW - 1) {1'b0}}, s_h} : job1_addr;
      req_dest1       <= stream_turn ? (cst_fwd ? D_PRE : D_WORD) : D_COL;
      req_index1      <= stream_turn ? {s_c[LOGN-1:0], s_h} : job1_index;
    end
  end

  // Stream units are blocks for FC_FWD and output word columns for FC_BWD. A FC_FWD unit waits
  // until the slot side has used the previous one, a FC_BWD word waits for a writeback credit.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_on        <= 1'b0;
      s_open      <= 1'b0;
      pre_busy    <= 1'b0;
      pre_loaded  <= 1'b0;
      s_pend      <= {PEND_W{1'b0}};
      word_credit <= WCRED_FULL;
    end else begin
      word_credit <= word_credit - {{(WCRED_W - 1) {1'b0}}, s_take && !cst_fwd} +
          {{(WCRED_W - 1) {1'b0}}, wb_word_credit};
      if (state == S_SETUP) s_on <= cst_acc;
      else if (s_take && s_last_word && s_last_m && (s_nt == c_last_nt)) s_on <= 1'b0;
      if (s_take && cst_fwd) s_open <= !s_last_word;
      if (s_take && cst_fwd) pre_busy <= 1'b1;
      else if (pre_release) pre_busy <= 1'b0;
      s_pend <= s_pend + {{(PEND_W - 1) {1'b0}}, s_take && cst_fwd} -
          {{(PEND_W - 1) {1'b0}}, ret_col_valid && ret_col_dest == D_PRE};
      if (pre_release) pre_loaded <= 1'b0;
      else if (pre_busy && !s_open && s_pend == {PEND_W{1'b0}}) pre_loaded <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (state == S_SETUP) begin
      s_nt   <= 2'd0;
      s_m    <= {MT_W{1'b0}};
      s_c    <= {CNT_W{1'b0}};
      s_h    <= 1'b0;
      s_tile <= f_c;
      s_img  <= f_c;
    end else if (s_take) begin
      if (s_two && !s_h) begin
        s_h <= 1'b1;
      end else begin
        s_h <= 1'b0;
        if (s_last_word) begin
          s_c <= {CNT_W{1'b0}};
          if (s_last_m) begin
            s_m    <= {MT_W{1'b0}};
            s_nt   <= s_nt + 2'd1;
            s_tile <= s_tile + rc_tile;
            s_img  <= s_tile + rc_tile;
          end else begin
            s_m   <= s_m + 1'b1;
            s_img <= s_tile;
          end
        end else begin
          s_c   <= s_c + 1'b1;
          s_img <= s_img + {{(AW - 8) {1'b0}}, c_rc};
        end
      end
    end
    if (s_take && cst_fwd && s_c == {CNT_W{1'b0}} && !s_h) begin
      pre_rows  <= s_rows;
      pre_cols  <= s_cols;
      pre_upper <= (N < 8) && s_m[0];
    end
  end

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_pipe0      <= {QN_SPAD_RD_LAT{1'b0}};
      on_pipe1      <= {QN_SPAD_RD_LAT{1'b0}};
      ret_row_valid <= 1'b0;
      ret_col_valid <= 1'b0;
    end else begin
      on_pipe0      <= {on_pipe0[QN_SPAD_RD_LAT-2:0], rd_req[0] && rd_gnt[0]};
      on_pipe1      <= {on_pipe1[QN_SPAD_RD_LAT-2:0], rd_req[1] && rd_gnt[1]};
      ret_row_valid <= on_pipe0[QN_SPAD_RD_LAT-1];
      ret_col_valid <= on_pipe1[QN_SPAD_RD_LAT-1];
    end
  end

  always @(posedge clk) begin
    idx_pipe0[0] <= req_index0;
    idx_pipe1[0] <= {req_dest1, req_index1};
    for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
      idx_pipe0[stage] <= idx_pipe0[stage-1];
      idx_pipe1[stage] <= idx_pipe1[stage-1];
    end
    ret_row_index <= idx_pipe0[QN_SPAD_RD_LAT-1];
    ret_col_dest  <= idx_pipe1[QN_SPAD_RD_LAT-1][IDX_W+:2];
    ret_col_index <= idx_pipe1[QN_SPAD_RD_LAT-1][IDX_W-1:0];
    ret_data      <= rd_data;
  end

endmodule
