// Dispatch point, step state and error records
//
// The candidate retires here in ring order. It is dispatched to its unit, retired without effect
// (NOP and commands discarded after a fault in the step) or reported as a fault. Step-dependent
// checks use the step state of the commands retired so far. Error completions and abort take the
// dispatch point for their cycle, so every error record is raised alone and in program order.
module qn_cmd_dispatch (
    clk,
    rst_n,
    stop,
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
    in_step,
    alloc_tag,
    sb_empty,
    sb_full,
    sb_barrier,
    fault_valid,
    fault_index,
    fault_cause,
    fault_in_step,
    abort,
    abort_index,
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
    err_valid,
    err_index,
    err_cause,
    cmd_upd_fault
);

  `include "qn_params.vh"
  `include "qn_causes.vh"

  input wire clk;
  input wire rst_n;
  input wire stop;
  input wire candidate_valid;
  input wire [QN_CMD_W-1:0] candidate_cmd;
  input wire [QN_RING_IDX_W-1:0] candidate_index;
  input wire candidate_marker;
  input wire candidate_decerr;
  input wire [QN_UNIT_W-1:0] candidate_unit;
  input wire candidate_nop;
  input wire candidate_step;
  input wire candidate_commit;
  input wire candidate_master_load;
  input wire [QN_CAUSE_W-1:0] candidate_cause;
  input wire candidate_hazard;
  output wire candidate_retire;
  output wire candidate_alloc;
  output reg in_step;
  input wire [QN_TAG_W-1:0] alloc_tag;
  input wire sb_empty;
  input wire sb_full;
  input wire sb_barrier;
  input wire fault_valid;
  input wire [QN_RING_IDX_W-1:0] fault_index;
  input wire [QN_CAUSE_W-1:0] fault_cause;
  input wire fault_in_step;
  input wire abort;
  input wire [QN_RING_IDX_W-1:0] abort_index;
  output reg cmd_dma_valid;
  input wire dma_cmd_ready;
  output reg [QN_CMD_W-1:0] cmd_dma_cmd;
  output reg [QN_TAG_W-1:0] cmd_dma_tag;
  output reg cmd_dist_valid;
  input wire dist_cmd_ready;
  output reg [QN_CMD_W-1:0] cmd_dist_cmd;
  output reg [QN_TAG_W-1:0] cmd_dist_tag;
  output reg cmd_vseq_valid;
  input wire vseq_cmd_ready;
  output reg [QN_CMD_W-1:0] cmd_vseq_cmd;
  output reg [QN_TAG_W-1:0] cmd_vseq_tag;
  output reg cmd_upd_valid;
  input wire upd_cmd_ready;
  output reg [QN_CMD_W-1:0] cmd_upd_cmd;
  output reg [QN_TAG_W-1:0] cmd_upd_tag;
  output reg cmd_upd_skip;
  output reg [QN_RING_IDX_W-1:0] cmd_upd_index;
  output reg err_valid;
  output reg [QN_RING_IDX_W-1:0] err_index;
  output reg [QN_CAUSE_W-1:0] err_cause;
  output reg cmd_upd_fault;

  reg                   abort_pending;
  reg                   discard;
  wire                  step_opening;
  wire                  abort_now;
  wire                  hold;
  wire                  static_first;
  wire [QN_CAUSE_W-1:0] cause;
  wire                  silent;
  wire                  faulting;
  wire                  need_dispatch;
  wire                  skip;
  wire                  barrier;
  wire                  unit_busy;
  wire                  dispatch_ready;
  wire [QN_CAUSE_W-1:0] fetch_cause;
  wire                  load_dma;
  wire                  load_dist;
  wire                  load_vseq;
  wire                  load_upd;

  // A barrier in the scoreboard is the STEP_BEGIN when in_step is set and the COMMIT otherwise.
  // The abort waits out a STEP_BEGIN, because qn_upd opens the step only at its end. It passes a
  // COMMIT, so qn_upd skips the step when the abort comes before the decision.
  assign step_opening = sb_barrier && in_step;
  assign abort_now = abort_pending && !step_opening && !fault_valid;
  // Candidates wait out both barriers. A fault behind a COMMIT comes after it in ring order and
  // must not change its decision.
  assign hold = stop || sb_barrier || fault_valid || abort_now;

  // lowest cause wins, step rules after the static ones below MASTER_WRITE
  assign static_first = (candidate_cause != QN_CAUSE_NONE) &&
      (candidate_cause < QN_CAUSE_MASTER_WRITE);
  assign cause = static_first ? candidate_cause :
      (candidate_master_load && in_step) ? QN_CAUSE_MASTER_WRITE :
      (candidate_cause != QN_CAUSE_NONE) ? candidate_cause :
      (candidate_step && in_step) ? QN_CAUSE_STEP_NESTED :
      (candidate_commit && !in_step) ? QN_CAUSE_COMMIT_NOSTEP : QN_CAUSE_NONE;
  assign fetch_cause = candidate_decerr ? QN_CAUSE_FETCH_DECERR : QN_CAUSE_FETCH_SLVERR;

  // what the candidate does
  assign silent = !candidate_marker && (candidate_nop || (discard && !candidate_commit));
  assign faulting = candidate_marker || (!silent && !discard && (cause != QN_CAUSE_NONE));
  assign need_dispatch = !candidate_marker && !candidate_nop &&
      (candidate_commit ? (discard || in_step || (cause == QN_CAUSE_NONE)) :
      (!discard && (cause == QN_CAUSE_NONE)));
  assign skip = candidate_commit && (discard || (cause != QN_CAUSE_NONE));
  assign barrier = candidate_step || candidate_commit;

  assign unit_busy = (candidate_unit == QN_UNIT_DMA) ? cmd_dma_valid :
      (candidate_unit == QN_UNIT_ARR) ? cmd_dist_valid :
      (candidate_unit == QN_UNIT_VEC) ? cmd_vseq_valid : cmd_upd_valid;
  assign dispatch_ready = !unit_busy && !sb_full && (barrier ? sb_empty : !candidate_hazard);

  assign candidate_retire = candidate_valid && !hold && (!need_dispatch || dispatch_ready);
  assign candidate_alloc = candidate_retire && need_dispatch;

  assign load_dma = candidate_alloc && (candidate_unit == QN_UNIT_DMA);
  assign load_dist = candidate_alloc && (candidate_unit == QN_UNIT_ARR);
  assign load_vseq = candidate_alloc && (candidate_unit == QN_UNIT_VEC);
  assign load_upd = candidate_alloc && (candidate_unit == QN_UNIT_UPD);

  // step and discard state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_step       <= 1'b0;
      discard       <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      if (abort) abort_pending <= 1'b1;
      else if (abort_now) abort_pending <= 1'b0;

      if (candidate_alloc && candidate_step) begin
        in_step <= 1'b1;
      end else if (candidate_alloc && candidate_commit) begin
        in_step <= 1'b0;
        discard <= 1'b0;
      end else if (in_step && ((fault_valid && fault_in_step) || abort_now ||
                               (candidate_retire && faulting))) begin
        discard <= 1'b1;
      end
    end
  end

  // error record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid     <= 1'b0;
      err_index     <= {QN_RING_IDX_W{1'b0}};
      err_cause     <= QN_CAUSE_NONE;
      cmd_upd_fault <= 1'b0;
    end else begin
      err_valid     <= fault_valid || abort_now || (candidate_retire && faulting);
      cmd_upd_fault <= fault_valid || abort_now || (candidate_retire && faulting);
      if (fault_valid) begin
        err_index <= fault_index;
        err_cause <= fault_cause;
      end else if (abort_now) begin
        err_index <= abort_index;
        err_cause <= QN_CAUSE_ABORT;
      end else if (candidate_retire && faulting) begin
        err_index <= candidate_index;
        err_cause <= candidate_marker ? fetch_cause : cause;
      end
    end
  end

  // unit queues
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_dma_valid  <= 1'b0;
      cmd_dist_valid <= 1'b0;
      cmd_vseq_valid <= 1'b0;
      cmd_upd_valid  <= 1'b0;
    end else begin
      if (load_dma) cmd_dma_valid <= 1'b1;
      else if (dma_cmd_ready) cmd_dma_valid <= 1'b0;
      if (load_dist) cmd_dist_valid <= 1'b1;
      else if (dist_cmd_ready) cmd_dist_valid <= 1'b0;
      if (load_vseq) cmd_vseq_valid <= 1'b1;
      else if (vseq_cmd_ready) cmd_vseq_valid <= 1'b0;
      if (load_upd) cmd_upd_valid <= 1'b1;
      else if (upd_cmd_ready) cmd_upd_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_dma) begin
      cmd_dma_cmd <= candidate_cmd;
      cmd_dma_tag <= alloc_tag;
    end
    if (load_dist) begin
      cmd_dist_cmd <= candidate_cmd;
      cmd_dist_tag <= alloc_tag;
    end
    if (load_vseq) begin
      cmd_vseq_cmd <= candidate_cmd;
      cmd_vseq_tag <= alloc_tag;
    end
    if (load_upd) begin
      cmd_upd_cmd   <= candidate_cmd;
      cmd_upd_tag   <= alloc_tag;
      cmd_upd_skip  <= skip;
      cmd_upd_index <= candidate_index;
    end
  end

endmodule
