// Formal harness for scoreboard ordering: qn_cmd_sb with the dispatch point of qn_cmd_dispatch
module qn_cmd_sb_formal (
    input wire       clk,

    // decoded command choices
    input wire       decode,
    input wire [1:0] kind_choice,
    input wire       nop_choice,
    input wire       marker_choice,
    input wire [1:0] cause_choice,
    input wire       master_load_choice,
    input wire [3:0] hull_valid_choice,
    input wire [7:0] hull_lo_choice,
    input wire [7:0] hull_hi_choice,

    // control
    input wire       stop,
    input wire       flush,
    input wire       abort,

    // units
    input wire       dma_ready,
    input wire       dist_ready,
    input wire       vseq_ready,
    input wire       upd_ready,
    input wire       rd_done,
    input wire [2:0] rd_tag,
    input wire [1:0] rd_err,
    input wire       wr_done,
    input wire [2:0] wr_tag,
    input wire [1:0] wr_err,
    input wire       arr_done,
    input wire [2:0] arr_tag,
    input wire       vec_done,
    input wire [2:0] vec_tag,
    input wire       upd_done,
    input wire [2:0] upd_tag
);

  `include "qn_params.vh"
  `include "qn_causes.vh"

  localparam integer ENTRIES = QN_SB_ENTRIES;
  localparam integer HULLS = 4;
  localparam integer AW = QN_SPAD_AW;
  localparam integer SMALL_AW = 2;
  localparam integer SEQ_W = 6;

  // kinds of decoded command
  localparam [1:0] KIND_DMA = 2'd0;
  localparam [1:0] KIND_ARR = 2'd1;
  localparam [1:0] KIND_VEC = 2'd2;
  localparam [1:0] KIND_BARRIER = 2'd3;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // hulls on a few word addresses
  function [HULLS*AW-1:0] widen;
    input [HULLS*SMALL_AW-1:0] narrow;
    integer hull;
    begin
      widen = {HULLS * AW{1'b0}};
      for (hull = 0; hull < HULLS; hull = hull + 1) begin
        widen[hull*AW+:SMALL_AW] = narrow[hull*SMALL_AW+:SMALL_AW];
      end
    end
  endfunction

  // decoder output register, held until taken
  reg         decode_valid;
  reg [  1:0] decode_unit;
  reg         decode_nop;
  reg         decode_step;
  reg         decode_commit;
  reg         decode_marker;
  reg         decode_master_load;
  reg [  7:0] decode_cause;
  reg [  3:0] decode_hull_valid;
  reg [  7:0] decode_hull_lo_small;
  reg [  7:0] decode_hull_hi_small;
  reg [ 15:0] decode_index;
  reg [SEQ_W-1:0] decode_seq;
  wire        decode_take;

  wire [7:0] cause_pick = (cause_choice == 2'd1) ? QN_CAUSE_SPAD_EXTENT :
                          (cause_choice == 2'd2) ? QN_CAUSE_FIELD : QN_CAUSE_NONE;
  integer hull;

  always @(*) begin
    for (hull = 0; hull < HULLS; hull = hull + 1) begin
      assume(hull_lo_choice[hull*SMALL_AW+:SMALL_AW] <= hull_hi_choice[hull*SMALL_AW+:SMALL_AW]);
    end
    assume(!flush || stop);
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      decode_valid <= 1'b0;
    end else if (!decode_valid || decode_take) begin
      decode_valid <= decode;
    end
    if (!rst_n) begin
      decode_seq   <= {SEQ_W{1'b0}};
      decode_index <= 16'd0;
    end else if (decode_take) begin
      decode_seq   <= decode_seq + 1'b1;
      decode_index <= decode_index + 16'd1;
    end
    if (!decode_valid || decode_take) begin
      decode_unit          <= (kind_choice == KIND_BARRIER) ? QN_UNIT_UPD : kind_choice;
      decode_step          <= (kind_choice == KIND_BARRIER) && !nop_choice;
      decode_commit        <= (kind_choice == KIND_BARRIER) && nop_choice;
      decode_nop           <= (kind_choice != KIND_BARRIER) && nop_choice;
      decode_marker        <= marker_choice;
      decode_master_load   <= (kind_choice == KIND_DMA) && master_load_choice;
      decode_cause         <= cause_pick;
      decode_hull_valid    <= hull_valid_choice;
      decode_hull_lo_small <= hull_lo_choice;
      decode_hull_hi_small <= hull_hi_choice;
    end
  end

  // candidate and dispatch
  wire         candidate_valid;
  wire [ 15:0] candidate_index;
  wire         candidate_marker;
  wire         candidate_decerr;
  wire [  1:0] candidate_unit;
  wire         candidate_nop;
  wire         candidate_step;
  wire         candidate_commit;
  wire         candidate_master_load;
  wire [  7:0] candidate_cause;
  wire [127:0] candidate_cmd;
  wire         candidate_hazard;
  wire         candidate_retire;
  wire         candidate_alloc;
  wire         in_step;
  wire [  2:0] alloc_tag;
  wire         sb_empty;
  wire         sb_full;
  wire         sb_barrier;
  wire         fault_valid;
  wire [ 15:0] fault_index;
  wire [  7:0] fault_cause;
  wire         fault_in_step;
  wire         cmd_dma_valid;
  wire [  2:0] cmd_dma_tag;
  wire         cmd_dist_valid;
  wire [  2:0] cmd_dist_tag;
  wire         cmd_vseq_valid;
  wire [  2:0] cmd_vseq_tag;
  wire         cmd_upd_valid;
  wire [  2:0] cmd_upd_tag;

  qn_cmd_sb u_sb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .decode_valid         (decode_valid),
      .decode_take          (decode_take),
      .decode_cmd           ({{(128 - SEQ_W) {1'b0}}, decode_seq}),
      .decode_index         (decode_index),
      .decode_marker        (decode_marker),
      .decode_decerr        (1'b0),
      .decode_unit          (decode_unit),
      .decode_nop           (decode_nop),
      .decode_step          (decode_step),
      .decode_commit        (decode_commit),
      .decode_master_load   (decode_master_load),
      .decode_cause         (decode_cause),
      .decode_hull_valid    (decode_hull_valid),
      .decode_hull_lo       (widen(decode_hull_lo_small)),
      .decode_hull_hi       (widen(decode_hull_hi_small)),
      .candidate_valid      (candidate_valid),
      .candidate_cmd        (candidate_cmd),
      .candidate_index      (candidate_index),
      .candidate_marker     (candidate_marker),
      .candidate_decerr     (candidate_decerr),
      .candidate_unit       (candidate_unit),
      .candidate_nop        (candidate_nop),
      .candidate_step       (candidate_step),
      .candidate_commit     (candidate_commit),
      .candidate_master_load(candidate_master_load),
      .candidate_cause      (candidate_cause),
      .candidate_hazard     (candidate_hazard),
      .candidate_retire     (candidate_retire),
      .candidate_alloc      (candidate_alloc),
      .alloc_in_step        (in_step),
      .alloc_tag            (alloc_tag),
      .sb_empty             (sb_empty),
      .sb_full              (sb_full),
      .sb_barrier           (sb_barrier),
      .dma_cmd_rd_done      (rd_done),
      .dma_cmd_rd_tag       (rd_tag),
      .dma_cmd_rd_err       (rd_err),
      .dma_cmd_wr_done      (wr_done),
      .dma_cmd_wr_tag       (wr_tag),
      .dma_cmd_wr_err       (wr_err),
      .wb_cmd_arr_done      (arr_done),
      .wb_cmd_arr_tag       (arr_tag),
      .wb_cmd_vec_done      (vec_done),
      .wb_cmd_vec_tag       (vec_tag),
      .upd_cmd_done         (upd_done),
      .upd_cmd_tag          (upd_tag),
      .fault_valid          (fault_valid),
      .fault_index          (fault_index),
      .fault_cause          (fault_cause),
      .fault_in_step        (fault_in_step)
  );

  qn_cmd_dispatch u_dispatch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stop                 (stop),
      .candidate_valid      (candidate_valid),
      .candidate_cmd        (candidate_cmd),
      .candidate_index      (candidate_index),
      .candidate_marker     (candidate_marker),
      .candidate_decerr     (candidate_decerr),
      .candidate_unit       (candidate_unit),
      .candidate_nop        (candidate_nop),
      .candidate_step       (candidate_step),
      .candidate_commit     (candidate_commit),
      .candidate_master_load(candidate_master_load),
      .candidate_cause      (candidate_cause),
      .candidate_hazard     (candidate_hazard),
      .candidate_retire     (candidate_retire),
      .candidate_alloc      (candidate_alloc),
      .in_step              (in_step),
      .alloc_tag            (alloc_tag),
      .sb_empty             (sb_empty),
      .sb_full              (sb_full),
      .sb_barrier           (sb_barrier),
      .fault_valid          (fault_valid),
      .fault_index          (fault_index),
      .fault_cause          (fault_cause),
      .fault_in_step        (fault_in_step),
      .abort                (abort),
      .abort_index          (candidate_index),
      .cmd_dma_valid        (cmd_dma_valid),
      .dma_cmd_ready        (dma_ready),
      .cmd_dma_cmd          (),
      .cmd_dma_tag          (cmd_dma_tag),
      .cmd_dist_valid       (cmd_dist_valid),
      .dist_cmd_ready       (dist_ready),
      .cmd_dist_cmd         (),
      .cmd_dist_tag         (cmd_dist_tag),
      .cmd_vseq_valid       (cmd_vseq_valid),
      .vseq_cmd_ready       (vseq_ready),
      .cmd_vseq_cmd         (),
      .cmd_vseq_tag         (cmd_vseq_tag),
      .cmd_upd_valid        (cmd_upd_valid),
      .upd_cmd_ready        (upd_ready),
      .cmd_upd_cmd          (),
      .cmd_upd_tag          (cmd_upd_tag),
      .cmd_upd_skip         (),
      .cmd_upd_index        (),
      .err_valid            (),
      .err_index            (),
      .err_cause            (),
      .cmd_upd_fault        ()
  );

  // shadow of the candidate: sequence number and hulls
  reg             shadow_valid;
  reg [SEQ_W-1:0] shadow_seq;
  reg [      3:0] shadow_hull_valid;
  reg [      7:0] shadow_hull_lo;
  reg [      7:0] shadow_hull_hi;
  reg             shadow_barrier;
  reg [SEQ_W-1:0] next_retire;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      next_retire  <= {SEQ_W{1'b0}};
    end else begin
      if (flush && shadow_valid) begin
        next_retire <= shadow_seq + 1'b1;
      end else if (candidate_retire) begin
        next_retire <= shadow_seq + 1'b1;
      end
      if (flush) begin
        shadow_valid <= 1'b0;
      end else if (decode_take) begin
        shadow_valid <= 1'b1;
      end else if (candidate_retire) begin
        shadow_valid <= 1'b0;
      end
    end
    if (decode_take) begin
      shadow_seq        <= decode_seq;
      shadow_hull_valid <= decode_hull_valid;
      shadow_hull_lo    <= decode_hull_lo_small;
      shadow_hull_hi    <= decode_hull_hi_small;
      shadow_barrier    <= decode_step || decode_commit;
    end
  end

  // commands in flight: allocated and not yet completed
  reg [ENTRIES-1:0] live;
  reg [ENTRIES-1:0] held;
  reg [ENTRIES-1:0] live_barrier;
  reg [ENTRIES-1:0] at_unit;
  reg [        1:0] live_unit      [0:ENTRIES-1];
  reg [        3:0] live_hull_valid[0:ENTRIES-1];
  reg [        7:0] live_hull_lo   [0:ENTRIES-1];
  reg [        7:0] live_hull_hi   [0:ENTRIES-1];
  reg [ENTRIES-1:0] done_mask;

  // hulls 0 and 1 are read, 2 and 3 written
  function hulls_conflict;
    input [3:0] young_valid;
    input [7:0] young_lo;
    input [7:0] young_hi;
    input [3:0] old_valid;
    input [7:0] old_lo;
    input [7:0] old_hi;
    integer young;
    integer old;
    begin
      hulls_conflict = 1'b0;
      for (young = 0; young < HULLS; young = young + 1) begin
        for (old = 0; old < HULLS; old = old + 1) begin
          if (young_valid[young] && old_valid[old] && (young >= 2 || old >= 2) &&
              !(young_hi[young*SMALL_AW+:SMALL_AW] < old_lo[old*SMALL_AW+:SMALL_AW]) &&
              !(old_hi[old*SMALL_AW+:SMALL_AW] < young_lo[young*SMALL_AW+:SMALL_AW])) begin
            hulls_conflict = 1'b1;
          end
        end
      end
    end
  endfunction

  // unit queues hand their tag over on acceptance
  wire [ENTRIES-1:0] taken_by_unit = ((cmd_dma_valid && dma_ready) ? (8'd1 << cmd_dma_tag) : 8'd0) |
      ((cmd_dist_valid && dist_ready) ? (8'd1 << cmd_dist_tag) : 8'd0) |
      ((cmd_vseq_valid && vseq_ready) ? (8'd1 << cmd_vseq_tag) : 8'd0) |
      ((cmd_upd_valid && upd_ready) ? (8'd1 << cmd_upd_tag) : 8'd0);

  // completions only for commands their unit holds, one per command
  always @(*) begin
    done_mask = 8'd0;
    if (rst_n) begin
      if (rd_done) assume(at_unit[rd_tag] && live_unit[rd_tag] == QN_UNIT_DMA);
      if (wr_done) assume(at_unit[wr_tag] && live_unit[wr_tag] == QN_UNIT_DMA);
      if (arr_done) assume(at_unit[arr_tag] && live_unit[arr_tag] == QN_UNIT_ARR);
      if (vec_done) assume(at_unit[vec_tag] && live_unit[vec_tag] == QN_UNIT_VEC);
      if (upd_done) assume(at_unit[upd_tag] && live_unit[upd_tag] == QN_UNIT_UPD);
      if (rd_done && wr_done) assume(rd_tag != wr_tag);
    end
    if (rd_done) done_mask = done_mask | (8'd1 << rd_tag);
    if (wr_done) done_mask = done_mask | (8'd1 << wr_tag);
    if (arr_done) done_mask = done_mask | (8'd1 << arr_tag);
    if (vec_done) done_mask = done_mask | (8'd1 << vec_tag);
    if (upd_done) done_mask = done_mask | (8'd1 << upd_tag);
  end

  integer entry;
  always @(posedge clk) begin
    if (!rst_n) begin
      live         <= 8'd0;
      held         <= 8'd0;
      at_unit      <= 8'd0;
      live_barrier <= 8'd0;
    end else begin
      live    <= (live & ~done_mask) | (candidate_alloc ? (8'd1 << alloc_tag) : 8'd0);
      at_unit <= (at_unit & ~done_mask) | taken_by_unit;
      held    <= live | (candidate_alloc ? (8'd1 << alloc_tag) : 8'd0);
      if (candidate_alloc) begin
        live_barrier[alloc_tag] <= shadow_barrier;
      end
    end
    if (candidate_alloc) begin
      live_unit[alloc_tag]       <= candidate_unit;
      live_hull_valid[alloc_tag] <= shadow_hull_valid;
      live_hull_lo[alloc_tag]    <= shadow_hull_lo;
      live_hull_hi[alloc_tag]    <= shadow_hull_hi;
    end
  end

  reg overlap_live;
  always @(*) begin
    overlap_live = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (live[entry] && hulls_conflict(shadow_hull_valid, shadow_hull_lo, shadow_hull_hi,
                                        live_hull_valid[entry], live_hull_lo[entry],
                                        live_hull_hi[entry])) begin
        overlap_live = 1'b1;
      end
    end
  end

  // a barrier has come and gone, and later commands overlap in the scoreboard
  reg barrier_done;
  always @(posedge clk) begin
    if (!rst_n) barrier_done <= 1'b0;
    else if (|(live & live_barrier & done_mask)) barrier_done <= 1'b1;
  end

  always @(*) begin
    if (rst_n) begin
`ifdef QN_FORMAL_REACH
      assert(!(candidate_alloc && barrier_done && live[0] && live[1] && held[2]));
`else
      // program order, each command once
      if (decode_take) assert(!shadow_valid || candidate_retire);
      if (candidate_retire) begin
        assert(shadow_valid && candidate_valid);
        assert(shadow_seq == next_retire);
        assert(candidate_cmd[SEQ_W-1:0] == shadow_seq);
      end

      // hazards, barriers and free tags
      if (candidate_alloc) begin
        assert(!overlap_live);
        assert(!(|(live & live_barrier)));
        assert(!held[alloc_tag]);
        if (shadow_barrier) assert(held == 8'd0);
      end

      // an entry lives from dispatch until the cycle after its completion
      assert(u_sb.entry_valid == held);
      assert(at_unit == (at_unit & live));
`endif
    end
  end

endmodule
