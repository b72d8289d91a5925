// Command processor
//
// Commands are fetched from the ring into a 32-entry queue, decoded and checked in a seven-cycle
// pipeline, and dispatched in ring order to the DMA, array, vector and update queues under an
// 8-entry scoreboard. A soft reset drops every command not yet dispatched, waits for the rest to finish
// and hands the new tail and the pending-fault request to qn_regs and qn_upd.
module qn_cmd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         regs_cmd_enable,
    input  wire [ 39:8] regs_cmd_ring_base,
    input  wire [  4:0] regs_cmd_ring_log2,
    input  wire [ 15:0] regs_cmd_head,
    input  wire         regs_cmd_tail_wr,
    input  wire [ 15:0] regs_cmd_tail_wdata,
    input  wire         regs_cmd_abort,
    input  wire         regs_cmd_halt_clear,
    input  wire         regs_cmd_soft_reset,
    output wire [ 15:0] cmd_regs_tail,
    output wire         cmd_regs_err_valid,
    output wire [ 15:0] cmd_regs_err_index,
    output wire [  7:0] cmd_regs_err_cause,
    output wire         cmd_regs_fetch_halt,
    output wire         cmd_regs_halted,
    output reg          cmd_regs_busy,
    output wire         cmd_regs_soft_reset_busy,
    output wire         cmd_regs_soft_reset_done,
    output wire         cmd_regs_tail_load,
    output wire [ 15:0] cmd_regs_tail_value,
    output wire         cmd_regs_enable_clear,
    output wire         cmd_dma_fetch_valid,
    input  wire         dma_cmd_fetch_ready,
    output wire [ 39:0] cmd_dma_fetch_addr,
    output wire [  3:0] cmd_dma_fetch_beats,
    input  wire         dma_cmd_fetch_valid,
    input  wire [255:0] dma_cmd_fetch_data,
    input  wire [  1:0] dma_cmd_fetch_resp,
    input  wire         dma_cmd_fetch_last,
    output wire         cmd_dma_valid,
    input  wire         dma_cmd_ready,
    output wire [127:0] cmd_dma_cmd,
    output wire [  2:0] cmd_dma_tag,
    output wire         cmd_dist_valid,
    input  wire         dist_cmd_ready,
    output wire [127:0] cmd_dist_cmd,
    output wire [  2:0] cmd_dist_tag,
    output wire         cmd_vseq_valid,
    input  wire         vseq_cmd_ready,
    output wire [127:0] cmd_vseq_cmd,
    output wire [  2:0] cmd_vseq_tag,
    output wire         cmd_upd_valid,
    input  wire         upd_cmd_ready,
    output wire [127:0] cmd_upd_cmd,
    output wire [  2:0] cmd_upd_tag,
    output wire         cmd_upd_skip,
    output wire [ 15:0] cmd_upd_index,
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
    output wire         cmd_upd_fault,
    output wire         cmd_upd_set_pending,
    input  wire         dma_idle,
    input  wire         upd_idle
);

  `include "qn_params.vh"

  localparam integer IDX_W = QN_RING_IDX_W;
  localparam integer ENTRY_W = QN_CMD_W + QN_RING_IDX_W + 2;

  // soft reset sequence, one-hot
  localparam integer SR_IDLE = 0;
  localparam integer SR_FLUSH = 1;
  localparam integer SR_DRAIN = 2;
  localparam integer SR_LOAD = 3;
  localparam integer SR_DONE = 4;
  localparam integer SR_STATES = 5;
  localparam [SR_STATES-1:0] SR_IDLE_STATE = 1 << SR_IDLE;

  reg  [SR_STATES-1:0] sr_state;
  wire                 stop;
  wire                 flush;
  wire                 drained;

  // fetch and queue
  wire                 fetch_idle;
  wire                 ring_pending;
  wire [          5:0] queue_count;
  wire [          1:0] push_count;
  wire [  ENTRY_W-1:0] push_first;
  wire [  ENTRY_W-1:0] push_second;
  wire                 queue_valid;
  wire                 queue_pop;
  wire [  ENTRY_W-1:0] queue_data;

  // decode
  wire                 dec_valid;
  wire                 dec_take;
  wire [ QN_CMD_W-1:0] dec_cmd;
  wire [    IDX_W-1:0] dec_index;
  wire                 dec_marker;
  wire                 dec_decerr;
  wire [QN_UNIT_W-1:0] dec_unit;
  wire                 dec_nop;
  wire                 dec_step;
  wire                 dec_commit;
  wire                 dec_master_load;
  wire [          7:0] dec_cause;
  wire [          3:0] dec_hull_valid;
  wire [         51:0] dec_hull_lo;
  wire [         51:0] dec_hull_hi;
  wire                 dec_front_valid;
  wire [    IDX_W-1:0] dec_front_index;

  // candidate and scoreboard
  wire                 cand_valid;
  wire [ QN_CMD_W-1:0] cand_cmd;
  wire [    IDX_W-1:0] cand_index;
  wire                 cand_marker;
  wire                 cand_decerr;
  wire [QN_UNIT_W-1:0] cand_unit;
  wire                 cand_nop;
  wire                 cand_step;
  wire                 cand_commit;
  wire                 cand_master_load;
  wire [          7:0] cand_cause;
  wire                 cand_hazard;
  wire                 cand_retire;
  wire                 cand_alloc;
  wire [ QN_TAG_W-1:0] alloc_tag;
  wire                 sb_empty;
  wire                 sb_full;
  wire                 sb_barrier;
  wire                 fault_valid;
  wire [    IDX_W-1:0] fault_index;
  wire [          7:0] fault_cause;
  wire                 fault_in_step;

  // dispatch
  wire                 in_step;
  wire                 front_valid;
  wire [    IDX_W-1:0] front_index;
  wire [    IDX_W-1:0] abort_index;

  assign stop = !sr_state[SR_IDLE];
  assign flush = sr_state[SR_FLUSH];
  // A command offered to the update unit counts as work here, so upd_idle needs no path from
  // cmd_upd_valid back out of the update unit.
  assign drained = sb_empty && fetch_idle && dma_idle && upd_idle && !cmd_upd_valid;

  assign front_valid = cand_valid || dec_front_valid;
  assign front_index = cand_valid ? cand_index : dec_front_index;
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
      .ring_pending    (ring_pending),
      .fetch_valid     (cmd_dma_fetch_valid),
      .fetch_ready     (dma_cmd_fetch_ready),
      .fetch_addr      (cmd_dma_fetch_addr),
      .fetch_beats     (cmd_dma_fetch_beats),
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
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .queue_valid    (queue_valid),
      .queue_pop      (queue_pop),
      .queue_data     (queue_data),
      .dec_valid      (dec_valid),
      .dec_take       (dec_take),
      .dec_cmd        (dec_cmd),
      .dec_index      (dec_index),
      .dec_marker     (dec_marker),
      .dec_decerr     (dec_decerr),
      .dec_unit       (dec_unit),
      .dec_nop        (dec_nop),
      .dec_step       (dec_step),
      .dec_commit     (dec_commit),
      .dec_master_load(dec_master_load),
      .dec_cause      (dec_cause),
      .dec_hull_valid (dec_hull_valid),
      .dec_hull_lo    (dec_hull_lo),
      .dec_hull_hi    (dec_hull_hi),
      .front_valid    (dec_front_valid),
      .front_index    (dec_front_index)
  );

  qn_cmd_sb u_sb (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .dec_valid       (dec_valid),
      .dec_take        (dec_take),
      .dec_cmd         (dec_cmd),
      .dec_index       (dec_index),
      .dec_marker      (dec_marker),
      .dec_decerr      (dec_decerr),
      .dec_unit        (dec_unit),
      .dec_nop         (dec_nop),
      .dec_step        (dec_step),
      .dec_commit      (dec_commit),
      .dec_master_load (dec_master_load),
      .dec_cause       (dec_cause),
      .dec_hull_valid  (dec_hull_valid),
      .dec_hull_lo     (dec_hull_lo),
      .dec_hull_hi     (dec_hull_hi),
      .cand_valid      (cand_valid),
      .cand_cmd        (cand_cmd),
      .cand_index      (cand_index),
      .cand_marker     (cand_marker),
      .cand_decerr     (cand_decerr),
      .cand_unit       (cand_unit),
      .cand_nop        (cand_nop),
      .cand_step       (cand_step),
      .cand_commit     (cand_commit),
      .cand_master_load(cand_master_load),
      .cand_cause      (cand_cause),
      .cand_hazard     (cand_hazard),
      .cand_retire     (cand_retire),
      .cand_alloc      (cand_alloc),
      .alloc_in_step   (in_step),
      .alloc_tag       (alloc_tag),
      .sb_empty        (sb_empty),
      .sb_full         (sb_full),
      .sb_barrier      (sb_barrier),
      .dma_cmd_rd_done (dma_cmd_rd_done),
      .dma_cmd_rd_tag  (dma_cmd_rd_tag),
      .dma_cmd_rd_err  (dma_cmd_rd_err),
      .dma_cmd_wr_done (dma_cmd_wr_done),
      .dma_cmd_wr_tag  (dma_cmd_wr_tag),
      .dma_cmd_wr_err  (dma_cmd_wr_err),
      .wb_cmd_arr_done (wb_cmd_arr_done),
      .wb_cmd_arr_tag  (wb_cmd_arr_tag),
      .wb_cmd_vec_done (wb_cmd_vec_done),
      .wb_cmd_vec_tag  (wb_cmd_vec_tag),
      .upd_cmd_done    (upd_cmd_done),
      .upd_cmd_tag     (upd_cmd_tag),
      .fault_valid     (fault_valid),
      .fault_index     (fault_index),
      .fault_cause     (fault_cause),
      .fault_in_step   (fault_in_step)
  );

  qn_cmd_dispatch u_dispatch (
      .clk             (clk),
      .rst_n           (rst_n),
      .stop            (stop),
      .cand_valid      (cand_valid),
      .cand_cmd        (cand_cmd),
      .cand_index      (cand_index),
      .cand_marker     (cand_marker),
      .cand_decerr     (cand_decerr),
      .cand_unit       (cand_unit),
      .cand_nop        (cand_nop),
      .cand_step       (cand_step),
      .cand_commit     (cand_commit),
      .cand_master_load(cand_master_load),
      .cand_cause      (cand_cause),
      .cand_hazard     (cand_hazard),
      .cand_retire     (cand_retire),
      .cand_alloc      (cand_alloc),
      .in_step         (in_step),
      .alloc_tag       (alloc_tag),
      .sb_empty        (sb_empty),
      .sb_full         (sb_full),
      .sb_barrier      (sb_barrier),
      .fault_valid     (fault_valid),
      .fault_index     (fault_index),
      .fault_cause     (fault_cause),
      .fault_in_step   (fault_in_step),
      .abort           (regs_cmd_abort),
      .abort_index     (abort_index),
      .cmd_dma_valid   (cmd_dma_valid),
      .dma_cmd_ready   (dma_cmd_ready),
      .cmd_dma_cmd     (cmd_dma_cmd),
      .cmd_dma_tag     (cmd_dma_tag),
      .cmd_dist_valid  (cmd_dist_valid),
      .dist_cmd_ready  (dist_cmd_ready),
      .cmd_dist_cmd    (cmd_dist_cmd),
      .cmd_dist_tag    (cmd_dist_tag),
      .cmd_vseq_valid  (cmd_vseq_valid),
      .vseq_cmd_ready  (vseq_cmd_ready),
      .cmd_vseq_cmd    (cmd_vseq_cmd),
      .cmd_vseq_tag    (cmd_vseq_tag),
      .cmd_upd_valid   (cmd_upd_valid),
      .upd_cmd_ready   (upd_cmd_ready),
      .cmd_upd_cmd     (cmd_upd_cmd),
      .cmd_upd_tag     (cmd_upd_tag),
      .cmd_upd_skip    (cmd_upd_skip),
      .cmd_upd_index   (cmd_upd_index),
      .err_valid       (cmd_regs_err_valid),
      .err_index       (cmd_regs_err_index),
      .err_cause       (cmd_regs_err_cause),
      .cmd_upd_fault   (cmd_upd_fault)
  );

  // soft reset sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_state <= SR_IDLE_STATE;
    end else begin
      sr_state <= {SR_STATES{1'b0}};
      if (sr_state[SR_IDLE]) begin
        sr_state[SR_FLUSH] <= regs_cmd_soft_reset;
        sr_state[SR_IDLE]  <= !regs_cmd_soft_reset;
      end
      if (sr_state[SR_FLUSH]) sr_state[SR_DRAIN] <= 1'b1;
      if (sr_state[SR_DRAIN]) begin
        sr_state[SR_LOAD]  <= drained;
        sr_state[SR_DRAIN] <= !drained;
      end
      if (sr_state[SR_LOAD]) sr_state[SR_DONE] <= 1'b1;
      if (sr_state[SR_DONE]) sr_state[SR_IDLE] <= 1'b1;
    end
  end

  reg set_pending_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_pending_q <= 1'b0;
    else set_pending_q <= sr_state[SR_DRAIN] && drained && in_step;
  end

  assign cmd_regs_soft_reset_busy = stop;
  assign cmd_regs_enable_clear = sr_state[SR_FLUSH];
  assign cmd_regs_tail_load = sr_state[SR_LOAD];
  assign cmd_regs_tail_value = cmd_regs_tail;
  assign cmd_regs_soft_reset_done = sr_state[SR_DONE];
  assign cmd_upd_set_pending = set_pending_q;

  // busy as STATUS.BUSY
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_regs_busy <= 1'b0;
    else
      cmd_regs_busy <= (regs_cmd_enable && !cmd_regs_halted && ring_pending) || front_valid ||
          !sb_empty;
  end

endmodule
