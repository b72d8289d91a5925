// Scoreboard and dispatch candidate
//
// The decoded command waiting in front of the candidate register is compared with every
// in-flight entry and with the candidate itself, and the result is registered together with the
// candidate. The candidate then only needs the registered hazard bits masked by entries still
// valid, which keeps the dispatch decision short. The tag of a dispatched command is its entry
// index, and completions are registered before they free the entry.
module qn_cmd_sb (
    clk,
    rst_n,
    flush,
    decode_valid,
    decode_take,
    decode_cmd,
    decode_index,
    decode_marker,
    decode_decerr,
    decode_unit,
    decode_nop,
    decode_step,
    decode_commit,
    decode_master_load,
    decode_cause,
    decode_hull_valid,
    decode_hull_lo,
    decode_hull_hi,
    candidate_valid,
    candidate_cmd,
    candidate_index,
    candidate_marker,
    candidate_decerr,
    candidate_unit,
    candidate_nop,
    candidate_step,
    candidate_commit,
    candidate_master_load,
    candidate_cause,
    candidate_hazard,
    candidate_retire,
    candidate_alloc,
    alloc_in_step,
    alloc_tag,
    sb_empty,
    sb_full,
    sb_barrier,
    dma_cmd_rd_done,
    dma_cmd_rd_tag,
    dma_cmd_rd_err,
    dma_cmd_wr_done,
    dma_cmd_wr_tag,
    dma_cmd_wr_err,
    wb_cmd_arr_done,
    wb_cmd_arr_tag,
    wb_cmd_vec_done,
    wb_cmd_vec_tag,
    upd_cmd_done,
    upd_cmd_tag,
    fault_valid,
    fault_index,
    fault_cause,
    fault_in_step
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"
  `include "qn_cmd.vh"

  localparam integer ENTRIES = QN_SB_ENTRIES;
  localparam integer TAG_W = QN_TAG_W;
  localparam integer AW = QN_SPAD_AW;
  localparam integer SEQUENCE_W = TAG_W + 1;
  localparam integer RESP_W = 2;
  localparam integer RESP_ERROR = 1;
  localparam integer RESP_DECERR = 0;
  localparam [SEQUENCE_W-1:0] SEQUENCE_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire decode_valid;
  output wire decode_take;
  input wire [QN_CMD_W-1:0] decode_cmd;
  input wire [QN_RING_IDX_W-1:0] decode_index;
  input wire decode_marker;
  input wire decode_decerr;
  input wire [QN_UNIT_W-1:0] decode_unit;
  input wire decode_nop;
  input wire decode_step;
  input wire decode_commit;
  input wire decode_master_load;
  input wire [QN_CAUSE_W-1:0] decode_cause;
  input wire [QN_HULLS-1:0] decode_hull_valid;
  input wire [QN_HULLS_W-1:0] decode_hull_lo;
  input wire [QN_HULLS_W-1:0] decode_hull_hi;
  output reg candidate_valid;
  output reg [QN_CMD_W-1:0] candidate_cmd;
  output reg [QN_RING_IDX_W-1:0] candidate_index;
  output reg candidate_marker;
  output reg candidate_decerr;
  output reg [QN_UNIT_W-1:0] candidate_unit;
  output reg candidate_nop;
  output reg candidate_step;
  output reg candidate_commit;
  output reg candidate_master_load;
  output reg [QN_CAUSE_W-1:0] candidate_cause;
  output wire candidate_hazard;
  input wire candidate_retire;
  input wire candidate_alloc;
  input wire alloc_in_step;
  output wire [QN_TAG_W-1:0] alloc_tag;
  output wire sb_empty;
  output wire sb_full;
  output wire sb_barrier;
  input wire dma_cmd_rd_done;
  input wire [QN_TAG_W-1:0] dma_cmd_rd_tag;
  input wire [RESP_W-1:0] dma_cmd_rd_err;
  input wire dma_cmd_wr_done;
  input wire [QN_TAG_W-1:0] dma_cmd_wr_tag;
  input wire [RESP_W-1:0] dma_cmd_wr_err;
  input wire wb_cmd_arr_done;
  input wire [QN_TAG_W-1:0] wb_cmd_arr_tag;
  input wire wb_cmd_vec_done;
  input wire [QN_TAG_W-1:0] wb_cmd_vec_tag;
  input wire upd_cmd_done;
  input wire [QN_TAG_W-1:0] upd_cmd_tag;
  output wire fault_valid;
  output wire [QN_RING_IDX_W-1:0] fault_index;
  output wire [QN_CAUSE_W-1:0] fault_cause;
  output wire fault_in_step;

  reg     [      ENTRIES-1:0] entry_valid;
  reg     [      ENTRIES-1:0] entry_barrier;
  reg     [      ENTRIES-1:0] entry_in_step;
  reg     [    QN_UNIT_W-1:0] entry_unit           [0:ENTRIES-1];
  reg     [QN_RING_IDX_W-1:0] entry_index          [0:ENTRIES-1];
  reg     [   SEQUENCE_W-1:0] entry_sequence       [0:ENTRIES-1];
  reg     [     QN_HULLS-1:0] entry_hull_valid     [0:ENTRIES-1];
  reg     [   QN_HULLS_W-1:0] entry_hull_lo        [0:ENTRIES-1];
  reg     [   QN_HULLS_W-1:0] entry_hull_hi        [0:ENTRIES-1];
  reg     [   SEQUENCE_W-1:0] sequence_next;

  reg     [     QN_HULLS-1:0] candidate_hull_valid;
  reg     [   QN_HULLS_W-1:0] candidate_hull_lo;
  reg     [   QN_HULLS_W-1:0] candidate_hull_hi;
  reg     [      ENTRIES-1:0] candidate_hits;

  reg     [      ENTRIES-1:0] hit_entry;
  reg                         hit_candidate;
  reg     [      ENTRIES-1:0] alloc_onehot;
  reg     [        TAG_W-1:0] alloc_entry;
  wire    [      ENTRIES-1:0] free_mask;

  // registered completions
  reg                         rd_done_q;
  reg     [        TAG_W-1:0] rd_tag_q;
  reg     [       RESP_W-1:0] rd_err_q;
  reg                         wr_done_q;
  reg     [        TAG_W-1:0] wr_tag_q;
  reg     [       RESP_W-1:0] wr_err_q;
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
  wire                        rd_wins;
  wire    [   SEQUENCE_W-1:0] sequence_difference;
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

  // RAW, WAR or WAW between a younger and an older command
  function conflict;
    input [QN_HULLS-1:0] young_valid;
    input [QN_HULLS_W-1:0] young_lo;
    input [QN_HULLS_W-1:0] young_hi;
    input [QN_HULLS-1:0] old_valid;
    input [QN_HULLS_W-1:0] old_lo;
    input [QN_HULLS_W-1:0] old_hi;
    integer a;
    integer b;
    begin
      conflict = 1'b0;
      for (a = 0; a < QN_HULLS; a = a + 1) begin
        for (b = 0; b < QN_HULLS; b = b + 1) begin
          if (((a >= QN_HULL_FIRST_WRITE) || (b >= QN_HULL_FIRST_WRITE)) && young_valid[a] &&
              old_valid[b] && overlap(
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
      decode_hull_valid,
      decode_hull_lo,
      decode_hull_hi,
      entry_hull_valid[e],
      entry_hull_lo[e],
      entry_hull_hi[e]
    );
    hit_candidate = candidate_valid && conflict(
      decode_hull_valid,
      decode_hull_lo,
      decode_hull_hi,
      candidate_hull_valid,
      candidate_hull_lo,
      candidate_hull_hi
    );
  end

  // lowest free entry
  assign free_mask = ~entry_valid;

  always @* begin
    alloc_onehot = {ENTRIES{1'b0}};
    alloc_entry  = {TAG_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (free_mask[i]) begin
        alloc_onehot = {ENTRIES{1'b0}};
        alloc_onehot[i] = 1'b1;
        alloc_entry = i[TAG_W-1:0];
      end
    end
  end

  assign alloc_tag        = alloc_entry;
  assign sb_empty         = ~|entry_valid;
  assign sb_full          = &entry_valid;
  assign sb_barrier       = |(entry_valid & entry_barrier);
  assign candidate_hazard = |(candidate_hits & entry_valid);
  assign decode_take      = decode_valid && (!candidate_valid || candidate_retire) && !flush;

  // candidate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
    end else if (flush) begin
      candidate_valid <= 1'b0;
    end else if (decode_take) begin
      candidate_valid <= 1'b1;
    end else if (candidate_retire) begin
      candidate_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (decode_take) begin
      candidate_cmd <= decode_cmd;
      candidate_index <= decode_index;
      candidate_marker <= decode_marker;
      candidate_decerr <= decode_decerr;
      candidate_unit <= decode_unit;
      candidate_nop <= decode_nop;
      candidate_step <= decode_step;
      candidate_commit <= decode_commit;
      candidate_master_load <= decode_master_load;
      candidate_cause <= decode_cause;
      candidate_hull_valid <= decode_hull_valid;
      candidate_hull_lo <= decode_hull_lo;
      candidate_hull_hi <= decode_hull_hi;
      candidate_hits        <= hit_entry |
          ((candidate_alloc && hit_candidate) ? alloc_onehot : {ENTRIES{1'b0}});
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
      rd_err_q   <= {RESP_W{1'b0}};
      wr_err_q   <= {RESP_W{1'b0}};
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
  assign rd_fault = rd_done_q && rd_err_q[RESP_ERROR];
  assign wr_fault = wr_done_q && wr_err_q[RESP_ERROR];
  assign sequence_difference = entry_sequence[rd_tag_q] - entry_sequence[wr_tag_q];
  assign rd_older = sequence_difference[SEQUENCE_W-1];
  assign rd_wins = rd_fault && (!wr_fault || rd_older);
  assign fault_tag = rd_wins ? rd_tag_q : wr_tag_q;
  assign fault_decerr = rd_wins ? rd_err_q[RESP_DECERR] : wr_err_q[RESP_DECERR];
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
      sequence_next <= {SEQUENCE_W{1'b0}};
    end else begin
      entry_valid <= (entry_valid & ~release_mask) |
          (candidate_alloc ? alloc_onehot : {ENTRIES{1'b0}});
      if (candidate_alloc) begin
        entry_barrier[alloc_entry] <= candidate_step || candidate_commit;
        entry_in_step[alloc_entry] <= alloc_in_step;
        sequence_next <= sequence_next + SEQUENCE_ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (candidate_alloc) begin
      entry_unit[alloc_entry]       <= candidate_unit;
      entry_index[alloc_entry]      <= candidate_index;
      entry_sequence[alloc_entry]   <= sequence_next;
      entry_hull_valid[alloc_entry] <= candidate_hull_valid;
      entry_hull_lo[alloc_entry]    <= candidate_hull_lo;
      entry_hull_hi[alloc_entry]    <= candidate_hull_hi;
    end
  end

endmodule
