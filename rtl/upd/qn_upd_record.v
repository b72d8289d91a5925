// Health record and register side of qn_upd. The sequencer of qn_upd tells us when to issue the
// record, when it waits for the DMA, and when to publish. We build the 32-byte record from the step
// state, hold it on the DMA port until it is taken, and then copy its fields into the health
// registers in one cycle. Table and record-write errors are reported here as one-cycle pulses.
module qn_upd_record (
    clk,
    rst_n,
    record_issue,
    record_waiting,
    record_failed,
    table_error,
    publish,
    ring_index,
    any_flag,
    flag_nonfinite,
    flag_overflow,
    flag_fault,
    flag_pending,
    flag_table,
    flag_grad_read,
    step_exp,
    scale_exp,
    step_count,
    grad_norm,
    nonfinite_count,
    first_cause,
    regs_upd_rec_base,
    regs_upd_rec_log2,
    upd_regs_step_done,
    upd_regs_h_step,
    upd_regs_h_norm,
    upd_regs_h_nonfinite,
    upd_regs_h_flags,
    upd_regs_err_valid,
    upd_regs_err_index,
    upd_regs_err_cause,
    upd_dma_rec_valid,
    dma_upd_rec_ready,
    upd_dma_rec_addr,
    upd_dma_rec_data
);

  `include "qn_params.vh"
  `include "qn_causes.vh"
  `include "qn_regmap.vh"

  localparam integer SKIP_CAUSES = QN_HF_CAUSE_W;
  localparam integer RECORD_BASE_W = QN_AXI_AW - QN_REC_OFFSET_W;
  localparam integer RECORD_STEP = 0;
  localparam integer RECORD_NORM = 1;
  localparam integer RECORD_NONFINITE = 2;
  localparam integer RECORD_FLAGS = 3;
  localparam integer RECORD_CAUSE = 4;

  input wire clk;
  input wire rst_n;

  // sequencer
  input wire record_issue;
  input wire record_waiting;
  input wire record_failed;
  input wire table_error;
  input wire publish;
  input wire [QN_RING_IDX_W-1:0] ring_index;

  // step state
  input wire any_flag;
  input wire flag_nonfinite;
  input wire flag_overflow;
  input wire flag_fault;
  input wire flag_pending;
  input wire flag_table;
  input wire flag_grad_read;
  input wire [QN_LS_EXP_W-1:0] step_exp;
  input wire [QN_LS_EXP_W-1:0] scale_exp;
  input wire [QN_STEP_W-1:0] step_count;
  input wire [QN_FP32_W-1:0] grad_norm;
  input wire [QN_NONFINITE_W-1:0] nonfinite_count;
  input wire [QN_CAUSE_W-1:0] first_cause;

  // registers
  input wire [QN_AXI_AW-1:QN_REC_OFFSET_W] regs_upd_rec_base;
  input wire [QN_REC_LOG2_W-1:0] regs_upd_rec_log2;
  output reg upd_regs_step_done;
  output reg [QN_REC_FIELD_W-1:0] upd_regs_h_step;
  output reg [QN_REC_FIELD_W-1:0] upd_regs_h_norm;
  output reg [QN_REC_FIELD_W-1:0] upd_regs_h_nonfinite;
  output reg [QN_REC_FIELD_W-1:0] upd_regs_h_flags;
  output reg upd_regs_err_valid;
  output reg [QN_RING_IDX_W-1:0] upd_regs_err_index;
  output reg [QN_CAUSE_W-1:0] upd_regs_err_cause;

  // health record
  output reg upd_dma_rec_valid;
  input wire dma_upd_rec_ready;
  output reg [QN_AXI_AW-1:0] upd_dma_rec_addr;
  output reg [QN_WORD_W-1:0] upd_dma_rec_data;

  // record slot and contents
  wire [QN_REC_SLOT_W-1:0] slot_mask = ~({QN_REC_SLOT_W{1'b1}} << regs_upd_rec_log2);
  wire [QN_REC_SLOT_W-1:0] record_slot = step_count[QN_REC_SLOT_W-1:0] & slot_mask;
  wire [RECORD_BASE_W-1:0] record_base =
      regs_upd_rec_base + {{(RECORD_BASE_W - QN_REC_SLOT_W) {1'b0}}, record_slot};
  reg [SKIP_CAUSES-1:0] skip_causes;
  reg [QN_REC_FIELD_W-1:0] health_flags;
  reg [QN_WORD_W-1:0] record_data;

  always @(*) begin
    skip_causes = {SKIP_CAUSES{1'b0}};
    skip_causes[QN_SKIP_NONFINITE] = flag_nonfinite;
    skip_causes[QN_SKIP_OVERFLOW] = flag_overflow;
    skip_causes[QN_SKIP_FAULT] = flag_fault;
    skip_causes[QN_SKIP_PENDING] = flag_pending;
    skip_causes[QN_SKIP_TABLE] = flag_table;
    skip_causes[QN_SKIP_GRAD_READ] = flag_grad_read;
  end

  always @(*) begin
    health_flags = {QN_REC_FIELD_W{1'b0}};
    health_flags[QN_HF_SKIPPED] = any_flag;
    health_flags[QN_HF_CAUSE_LSB+:QN_HF_CAUSE_W] = skip_causes;
    health_flags[QN_HF_EXP_LSB+:QN_LS_EXP_W] = step_exp;
    health_flags[QN_HF_NEXT_EXP_LSB+:QN_LS_EXP_W] = scale_exp;
  end

  always @(*) begin
    record_data = {QN_WORD_W{1'b0}};
    record_data[RECORD_STEP*QN_REC_FIELD_W+:QN_STEP_W] = step_count;
    record_data[RECORD_NORM*QN_REC_FIELD_W+:QN_FP32_W] = grad_norm;
    record_data[RECORD_NONFINITE*QN_REC_FIELD_W+:QN_NONFINITE_W] = nonfinite_count;
    record_data[RECORD_FLAGS*QN_REC_FIELD_W+:QN_REC_FIELD_W] = health_flags;
    record_data[RECORD_CAUSE*QN_REC_FIELD_W+:QN_CAUSE_W] = first_cause;
  end

  // record write
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_dma_rec_valid <= 1'b0;
      upd_dma_rec_addr  <= {QN_AXI_AW{1'b0}};
      upd_dma_rec_data  <= {QN_WORD_W{1'b0}};
    end else begin
      if (record_issue) begin
        upd_dma_rec_valid <= 1'b1;
        upd_dma_rec_addr  <= {record_base, {QN_REC_OFFSET_W{1'b0}}};
        upd_dma_rec_data  <= record_data;
      end

      if (record_waiting && upd_dma_rec_valid && dma_upd_rec_ready) begin
        upd_dma_rec_valid <= 1'b0;
      end
    end
  end

  // error pulses and published fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_regs_step_done   <= 1'b0;
      upd_regs_h_step      <= {QN_STEP_W{1'b0}};
      upd_regs_h_norm      <= {QN_FP32_W{1'b0}};
      upd_regs_h_nonfinite <= {QN_NONFINITE_W{1'b0}};
      upd_regs_h_flags     <= {QN_REC_FIELD_W{1'b0}};
      upd_regs_err_valid   <= 1'b0;
      upd_regs_err_index   <= {QN_RING_IDX_W{1'b0}};
      upd_regs_err_cause   <= {QN_CAUSE_W{1'b0}};
    end else begin
      upd_regs_step_done <= 1'b0;
      upd_regs_err_valid <= 1'b0;

      if (table_error) begin
        upd_regs_err_valid <= 1'b1;
        upd_regs_err_index <= ring_index;
        upd_regs_err_cause <= QN_CAUSE_COMMIT_TABLE;
      end

      if (record_failed) begin
        upd_regs_err_valid <= 1'b1;
        upd_regs_err_index <= ring_index;
        upd_regs_err_cause <= QN_CAUSE_REC_WRITE;
      end

      if (publish) begin
        upd_regs_step_done   <= 1'b1;
        upd_regs_h_step      <= step_count;
        upd_regs_h_norm      <= grad_norm;
        upd_regs_h_nonfinite <= nonfinite_count;
        upd_regs_h_flags     <= health_flags;
      end
    end
  end

endmodule
