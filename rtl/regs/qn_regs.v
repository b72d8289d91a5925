// APB register file with the interrupt and the performance counters.
// A read is decoded in the setup phase and its data and PSLVERR are registered at the edge that
// ends it, so the access phase still needs no wait state. Hardware events set interrupt causes
// and win over a write-one-to-clear in the same cycle. Loss-scale writes are held until the next
// STEP_BEGIN, and the health record is latched at STEP_DONE so that a soft reset keeps it.
module qn_regs #(
    parameter integer MAC_W = 9
) (
    input  wire             clk,
    input  wire             rst_n,

    // APB
    input  wire [     11:0] apb_paddr,
    input  wire             apb_psel,
    input  wire             apb_penable,
    input  wire             apb_pwrite,
    input  wire [     31:0] apb_pwdata,
    output reg  [     31:0] apb_prdata,
    output reg              apb_pready,
    output reg              apb_pslverr,
    output reg              irq,

    // command processor
    output reg              regs_cmd_enable,
    output wire [    39:8]  regs_cmd_ring_base,
    output reg  [      4:0] regs_cmd_ring_log2,
    output reg  [     15:0] regs_cmd_head,
    output reg              regs_cmd_tail_wr,
    output reg  [     15:0] regs_cmd_tail_wdata,
    output reg              regs_cmd_abort,
    output reg              regs_cmd_halt_clear,
    output reg              regs_cmd_soft_reset,
    input  wire [     15:0] cmd_regs_tail,
    input  wire             cmd_regs_err_valid,
    input  wire [     15:0] cmd_regs_err_index,
    input  wire [      7:0] cmd_regs_err_cause,
    input  wire             cmd_regs_fetch_halt,
    input  wire             cmd_regs_halted,
    input  wire             cmd_regs_busy,
    input  wire             cmd_regs_soft_reset_busy,
    input  wire             cmd_regs_tail_load,
    input  wire [     15:0] cmd_regs_tail_value,
    input  wire             cmd_regs_enable_clear,
    input  wire             unit_rst_n,

    // DMA
    input  wire             dma_regs_fetch_busy,

    // update unit
    output reg              regs_upd_exp_held,
    output reg  [      7:0] regs_upd_exp_value,
    output reg  [      7:0] regs_upd_exp_min,
    output reg  [      7:0] regs_upd_exp_max,
    output reg  [     15:0] regs_upd_interval,
    output reg  [     31:0] regs_upd_clip,
    output wire [    39:5]  regs_upd_rec_base,
    output reg  [      3:0] regs_upd_rec_log2,
    output reg              regs_upd_pend_clear,
    output reg  [      7:0] regs_upd_err_cause,
    input  wire             upd_regs_exp_taken,
    input  wire [      7:0] upd_regs_exp,
    input  wire [     15:0] upd_regs_clean,
    input  wire [     31:0] upd_regs_step,
    input  wire             upd_regs_pending,
    input  wire             upd_regs_in_step,
    input  wire             upd_regs_step_faulted,
    input  wire             upd_regs_committing,
    input  wire             upd_regs_step_skipped,
    input  wire             upd_regs_step_done,
    input  wire [     31:0] upd_regs_h_step,
    input  wire [     31:0] upd_regs_h_norm,
    input  wire [     31:0] upd_regs_h_nonfinite,
    input  wire [     31:0] upd_regs_h_flags,
    input  wire             upd_regs_err_valid,
    input  wire [     15:0] upd_regs_err_index,
    input  wire [      7:0] upd_regs_err_cause,

    // distributor
    input  wire [MAC_W-1:0] dist_regs_macs,
    input  wire             dist_regs_busy
);

  `include "qn_params.vh"
  `include "qn_regmap.vh"

  localparam [4:0] RING_LOG2_MIN = 5'd4;
  localparam [4:0] RING_LOG2_MAX = 5'd16;
  localparam [3:0] REC_LOG2_MAX = 4'd12;

  reg  [39:8] ring_base;
  reg  [39:5] rec_base;
  reg  [15:0] err_index;
  reg  [ 7:0] err_cause;
  reg  [QN_IRQ_W-1:0] irq_status;
  reg  [QN_IRQ_W-1:0] irq_enable;
  reg  [31:0] skip_step;
  reg  [31:0] health_step;
  reg  [31:0] health_norm;
  reg  [31:0] health_nonfinite;
  reg  [31:0] health_flags;
  reg  [63:0] perf_cycles;
  reg  [63:0] perf_busy;
  reg  [63:0] perf_macs;
  reg  [31:0] perf_high;
  reg         busy_seen;
  reg         exp_written;

  // the tail lives in the command processor, which a soft reset clears, so we keep it here and
  // write it back once the unit reset is over
  localparam [1:0] RESTORE_IDLE = 2'd0;
  localparam [1:0] RESTORE_ASSERT = 2'd1;
  localparam [1:0] RESTORE_RELEASE = 2'd2;
  localparam [1:0] RESTORE_WRITE = 2'd3;
  reg  [ 1:0] restore_state;
  reg  [15:0] kept_tail;
  wire        restoring = (restore_state != RESTORE_IDLE);
  // The command processor raises its busy flag one cycle after the CTRL write, and a read
  // right behind that write samples in this gap, so we count the request pulse in too.
  wire        soft_resetting = regs_cmd_soft_reset || cmd_regs_soft_reset_busy || restoring;

  assign regs_cmd_ring_base = ring_base;
  assign regs_upd_rec_base  = rec_base;

  // access decode
  // Every cycle of a transfer before its last one samples the read, which without wait states
  // is exactly the setup cycle. After reset the first access phase can wait once, and we sample
  // again at its end to keep the data.
  wire        access = apb_psel && apb_penable && apb_pready;
  wire        write = access && apb_pwrite;
  wire        capture = apb_psel && !access;
  wire        read = capture && !apb_pwrite;
  wire [11:0] offset = apb_paddr;
  reg         mapped;
  reg  [31:0] read_value;

  // The fetch unit takes a tail write one cycle after the APB write, so we return the written
  // value in that cycle to keep a read behind the write coherent. A RING_LOG2 write reaches the
  // fetch unit's tail and the kept tail a cycle late, so every source is reduced by the current
  // ring size here.
  wire [15:0] tail_mask = ~(16'hFFFF << regs_cmd_ring_log2);
  wire [15:0] tail_value = (restoring ? kept_tail :
                            regs_cmd_tail_wr ? regs_cmd_tail_wdata : cmd_regs_tail) & tail_mask;

  // The ring term comes from the registers as written, so BUSY follows a doorbell or a CTRL write
  // at once on both edges. The command processor's flag covers commands queued, in decode or in
  // flight. The DMA's flag covers a ring read from ARVALID through the cycle its last beat is
  // handed to the fetcher, and it falls at the edge at which the tail and the queue take that beat.
  wire        halted = cmd_regs_halted && !regs_cmd_halt_clear;
  wire        ring_pending = regs_cmd_enable && !halted &&
                             (|((regs_cmd_head ^ cmd_regs_tail) & tail_mask));
  wire        busy = ring_pending || cmd_regs_busy || dma_regs_fetch_busy;

  always @(*) begin
    mapped     = 1'b1;
    read_value = 32'd0;
    case (offset)
      QN_REG_ID:           read_value = QN_ID_VALUE;
      QN_REG_CTRL:         read_value = {31'd0, regs_cmd_enable};
      QN_REG_STATUS: begin
        read_value[QN_STAT_BUSY]         = busy;
        read_value[QN_STAT_IN_STEP]      = upd_regs_in_step;
        read_value[QN_STAT_HALTED]       = halted;
        read_value[QN_STAT_SOFT_RESET]   = soft_resetting;
        read_value[QN_STAT_PENDING]      = upd_regs_pending;
        read_value[QN_STAT_STEP_FAULTED] = upd_regs_step_faulted;
        read_value[QN_STAT_COMMITTING]   = upd_regs_committing;
      end
      QN_REG_RING_BASE_LO: read_value = {ring_base[31:8], 8'd0};
      QN_REG_RING_BASE_HI: read_value = {24'd0, ring_base[39:32]};
      QN_REG_RING_LOG2:    read_value = {27'd0, regs_cmd_ring_log2};
      QN_REG_RING_HEAD:    read_value = {16'd0, regs_cmd_head};
      QN_REG_RING_TAIL:    read_value = {16'd0, tail_value};
      QN_REG_ERR_INDEX:    read_value = {16'd0, err_index};
      QN_REG_ERR_CAUSE:    read_value = {24'd0, err_cause};
      QN_REG_IRQ_STATUS:   read_value = {{(32 - QN_IRQ_W) {1'b0}}, irq_status};
      QN_REG_IRQ_ENABLE:   read_value = {{(32 - QN_IRQ_W) {1'b0}}, irq_enable};
      QN_REG_LS_EXP:       read_value = {24'd0, upd_regs_exp};
      QN_REG_LS_MIN:       read_value = {24'd0, regs_upd_exp_min};
      QN_REG_LS_MAX:       read_value = {24'd0, regs_upd_exp_max};
      QN_REG_LS_INTERVAL:  read_value = {16'd0, regs_upd_interval};
      QN_REG_LS_CLEAN:     read_value = {16'd0, upd_regs_clean};
      QN_REG_CLIP:         read_value = regs_upd_clip;
      QN_REG_REC_BASE_LO:  read_value = {rec_base[31:5], 5'd0};
      QN_REG_REC_BASE_HI:  read_value = {24'd0, rec_base[39:32]};
      QN_REG_REC_LOG2:     read_value = {28'd0, regs_upd_rec_log2};
      QN_REG_STEP_COUNT:   read_value = upd_regs_step;
      QN_REG_SKIP_STEP:    read_value = skip_step;
      QN_REG_H_STEP:       read_value = health_step;
      QN_REG_H_NORM:       read_value = health_norm;
      QN_REG_H_NONFINITE:  read_value = health_nonfinite;
      QN_REG_H_FLAGS:      read_value = health_flags;
      QN_REG_PERF_CTRL:    read_value = 32'd0;
      QN_REG_PERF_CYC_LO:  read_value = perf_cycles[31:0];
      QN_REG_PERF_CYC_HI:  read_value = perf_high;
      QN_REG_PERF_BUSY_LO: read_value = perf_busy[31:0];
      QN_REG_PERF_BUSY_HI: read_value = perf_high;
      QN_REG_PERF_MAC_LO:  read_value = perf_macs[31:0];
      QN_REG_PERF_MAC_HI:  read_value = perf_high;
      default:             mapped = 1'b0;
    endcase
  end

  wire write_ok = write && mapped;
  wire [QN_IRQ_W-1:0] irq_events;
  assign irq_events[QN_IRQ_STEP_DONE]    = upd_regs_step_done;
  assign irq_events[QN_IRQ_STEP_SKIPPED] = upd_regs_step_skipped;
  assign irq_events[QN_IRQ_ERROR]        = cmd_regs_err_valid || upd_regs_err_valid;
  assign irq_events[QN_IRQ_FETCH_HALT]   = cmd_regs_fetch_halt;
  assign irq_events[QN_IRQ_IDLE]         = busy_seen && !busy;
  assign irq_events[QN_IRQ_SOFT_RESET]   = (restore_state == RESTORE_WRITE);

  wire [4:0] ring_log2_write = apb_pwdata[4:0];
  wire       ring_log2_legal = (ring_log2_write >= RING_LOG2_MIN) &&
                               (ring_log2_write <= RING_LOG2_MAX);
  wire       perf_clear = write_ok && (offset == QN_REG_PERF_CTRL) && apb_pwdata[0];
  wire       exp_write = write_ok && (offset == QN_REG_LS_EXP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_pready          <= 1'b0;
      apb_prdata          <= 32'd0;
      apb_pslverr         <= 1'b0;
      irq                 <= 1'b0;
      regs_cmd_enable     <= 1'b0;
      ring_base           <= 32'd0;
      regs_cmd_ring_log2  <= QN_RING_LOG2_RESET;
      regs_cmd_head       <= 16'd0;
      regs_cmd_tail_wr    <= 1'b0;
      regs_cmd_tail_wdata <= 16'd0;
      regs_cmd_abort      <= 1'b0;
      regs_cmd_halt_clear <= 1'b0;
      regs_cmd_soft_reset <= 1'b0;
      regs_upd_exp_held   <= 1'b0;
      regs_upd_exp_value  <= QN_LS_EXP_RESET;
      regs_upd_exp_min    <= QN_LS_MIN_RESET;
      regs_upd_exp_max    <= QN_LS_MAX_RESET;
      regs_upd_interval   <= QN_LS_INTERVAL_RESET;
      regs_upd_clip       <= QN_CLIP_RESET;
      rec_base            <= 35'd0;
      regs_upd_rec_log2   <= 4'd0;
      regs_upd_pend_clear <= 1'b0;
      regs_upd_err_cause  <= 8'd0;
      err_index           <= 16'd0;
      err_cause           <= 8'd0;
      irq_status          <= {QN_IRQ_W{1'b0}};
      irq_enable          <= {QN_IRQ_W{1'b0}};
      skip_step           <= 32'd0;
      health_step         <= 32'd0;
      health_norm         <= 32'd0;
      health_nonfinite    <= 32'd0;
      health_flags        <= 32'd0;
      perf_cycles         <= 64'd0;
      perf_busy           <= 64'd0;
      perf_macs           <= 64'd0;
      perf_high           <= 32'd0;
      busy_seen           <= 1'b0;
      exp_written         <= 1'b0;
      restore_state       <= RESTORE_IDLE;
      kept_tail           <= 16'd0;
    end else begin
      apb_pready          <= 1'b1;
      apb_prdata          <= (read && mapped) ? read_value : 32'd0;
      apb_pslverr         <= capture && !mapped;
      irq                 <= |(irq_status & irq_enable);
      regs_cmd_tail_wr    <= 1'b0;
      regs_cmd_abort      <= 1'b0;
      regs_cmd_halt_clear <= 1'b0;
      regs_cmd_soft_reset <= 1'b0;
      regs_upd_pend_clear <= 1'b0;
      busy_seen           <= busy;
      exp_written         <= exp_write;

      // register writes
      if (write_ok) begin
        case (offset)
          QN_REG_CTRL: begin
            // A soft reset owns ENABLE and SOFT_RESET until its tail is written back. Its request
            // clears ENABLE at once, because the flush clears it only a cycle later.
            if (!soft_resetting) begin
              regs_cmd_enable     <= apb_pwdata[QN_CTRL_ENABLE] && !apb_pwdata[QN_CTRL_SOFT_RESET];
              regs_cmd_soft_reset <= apb_pwdata[QN_CTRL_SOFT_RESET];
            end
            regs_cmd_abort      <= apb_pwdata[QN_CTRL_ABORT];
            regs_cmd_halt_clear <= apb_pwdata[QN_CTRL_HALT_CLEAR];
            regs_upd_pend_clear <= apb_pwdata[QN_CTRL_PEND_CLEAR];
          end
          QN_REG_RING_BASE_LO: ring_base[31:8] <= apb_pwdata[31:8];
          QN_REG_RING_BASE_HI: ring_base[39:32] <= apb_pwdata[7:0];
          QN_REG_RING_LOG2: begin
            if (ring_log2_legal) begin
              regs_cmd_ring_log2 <= ring_log2_write;
            end
          end
          QN_REG_RING_HEAD: regs_cmd_head <= apb_pwdata[15:0];
          QN_REG_RING_TAIL: begin
            if (!regs_cmd_enable && !soft_resetting) begin
              regs_cmd_tail_wr    <= 1'b1;
              regs_cmd_tail_wdata <= apb_pwdata[15:0];
            end
          end
          QN_REG_IRQ_ENABLE: irq_enable <= apb_pwdata[QN_IRQ_W-1:0];
          QN_REG_LS_MIN: regs_upd_exp_min <= apb_pwdata[7:0];
          QN_REG_LS_MAX: regs_upd_exp_max <= apb_pwdata[7:0];
          QN_REG_LS_INTERVAL: regs_upd_interval <= apb_pwdata[15:0];
          QN_REG_CLIP: regs_upd_clip <= apb_pwdata;
          QN_REG_REC_BASE_LO: rec_base[31:5] <= apb_pwdata[31:5];
          QN_REG_REC_BASE_HI: rec_base[39:32] <= apb_pwdata[7:0];
          QN_REG_REC_LOG2: begin
            if (apb_pwdata[3:0] <= REC_LOG2_MAX) begin
              regs_upd_rec_log2 <= apb_pwdata[3:0];
            end
          end
          default: begin
          end
        endcase
      end

      // The kept tail is reduced by every ring size written during the restore, as the fetch
      // unit's tail would be, so it ends modulo the smallest of them.
      if (restoring) begin
        kept_tail <= kept_tail & tail_mask;
      end

      // tail kept over the unit reset
      case (restore_state)
        RESTORE_IDLE: begin
          if (cmd_regs_tail_load) begin
            kept_tail     <= cmd_regs_tail_value;
            restore_state <= RESTORE_ASSERT;
          end
        end
        RESTORE_ASSERT: begin
          if (!unit_rst_n) begin
            restore_state <= RESTORE_RELEASE;
          end
        end
        RESTORE_RELEASE: begin
          if (unit_rst_n) begin
            restore_state <= RESTORE_WRITE;
          end
        end
        default: begin
          regs_cmd_tail_wr    <= 1'b1;
          regs_cmd_tail_wdata <= kept_tail & tail_mask;
          restore_state       <= RESTORE_IDLE;
        end
      endcase

      // the soft reset clears ENABLE again in its flush cycle
      if (cmd_regs_enable_clear) begin
        regs_cmd_enable <= 1'b0;
      end

      // The update unit reports a take one cycle after it sampled the held value, so a write in
      // the sampling cycle stays held for the next STEP_BEGIN.
      if (exp_write) begin
        regs_upd_exp_held  <= 1'b1;
        regs_upd_exp_value <= apb_pwdata[7:0];
      end else if (upd_regs_exp_taken && !exp_written) begin
        regs_upd_exp_held <= 1'b0;
      end

      // error record, the update unit's error belongs to the older command
      if (upd_regs_err_valid) begin
        err_index <= upd_regs_err_index;
        err_cause <= upd_regs_err_cause;
      end else if (cmd_regs_err_valid) begin
        err_index <= cmd_regs_err_index;
        err_cause <= cmd_regs_err_cause;
      end
      regs_upd_err_cause <= cmd_regs_err_valid ? cmd_regs_err_cause : err_cause;

      // interrupt causes, a hardware set wins over a clear
      if (write_ok && offset == QN_REG_IRQ_STATUS) begin
        irq_status <= (irq_status & ~apb_pwdata[QN_IRQ_W-1:0]) | irq_events;
      end else begin
        irq_status <= irq_status | irq_events;
      end

      // health record
      if (upd_regs_step_skipped) begin
        skip_step <= upd_regs_step;
      end
      if (upd_regs_step_done) begin
        health_step      <= upd_regs_h_step;
        health_norm      <= upd_regs_h_norm;
        health_nonfinite <= upd_regs_h_nonfinite;
        health_flags     <= upd_regs_h_flags;
      end

      // performance counters
      if (perf_clear) begin
        perf_cycles <= 64'd0;
        perf_busy   <= 64'd0;
        perf_macs   <= 64'd0;
      end else begin
        if (busy) perf_cycles <= perf_cycles + 64'd1;
        if (dist_regs_busy) perf_busy <= perf_busy + 64'd1;
        perf_macs   <= perf_macs + {{(64 - MAC_W) {1'b0}}, dist_regs_macs};
      end

      // consistent 64-bit reads
      if (read) begin
        case (offset)
          QN_REG_PERF_CYC_LO:  perf_high <= perf_cycles[63:32];
          QN_REG_PERF_BUSY_LO: perf_high <= perf_busy[63:32];
          QN_REG_PERF_MAC_LO:  perf_high <= perf_macs[63:32];
          default: begin
          end
        endcase
      end
    end
  end

endmodule
