// Scoreboard and dispatch candidate
//
// The decoded command waiting in front of the candidate register is compared with every
// in-flight entry and with the candidate itself, and the result is registered together with the
// candidate. The candidate then only needs the registered hazard bits masked by entries still
// valid, which keeps the dispatch decision short. The tag of a dispatched command is its entry
// index, and completions are registered before they free the entry.
module qn_cmd_sb (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         flush,
    input  wire         dec_valid,
    output wire         dec_take,
    input  wire [127:0] dec_cmd,
    input  wire [ 15:0] dec_index,
    input  wire         dec_marker,
    input  wire         dec_decerr,
    input  wire [  1:0] dec_unit,
    input  wire         dec_nop,
    input  wire         dec_step,
    input  wire         dec_commit,
    input  wire         dec_master_load,
    input  wire [  7:0] dec_cause,
    input  wire [  3:0] dec_hull_valid,
    input  wire [ 51:0] dec_hull_lo,
    input  wire [ 51:0] dec_hull_hi,
    output reg          cand_valid,
    output reg  [127:0] cand_cmd,
    output reg  [ 15:0] cand_index,
    output reg          cand_marker,
    output reg          cand_decerr,
    output reg  [  1:0] cand_unit,
    output reg          cand_nop,
    output reg          cand_step,
    output reg          cand_commit,
    output reg          cand_master_load,
    output reg  [  7:0] cand_cause,
    output wire         cand_hazard,
    input  wire         cand_retire,
    input  wire         cand_alloc,
    input  wire         alloc_in_step,
    output wire [  2:0] alloc_tag,
    output wire         sb_empty,
    output wire         sb_full,
    output wire         sb_barrier,
    input  wire         dma_cmd_rd_done,
    input  wire [  2:0] dma_cmd_rd_tag,
    input  wire [  1:0] dma_cmd_rd_err,
    input  wire         dma_cmd_wr_done,
    input  wire [  2:0] dma_cmd_wr_tag,
    input  wire [  1:0] dma_cmd_wr_err,
    input  wire         wb_cmd_arr_done,
    input  wire [  2:0] wb_cmd_arr_tag,
    input  wire         wb_cmd_vec_done,
    input  wire [  2:0] wb_cmd_vec_tag,
    input  wire         upd_cmd_done,
    input  wire [  2:0] upd_cmd_tag,
    output wire         fault_valid,
    output wire [ 15:0] fault_index,
    output wire [  7:0] fault_cause,
    output wire         fault_in_step
);

  `include "qn_params.vh"
  `include "qn_causes.vh"

  localparam integer ENTRIES = QN_SB_ENTRIES;
  localparam integer TAG_W = QN_TAG_W;
  localparam integer AW = QN_SPAD_AW;
  localparam integer HULLS = 4;
  localparam integer HULL_W = HULLS * AW;
  localparam integer SEQ_W = TAG_W + 1;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;

  reg     [      ENTRIES-1:0] entry_valid;
  reg     [      ENTRIES-1:0] entry_barrier;
  reg     [      ENTRIES-1:0] entry_in_step;
  reg     [    QN_UNIT_W-1:0] entry_unit      [0:ENTRIES-1];
  reg     [QN_RING_IDX_W-1:0] entry_index     [0:ENTRIES-1];
  reg     [        SEQ_W-1:0] entry_seq       [0:ENTRIES-1];
  reg     [        HULLS-1:0] entry_hull_valid[0:ENTRIES-1];
  reg     [       HULL_W-1:0] entry_hull_lo   [0:ENTRIES-1];
  reg     [       HULL_W-1:0] entry_hull_hi   [0:ENTRIES-1];
  reg     [        SEQ_W-1:0] seq_next;

  reg     [        HULLS-1:0] cand_hull_valid;
  reg     [       HULL_W-1:0] cand_hull_lo;
  reg     [       HULL_W-1:0] cand_hull_hi;
  reg     [      ENTRIES-1:0] cand_hits;

  reg     [      ENTRIES-1:0] hit_entry;
  reg                         hit_cand;
  reg     [      ENTRIES-1:0] alloc_onehot;
  reg     [        TAG_W-1:0] alloc_tag_comb;
  wire    [      ENTRIES-1:0] free_mask;

  // registered completions
  reg                         rd_done_q;
  reg     [        TAG_W-1:0] rd_tag_q;
  reg     [              1:0] rd_err_q;
  reg                         wr_done_q;
  reg     [        TAG_W-1:0] wr_tag_q;
  reg     [              1:0] wr_err_q;
  reg                         arr_done_q;
  reg     [        TAG_W-1:0] arr_tag_q;
  reg                         vec_done_q;
  reg     [        TAG_W-1:0] vec_tag_q;
  reg                         upd_done_q;
  reg     [        TAG_W-1:0] upd_tag_q;
  reg     [      ENTRIES-1:0] release_mask;

  wire                        rd_fault;
  wire                        wr_fault;
  wire                        rd_older;
  wire                        pick_rd;
  wire    [        SEQ_W-1:0] seq_diff;
  wire    [        TAG_W-1:0] fault_tag;
  wire                        fault_decerr;

  integer                     e;
  integer                     i;
  integer                     j;

  // overlap of two word ranges
  function overlap;
    input [AW-1:0] lo_a;
    input [AW-1:0] hi_a;
    input [AW-1:0] lo_b;
    input [AW-1:0] hi_b;
    begin
      overlap = (lo_a <= hi_b) && (lo_b <= hi_a);
    end
  endfunction

  // RAW, WAR or WAW between a younger and an older command; hulls 0 and 1 are read, 2 and 3 written
  function conflict;
    input [HULLS-1:0] young_valid;
    input [HULL_W-1:0] young_lo;
    input [HULL_W-1:0] young_hi;
    input [HULLS-1:0] old_valid;
    input [HULL_W-1:0] old_lo;
    input [HULL_W-1:0] old_hi;
    integer a;
    integer b;
    begin
      conflict = 1'b0;
      for (a = 0; a < HULLS; a = a + 1) begin
        for (b = 0; b < HULLS; b = b + 1) begin
          if (((a >= 2) || (b >= 2)) && young_valid[a] && old_valid[b] && overlap(
                  young_lo[a*AW+:AW], young_hi[a*AW+:AW], old_lo[b*AW+:AW], old_hi[b*AW+:AW]
              ))
            conflict = 1'b1;
        end
      end
    end
  endfunction

  // hazards of the incoming command
  always @* begin
    for (e = 0; e < ENTRIES; e = e + 1)
    hit_entry[e] = entry_valid[e] && conflict(
      dec_hull_valid,
      dec_hull_lo,
      dec_hull_hi,
      entry_hull_valid[e],
      entry_hull_lo[e],
      entry_hull_hi[e]
    );
    hit_cand = cand_valid && conflict(dec_hull_valid, dec_hull_lo, dec_hull_hi, cand_hull_valid,
                                      cand_hull_lo, cand_hull_hi);
  end

  // lowest free entry
  assign free_mask = ~entry_valid;

  always @* begin
    alloc_onehot   = {ENTRIES{1'b0}};
    alloc_tag_comb = {TAG_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (free_mask[i]) begin
        alloc_onehot = {ENTRIES{1'b0}};
        alloc_onehot[i] = 1'b1;
        alloc_tag_comb = i[TAG_W-1:0];
      end
    end
  end

  assign alloc_tag   = alloc_tag_comb;
  assign sb_empty    = ~|entry_valid;
  assign sb_full     = &entry_valid;
  assign sb_barrier  = |(entry_valid & entry_barrier);
  assign cand_hazard = |(cand_hits & entry_valid);
  assign dec_take    = dec_valid && (!cand_valid || cand_retire) && !flush;

  // candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else if (flush) begin
      cand_valid <= 1'b0;
    end else if (dec_take) begin
      cand_valid <= 1'b1;
    end else if (cand_retire) begin
      cand_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dec_take) begin
      cand_cmd         <= dec_cmd;
      cand_index       <= dec_index;
      cand_marker      <= dec_marker;
      cand_decerr      <= dec_decerr;
      cand_unit        <= dec_unit;
      cand_nop         <= dec_nop;
      cand_step        <= dec_step;
      cand_commit      <= dec_commit;
      cand_master_load <= dec_master_load;
      cand_cause       <= dec_cause;
      cand_hull_valid  <= dec_hull_valid;
      cand_hull_lo     <= dec_hull_lo;
      cand_hull_hi     <= dec_hull_hi;
      cand_hits        <= hit_entry | ((cand_alloc && hit_cand) ? alloc_onehot : {ENTRIES{1'b0}});
    end
  end

  // completions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q  <= 1'b0;
      wr_done_q  <= 1'b0;
      arr_done_q <= 1'b0;
      vec_done_q <= 1'b0;
      upd_done_q <= 1'b0;
      rd_tag_q   <= {TAG_W{1'b0}};
      wr_tag_q   <= {TAG_W{1'b0}};
      arr_tag_q  <= {TAG_W{1'b0}};
      vec_tag_q  <= {TAG_W{1'b0}};
      upd_tag_q  <= {TAG_W{1'b0}};
      rd_err_q   <= 2'd0;
      wr_err_q   <= 2'd0;
    end else begin
      rd_done_q  <= dma_cmd_rd_done;
      wr_done_q  <= dma_cmd_wr_done;
      arr_done_q <= wb_cmd_arr_done;
      vec_done_q <= wb_cmd_vec_done;
      upd_done_q <= upd_cmd_done;
      rd_tag_q   <= dma_cmd_rd_tag;
      wr_tag_q   <= dma_cmd_wr_tag;
      arr_tag_q  <= wb_cmd_arr_tag;
      vec_tag_q  <= wb_cmd_vec_tag;
      upd_tag_q  <= upd_cmd_tag;
      rd_err_q   <= dma_cmd_rd_err;
      wr_err_q   <= dma_cmd_wr_err;
    end
  end

  always @* begin
    release_mask = {ENTRIES{1'b0}};
    for (j = 0; j < ENTRIES; j = j + 1) begin
      case (entry_unit[j])
        QN_UNIT_DMA:
        release_mask[j] = (rd_done_q && (rd_tag_q == j[TAG_W-1:0])) ||
            (wr_done_q && (wr_tag_q == j[TAG_W-1:0]));
        QN_UNIT_ARR: release_mask[j] = arr_done_q && (arr_tag_q == j[TAG_W-1:0]);
        QN_UNIT_VEC: release_mask[j] = vec_done_q && (vec_tag_q == j[TAG_W-1:0]);
        default: release_mask[j] = upd_done_q && (upd_tag_q == j[TAG_W-1:0]);
      endcase
    end
  end

  // error completions, the older one wins when both arrive together
  assign rd_fault = rd_done_q && rd_err_q[1];
  assign wr_fault = wr_done_q && wr_err_q[1];
  assign seq_diff = entry_seq[rd_tag_q] - entry_seq[wr_tag_q];
  assign rd_older = seq_diff[SEQ_W-1];
  assign pick_rd = rd_fault && (!wr_fault || rd_older);
  assign fault_tag = pick_rd ? rd_tag_q : wr_tag_q;
  assign fault_decerr = pick_rd ? rd_err_q[0] : wr_err_q[0];
  assign fault_valid = rd_fault || wr_fault;
  assign fault_index = entry_index[fault_tag];
  assign fault_cause = fault_decerr ? QN_CAUSE_AXI_DECERR : QN_CAUSE_AXI_SLVERR;
  assign fault_in_step = (rd_fault && entry_in_step[rd_tag_q]) ||
      (wr_fault && entry_in_step[wr_tag_q]);

  // entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid   <= {ENTRIES{1'b0}};
      entry_barrier <= {ENTRIES{1'b0}};
      entry_in_step <= {ENTRIES{1'b0}};
      seq_next      <= {SEQ_W{1'b0}};
    end else begin
      entry_valid <= (entry_valid & ~release_mask) | (cand_alloc ? alloc_onehot : {ENTRIES{1'b0}});
      if (cand_alloc) begin
        entry_barrier[alloc_tag_comb] <= cand_step || cand_commit;
        entry_in_step[alloc_tag_comb] <= alloc_in_step;
        seq_next <= seq_next + SEQ_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (cand_alloc) begin
      entry_unit[alloc_tag_comb]       <= cand_unit;
      entry_index[alloc_tag_comb]      <= cand_index;
      entry_seq[alloc_tag_comb]        <= seq_next;
      entry_hull_valid[alloc_tag_comb] <= cand_hull_valid;
      entry_hull_lo[alloc_tag_comb]    <= cand_hull_lo;
      entry_hull_hi[alloc_tag_comb]    <= cand_hull_hi;
    end
  end

endmodule
