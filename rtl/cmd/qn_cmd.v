// Command processor
//
// Commands are fetched from the ring into a 32-entry queue, decoded and checked in a seven-cycle
// pipeline, and dispatched in ring order to the DMA, array, vector and update queues under an
// 8-entry scoreboard. A soft reset drops every command not yet dispatched, waits for the rest to finish
// and hands the new tail and the pending-fault request to qn_regs and qn_upd.
module qn_cmd (
    clk,
    rst_n,
    regs_cmd_enable,
    regs_cmd_ring_base,
    regs_cmd_ring_log2,
    regs_cmd_head,
    regs_cmd_tail_wr,
    regs_cmd_tail_wdata,
    regs_cmd_abort,
    regs_cmd_halt_clear,
    regs_cmd_soft_reset,
    cmd_regs_tail,
    cmd_regs_err_valid,
    cmd_regs_err_index,
    cmd_regs_err_cause,
    cmd_regs_fetch_halt,
    cmd_regs_halted,
    cmd_regs_busy,
    cmd_regs_soft_reset_busy,
    cmd_regs_soft_reset_done,
    cmd_regs_tail_load,
    cmd_regs_tail_value,
    cmd_regs_enable_clear,
    cmd_dma_fetch_valid,
    dma_cmd_fetch_ready,
    cmd_dma_fetch_addr,
    cmd_dma_fetch_beats,
    cmd_dma_fetch_run,
    dma_cmd_fetch_withdraw,
    dma_cmd_fetch_valid,
    dma_cmd_fetch_data,
    dma_cmd_fetch_resp,
    dma_cmd_fetch_last,
    cmd_dma_valid,
    dma_cmd_ready,
    cmd_dma_cmd,
    cmd_dma_tag,
    cmd_dist_valid,
    dist_cmd_ready,
    cmd_dist_cmd,
    cmd_dist_tag,
    cmd_vseq_valid,
    vseq_cmd_ready,
    cmd_vseq_cmd,
    cmd_vseq_tag,
    cmd_upd_valid,
    upd_cmd_ready,
    cmd_upd_cmd,
    cmd_upd_tag,
    cmd_upd_skip,
    cmd_upd_index,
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
    cmd_upd_fault,
    cmd_upd_set_pending,
    dma_idle,
    upd_idle
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_causes.vh"
  `include "qn_cmd.vh"

  // soft reset sequence, one-hot
  localparam integer RESET_IDLE = 0;
  localparam integer RESET_FLUSH = 1;
  localparam integer RESET_DRAIN = 2;
  localparam integer RESET_LOAD = 3;
  localparam integer RESET_DONE = 4;
  localparam integer RESET_STATES = 5;
  localparam [RESET_STATES-1:0] RESET_IDLE_STATE = 1 << RESET_IDLE;
  localparam integer RING_BASE_LSB = 8;
  localparam integer RING_LOG2_W = $clog2(QN_RING_IDX_W + 1);
  localparam integer FETCH_BEATS_W = $clog2(QN_AXI_MAX_BEATS + 1);
  localparam integer RESP_W = 2;

  input wire clk;
  input wire rst_n;
  input wire regs_cmd_enable;
  input wire [QN_AXI_AW-1:RING_BASE_LSB] regs_cmd_ring_base;
  input wire [RING_LOG2_W-1:0] regs_cmd_ring_log2;
  input wire [QN_RING_IDX_W-1:0] regs_cmd_head;
  input wire regs_cmd_tail_wr;
  input wire [QN_RING_IDX_W-1:0] regs_cmd_tail_wdata;
  input wire regs_cmd_abort;
  input wire regs_cmd_halt_clear;
  input wire regs_cmd_soft_reset;
  output wire [QN_RING_IDX_W-1:0] cmd_regs_tail;
  output wire cmd_regs_err_valid;
  output wire [QN_RING_IDX_W-1:0] cmd_regs_err_index;
  output wire [QN_CAUSE_W-1:0] cmd_regs_err_cause;
  output wire cmd_regs_fetch_halt;
  output wire cmd_regs_halted;
  output wire cmd_regs_busy;
  output wire cmd_regs_soft_reset_busy;
  output wire cmd_regs_soft_reset_done;
  output wire cmd_regs_tail_load;
  output wire [QN_RING_IDX_W-1:0] cmd_regs_tail_value;
  output wire cmd_regs_enable_clear;
  output wire cmd_dma_fetch_valid;
  input wire dma_cmd_fetch_ready;
  output wire [QN_AXI_AW-1:0] cmd_dma_fetch_addr;
  output wire [FETCH_BEATS_W-1:0] cmd_dma_fetch_beats;
  output wire cmd_dma_fetch_run;
  input wire dma_cmd_fetch_withdraw;
  input wire dma_cmd_fetch_valid;
  input wire [QN_AXI_DW-1:0] dma_cmd_fetch_data;
  input wire [RESP_W-1:0] dma_cmd_fetch_resp;
  input wire dma_cmd_fetch_last;
  output wire cmd_dma_valid;
  input wire dma_cmd_ready;
  output wire [QN_CMD_W-1:0] cmd_dma_cmd;
  output wire [QN_TAG_W-1:0] cmd_dma_tag;
  output wire cmd_dist_valid;
  input wire dist_cmd_ready;
  output wire [QN_CMD_W-1:0] cmd_dist_cmd;
  output wire [QN_TAG_W-1:0] cmd_dist_tag;
  output wire cmd_vseq_valid;
  input wire vseq_cmd_ready;
  output wire [QN_CMD_W-1:0] cmd_vseq_cmd;
  output wire [QN_TAG_W-1:0] cmd_vseq_tag;
  output wire cmd_upd_valid;
  input wire upd_cmd_ready;
  output wire [QN_CMD_W-1:0] cmd_upd_cmd;
  output wire [QN_TAG_W-1:0] cmd_upd_tag;
  output wire cmd_upd_skip;
  output wire [QN_RING_IDX_W-1:0] cmd_upd_index;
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
  output wire cmd_upd_fault;
  output wire cmd_upd_set_pending;
  input wire dma_idle;
  input wire upd_idle;

  reg  [   RESET_STATES-1:0] reset_state;
  wire                       stop;
  wire                       flush;
  wire                       drained;

  // fetch and queue
  wire                       fetch_idle;
  wire [QN_CMDQ_COUNT_W-1:0] queue_count;
  wire [ QN_CMDQ_PUSH_W-1:0] push_count;
  wire [QN_CMDQ_ENTRY_W-1:0] push_first;
  wire [QN_CMDQ_ENTRY_W-1:0] push_second;
  wire                       queue_valid;
  wire                       queue_pop;
  wire [QN_CMDQ_ENTRY_W-1:0] queue_data;

  // decode
  wire                       decode_valid;
  wire                       decode_take;
  wire [       QN_CMD_W-1:0] decode_cmd;
  wire [  QN_RING_IDX_W-1:0] decode_index;
  wire                       decode_marker;
  wire                       decode_decerr;
  wire [      QN_UNIT_W-1:0] decode_unit;
  wire                       decode_nop;
  wire                       decode_step;
  wire                       decode_commit;
  wire                       decode_master_load;
  wire [     QN_CAUSE_W-1:0] decode_cause;
  wire [       QN_HULLS-1:0] decode_hull_valid;
  wire [     QN_HULLS_W-1:0] decode_hull_lo;
  wire [     QN_HULLS_W-1:0] decode_hull_hi;
  wire                       decode_front_valid;
  wire [  QN_RING_IDX_W-1:0] decode_front_index;

  // candidate and scoreboard
  wire                       candidate_valid;
  wire [       QN_CMD_W-1:0] candidate_cmd;
  wire [  QN_RING_IDX_W-1:0] candidate_index;
  wire                       candidate_marker;
  wire                       candidate_decerr;
  wire [      QN_UNIT_W-1:0] candidate_unit;
  wire                       candidate_nop;
  wire                       candidate_step;
  wire                       candidate_commit;
  wire                       candidate_master_load;
  wire [     QN_CAUSE_W-1:0] candidate_cause;
  wire                       candidate_hazard;
  wire                       candidate_retire;
  wire                       candidate_alloc;
  wire [       QN_TAG_W-1:0] alloc_tag;
  wire                       sb_empty;
  wire                       sb_full;
  wire                       sb_barrier;
  wire                       fault_valid;
  wire [  QN_RING_IDX_W-1:0] fault_index;
  wire [     QN_CAUSE_W-1:0] fault_cause;
  wire                       fault_in_step;

  // dispatch
  wire                       in_step;
  wire                       front_valid;
  wire [  QN_RING_IDX_W-1:0] front_index;
  wire [  QN_RING_IDX_W-1:0] abort_index;

  assign stop = !reset_state[RESET_IDLE];
  assign flush = reset_state[RESET_FLUSH];
  // A command offered to the update unit counts as work here, so upd_idle needs no path from
  // cmd_upd_valid back out of the update unit.
  assign drained = sb_empty && fetch_idle && dma_idle && upd_idle && !cmd_upd_valid;

  assign front_valid = candidate_valid || decode_front_valid;
  assign front_index = candidate_valid ? candidate_index : decode_front_index;
  assign abort_index = front_valid ? front_index : cmd_regs_tail;

  qn_cmd_fetch u_fetch (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (regs_cmd_enable),
      .stop            (stop),
      .ring_base       (regs_cmd_ring_base),
      .ring_log2       (regs_cmd_ring_log2),
      .head            (regs_cmd_head),
      .tail_write      (regs_cmd_tail_wr),
      .tail_write_data (regs_cmd_tail_wdata),
      .tail_load       (flush && front_valid),
      .tail_load_data  (front_index),
      .halt_clear      (regs_cmd_halt_clear),
      .tail            (cmd_regs_tail),
      .halted          (cmd_regs_halted),
      .halt_pulse      (cmd_regs_fetch_halt),
      .idle            (fetch_idle),
      .fetch_valid     (cmd_dma_fetch_valid),
      .fetch_ready     (dma_cmd_fetch_ready),
      .fetch_addr      (cmd_dma_fetch_addr),
      .fetch_beats     (cmd_dma_fetch_beats),
      .fetch_run       (cmd_dma_fetch_run),
      .fetch_withdraw  (dma_cmd_fetch_withdraw),
      .beat_valid      (dma_cmd_fetch_valid),
      .beat_data       (dma_cmd_fetch_data),
      .beat_resp       (dma_cmd_fetch_resp),
      .beat_last       (dma_cmd_fetch_last),
      .queue_count     (queue_count),
      .push_count      (push_count),
      .push_data_first (push_first),
      .push_data_second(push_second)
  );

  qn_cmd_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .push_count      (push_count),
      .push_data_first (push_first),
      .push_data_second(push_second),
      .pop_valid       (queue_valid),
      .pop_ready       (queue_pop),
      .pop_data        (queue_data),
      .count           (queue_count)
  );

  qn_cmd_decode u_decode (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .queue_valid       (queue_valid),
      .queue_pop         (queue_pop),
      .queue_data        (queue_data),
      .decode_valid      (decode_valid),
      .decode_take       (decode_take),
      .decode_cmd        (decode_cmd),
      .decode_index      (decode_index),
      .decode_marker     (decode_marker),
      .decode_decerr     (decode_decerr),
      .decode_unit       (decode_unit),
      .decode_nop        (decode_nop),
      .decode_step       (decode_step),
      .decode_commit     (decode_commit),
      .decode_master_load(decode_master_load),
      .decode_cause      (decode_cause),
      .decode_hull_valid (decode_hull_valid),
      .decode_hull_lo    (decode_hull_lo),
      .decode_hull_hi    (decode_hull_hi),
      .front_valid       (decode_front_valid),
      .front_index       (decode_front_index)
  );

  qn_cmd_sb u_sb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .decode_valid         (decode_valid),
      .decode_take          (decode_take),
      .decode_cmd           (decode_cmd),
      .decode_index         (decode_index),
      .decode_marker        (decode_marker),
      .decode_decerr        (decode_decerr),
      .decode_unit          (decode_unit),
      .decode_nop           (decode_nop),
      .decode_step          (decode_step),
      .decode_commit        (decode_commit),
      .decode_master_load   (decode_master_load),
      .decode_cause         (decode_cause),
      .decode_hull_valid    (decode_hull_valid),
      .decode_hull_lo       (decode_hull_lo),
      .decode_hull_hi       (decode_hull_hi),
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
      .dma_cmd_rd_done      (dma_cmd_rd_done),
      .dma_cmd_rd_tag       (dma_cmd_rd_tag),
      .dma_cmd_rd_err       (dma_cmd_rd_err),
      .dma_cmd_wr_done      (dma_cmd_wr_done),
      .dma_cmd_wr_tag       (dma_cmd_wr_tag),
      .dma_cmd_wr_err       (dma_cmd_wr_err),
      .wb_cmd_arr_done      (wb_cmd_arr_done),
      .wb_cmd_arr_tag       (wb_cmd_arr_tag),
      .wb_cmd_vec_done      (wb_cmd_vec_done),
      .wb_cmd_vec_tag       (wb_cmd_vec_tag),
      .upd_cmd_done         (upd_cmd_done),
      .upd_cmd_tag          (upd_cmd_tag),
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
      .abort                (regs_cmd_abort),
      .abort_index          (abort_index),
      .cmd_dma_valid        (cmd_dma_valid),
      .dma_cmd_ready        (dma_cmd_ready),
      .cmd_dma_cmd          (cmd_dma_cmd),
      .cmd_dma_tag          (cmd_dma_tag),
      .cmd_dist_valid       (cmd_dist_valid),
      .dist_cmd_ready       (dist_cmd_ready),
      .cmd_dist_cmd         (cmd_dist_cmd),
      .cmd_dist_tag         (cmd_dist_tag),
      .cmd_vseq_valid       (cmd_vseq_valid),
      .vseq_cmd_ready       (vseq_cmd_ready),
      .cmd_vseq_cmd         (cmd_vseq_cmd),
      .cmd_vseq_tag         (cmd_vseq_tag),
      .cmd_upd_valid        (cmd_upd_valid),
      .upd_cmd_ready        (upd_cmd_ready),
      .cmd_upd_cmd          (cmd_upd_cmd),
      .cmd_upd_tag          (cmd_upd_tag),
      .cmd_upd_skip         (cmd_upd_skip),
      .cmd_upd_index        (cmd_upd_index),
      .err_valid            (cmd_regs_err_valid),
      .err_index            (cmd_regs_err_index),
      .err_cause            (cmd_regs_err_cause),
      .cmd_upd_fault        (cmd_upd_fault)
  );

  // soft reset sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_state <= RESET_IDLE_STATE;
    end else begin
      reset_state <= {RESET_STATES{1'b0}};
      if (reset_state[RESET_IDLE]) begin
        reset_state[RESET_FLUSH] <= regs_cmd_soft_reset;
        reset_state[RESET_IDLE]  <= !regs_cmd_soft_reset;
      end
      if (reset_state[RESET_FLUSH]) reset_state[RESET_DRAIN] <= 1'b1;
      if (reset_state[RESET_DRAIN]) begin
        reset_state[RESET_LOAD]  <= drained;
        reset_state[RESET_DRAIN] <= !drained;
      end
      if (reset_state[RESET_LOAD]) reset_state[RESET_DONE] <= 1'b1;
      if (reset_state[RESET_DONE]) reset_state[RESET_IDLE] <= 1'b1;
    end
  end

  reg set_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_pending_q <= 1'b0;
    else set_pending_q <= reset_state[RESET_DRAIN] && drained && in_step;
  end

  assign cmd_regs_soft_reset_busy = stop;
  assign cmd_regs_enable_clear = reset_state[RESET_FLUSH];
  assign cmd_regs_tail_load = reset_state[RESET_LOAD];
  assign cmd_regs_tail_value = cmd_regs_tail;
  assign cmd_regs_soft_reset_done = reset_state[RESET_DONE];
  assign cmd_upd_set_pending = set_pending_q;

  // Commands queued, in decode or in flight, for STATUS.BUSY. qn_regs adds the unfetched ring and
  // the ring reads of the DMA. A burst that is planned or waits for ARVALID does not count,
  // because it is withdrawn when fetching stops.
  assign cmd_regs_busy = front_valid || !sb_empty;

endmodule
