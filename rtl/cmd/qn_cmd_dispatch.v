// Dispatch point, step state and error records
//
// The candidate retires here in ring order. It is dispatched to its unit, retired without effect
// (NOP and commands discarded after a fault in the step) or reported as a fault. Step-dependent
// checks use the step state of the commands retired so far. Error completions and abort take the
// dispatch point for their cycle, so every error record is raised alone and in program order.
module qn_cmd_dispatch (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         stop,
    input  wire         cand_valid,
    input  wire [127:0] cand_cmd,
    input  wire [ 15:0] cand_index,
    input  wire         cand_marker,
    input  wire         cand_decerr,
    input  wire [  1:0] cand_unit,
    input  wire         cand_nop,
    input  wire         cand_step,
    input  wire         cand_commit,
    input  wire         cand_master_load,
    input  wire [  7:0] cand_cause,
    input  wire         cand_hazard,
    output wire         cand_retire,
    output wire         cand_alloc,
    output reg          in_step,
    input  wire [  2:0] alloc_tag,
    input  wire         sb_empty,
    input  wire         sb_full,
    input  wire         sb_barrier,
    input  wire         fault_valid,
    input  wire [ 15:0] fault_index,
    input  wire [  7:0] fault_cause,
    input  wire         fault_in_step,
    input  wire         abort,
    input  wire [ 15:0] abort_index,
    output reg          cmd_dma_valid,
    input  wire         dma_cmd_ready,
    output reg  [127:0] cmd_dma_cmd,
    output reg  [  2:0] cmd_dma_tag,
    output reg          cmd_dist_valid,
    input  wire         dist_cmd_ready,
    output reg  [127:0] cmd_dist_cmd,
    output reg  [  2:0] cmd_dist_tag,
    output reg          cmd_vseq_valid,
    input  wire         vseq_cmd_ready,
    output reg  [127:0] cmd_vseq_cmd,
    output reg  [  2:0] cmd_vseq_tag,
    output reg          cmd_upd_valid,
    input  wire         upd_cmd_ready,
    output reg  [127:0] cmd_upd_cmd,
    output reg  [  2:0] cmd_upd_tag,
    output reg          cmd_upd_skip,
    output reg  [ 15:0] cmd_upd_index,
    output reg          err_valid,
    output reg  [ 15:0] err_index,
    output reg  [  7:0] err_cause,
    output reg          cmd_upd_fault
);

  `include "qn_params.vh"
  `include "qn_causes.vh"

  reg        abort_pending;
  reg        discard;
  wire       abort_go;
  wire       hold;
  wire       static_low;
  wire [7:0] cause;
  wire       silent;
  wire       fault_cmd;
  wire       need_dispatch;
  wire       skip;
  wire       barrier;
  wire       unit_busy;
  wire       dispatch_ok;
  wire [7:0] fetch_cause;
  wire       load_dma;
  wire       load_dist;
  wire       load_vseq;
  wire       load_upd;

  assign abort_go = abort_pending && !sb_barrier && !fault_valid;
  assign hold = stop || sb_barrier || fault_valid || abort_go;

  // lowest cause wins, step rules after the static ones below MASTER_WRITE
  assign static_low = (cand_cause != QN_CAUSE_NONE) && (cand_cause < QN_CAUSE_MASTER_WRITE);
  assign cause = static_low ? cand_cause :
      (cand_master_load && in_step) ? QN_CAUSE_MASTER_WRITE :
      (cand_cause != QN_CAUSE_NONE) ? cand_cause :
      (cand_step && in_step) ? QN_CAUSE_STEP_NESTED :
      (cand_commit && !in_step) ? QN_CAUSE_COMMIT_NOSTEP : QN_CAUSE_NONE;
  assign fetch_cause = cand_decerr ? QN_CAUSE_FETCH_DECERR : QN_CAUSE_FETCH_SLVERR;

  // what the candidate does
  assign silent = !cand_marker && (cand_nop || (discard && !cand_commit));
  assign fault_cmd = cand_marker || (!silent && !discard && (cause != QN_CAUSE_NONE));
  assign need_dispatch = !cand_marker && !cand_nop &&
      (cand_commit ? (discard || in_step || (cause == QN_CAUSE_NONE)) :
      (!discard && (cause == QN_CAUSE_NONE)));
  assign skip = cand_commit && (discard || (cause != QN_CAUSE_NONE));
  assign barrier = cand_step || cand_commit;

  assign unit_busy = (cand_unit == QN_UNIT_DMA) ? cmd_dma_valid :
      (cand_unit == QN_UNIT_ARR) ? cmd_dist_valid :
      (cand_unit == QN_UNIT_VEC) ? cmd_vseq_valid : cmd_upd_valid;
  assign dispatch_ok = !unit_busy && !sb_full && (barrier ? sb_empty : !cand_hazard);

  assign cand_retire = cand_valid && !hold && (!need_dispatch || dispatch_ok);
  assign cand_alloc = cand_retire && need_dispatch;

  assign load_dma = cand_alloc && (cand_unit == QN_UNIT_DMA);
  assign load_dist = cand_alloc && (cand_unit == QN_UNIT_ARR);
  assign load_vseq = cand_alloc && (cand_unit == QN_UNIT_VEC);
  assign load_upd = cand_alloc && (cand_unit == QN_UNIT_UPD);

  // step and discard state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_step       <= 1'b0;
      discard       <= 1'b0;
      abort_pending <= 1'b0;
    end else begin
      if (abort) abort_pending <= 1'b1;
      else if (abort_go) abort_pending <= 1'b0;

      if (cand_alloc && cand_step) begin
        in_step <= 1'b1;
      end else if (cand_alloc && cand_commit) begin
        in_step <= 1'b0;
        discard <= 1'b0;
      end else if (in_step && ((fault_valid && fault_in_step) || abort_go ||
                               (cand_retire && fault_cmd))) begin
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
      err_valid     <= fault_valid || abort_go || (cand_retire && fault_cmd);
      cmd_upd_fault <= fault_valid || abort_go || (cand_retire && fault_cmd);
      if (fault_valid) begin
        err_index <= fault_index;
        err_cause <= fault_cause;
      end else if (abort_go) begin
        err_index <= abort_index;
        err_cause <= QN_CAUSE_ABORT;
      end else if (cand_retire && fault_cmd) begin
        err_index <= cand_index;
        err_cause <= cand_marker ? fetch_cause : cause;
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
      cmd_dma_cmd <= cand_cmd;
      cmd_dma_tag <= alloc_tag;
    end
    if (load_dist) begin
      cmd_dist_cmd <= cand_cmd;
      cmd_dist_tag <= alloc_tag;
    end
    if (load_vseq) begin
      cmd_vseq_cmd <= cand_cmd;
      cmd_vseq_tag <= alloc_tag;
    end
    if (load_upd) begin
      cmd_upd_cmd   <= cand_cmd;
      cmd_upd_tag   <= alloc_tag;
      cmd_upd_skip  <= skip;
      cmd_upd_index <= cand_index;
    end
  end

endmodule
