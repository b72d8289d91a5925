// Cover points of the test plan, bound next to the unit checkers

// One file holds the cover modules of every unit.
/* verilator lint_off DECLFILENAME */

// verilator lint_off SYNCASYNCNET
// The cover points sample rst_n synchronously while the units reset asynchronously.

module qn_regs_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       cmd_regs_err_valid,
    input logic [7:0] cmd_regs_err_cause,
    input logic       upd_regs_err_valid,
    input logic [7:0] upd_regs_err_cause,
    input logic       upd_regs_step_skipped,
    input logic       upd_regs_step_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_causes.vh"
  /* verilator lint_on UNUSEDPARAM */

  logic [7:0] cause;
  logic       error;

  // Both sources are merged as the register file merges them, the update unit first.
  assign error = cmd_regs_err_valid || upd_regs_err_valid;
  assign cause = upd_regs_err_valid ? upd_regs_err_cause : cmd_regs_err_cause;

  // validation causes
  c_cause_opcode :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_OPCODE);
  c_cause_spad_extent :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_SPAD_EXTENT);
  c_cause_mem_extent :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_MEM_EXTENT);
  c_cause_kernel :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_KERNEL);
  c_cause_align :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_ALIGN);
  c_cause_master_write :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_MASTER_WRITE);
  c_cause_field :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_FIELD);
  c_cause_step_nested :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_STEP_NESTED);
  c_cause_commit_nostep :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_COMMIT_NOSTEP);
  c_cause_commit_table :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_COMMIT_TABLE);

  // bus and abort causes
  c_cause_axi_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_AXI_SLVERR);
  c_cause_axi_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_AXI_DECERR);
  c_cause_fetch_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_FETCH_SLVERR);
  c_cause_fetch_decerr :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_FETCH_DECERR);
  c_cause_rec_write :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_REC_WRITE);
  c_cause_abort :
  cover property (@(posedge clk) disable iff (!rst_n) error && cause == QN_CAUSE_ABORT);

  // step outcomes
  c_step_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) upd_regs_step_skipped);
  c_step_done :
  cover property (@(posedge clk) disable iff (!rst_n) upd_regs_step_done);

endmodule

module qn_top_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       unit_rst_n,
    input logic       regs_cmd_soft_reset,
    input logic       dma_idle,
    input logic       dist_regs_busy,
    input logic       axi_rvalid,
    input logic       axi_rready,
    input logic [1:0] axi_rresp,
    input logic       axi_rlast,
    input logic       dist_arr_mode,
    input logic       dist_wb_desc_valid,
    input logic       wb_dist_desc_ready,
    input logic       dist_wb_desc_last,
    input logic [2:0] dist_wb_desc_tag,
    input logic       wb_cmd_arr_done,
    input logic [2:0] wb_cmd_arr_tag
);

  // Mode A commands whose last descriptor the writeback has taken but whose words it has not all
  // written yet, by tag. A soft reset drops them without a done, so the unit reset clears the set.
  logic [7:0] mode_a_pending;
  logic       mode_before;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      mode_a_pending <= 8'd0;
      mode_before    <= 1'b0;
    end else begin
      mode_before <= dist_arr_mode;
      if (wb_cmd_arr_done) mode_a_pending[wb_cmd_arr_tag] <= 1'b0;
      if (dist_wb_desc_valid && wb_dist_desc_ready && dist_wb_desc_last)
        mode_a_pending[dist_wb_desc_tag] <= 1'b1;
    end
  end

  // The array only switches to mode B once its chains and output FIFO are empty, so the mode A
  // results that can still be waiting are those inside the writeback.
  c_mode_a_to_b_results_queued :
  cover property (@(posedge clk) disable iff (!unit_rst_n)
      dist_arr_mode && !mode_before && |mode_a_pending);

  c_soft_reset_dma_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_cmd_soft_reset && !dma_idle);
  c_soft_reset_array_busy :
  cover property (@(posedge clk) disable iff (!rst_n) regs_cmd_soft_reset && dist_regs_busy);
  c_read_error_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_rvalid && axi_rready && axi_rresp != 2'b00 && !axi_rlast);

endmodule

module qn_cmd_queue_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] count
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  c_cmd_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) count == 6'(QN_CMDQ_DEPTH));

endmodule

module qn_dma_rd_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] rd_slot_busy
);

  c_reads_all_slots :
  cover property (@(posedge clk) disable iff (!rst_n) &rd_slot_busy);

endmodule

module qn_dma_wr_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] wr_outstanding,
    input logic       axi_bvalid,
    input logic       axi_bready,
    input logic [1:0] axi_bresp
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  c_writes_all_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) wr_outstanding == 5'(QN_WR_OUTSTANDING));

  // A failing burst with later bursts of the store still open
  c_write_slverr_mid_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      axi_bvalid && axi_bready && axi_bresp == 2'b10 && wr_outstanding > 5'd1);

endmodule

module qn_array_cover (
    input logic clk,
    input logic rst_n,
    input logic dist_arr_mode,
    input logic arr_wb_b_valid
);

  logic mode_before;

  always_ff @(posedge clk) begin
    if (!rst_n) mode_before <= 1'b0;
    else mode_before <= dist_arr_mode;
  end

  // a mode B result still on its way to the writeback when mode A starts
  c_mode_b_to_a_results_queued :
  cover property (@(posedge clk) disable iff (!rst_n)
      !dist_arr_mode && mode_before && arr_wb_b_valid);

endmodule

module qn_wb_wport_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         entry_push,
    input logic         entry_word,
    input logic         entry_fence,
    input logic         entry_numeric,
    input logic [255:0] entry_data
);

  // Bits 254:247 hold the exponent of the top BF16 lane and of the top FP32 lane alike.
  c_nonfinite_last_lane_fence :
  cover property (@(posedge clk) disable iff (!rst_n)
      entry_push && entry_word && entry_fence && entry_numeric && &entry_data[254:247]);

endmodule

module qn_spad_bank_cover #(
    parameter integer PORTS    = 10,
    parameter integer RD_PORTS = 6
) (
    input logic             clk,
    input logic             rst_n,
    input logic [PORTS-1:0] bank_req
);

  c_bank_conflict :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(bank_req) >= 2);
  c_bank_read_write_conflict :
  cover property (@(posedge clk) disable iff (!rst_n)
      |bank_req[RD_PORTS-1:0] && |bank_req[PORTS-1:RD_PORTS]);
  c_bank_three_way :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(bank_req) >= 3);

endmodule

module qn_fifo_cover #(
    parameter integer DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) int'(count) == DEPTH);

endmodule

// verilator lint_on SYNCASYNCNET

bind qn_regs qn_regs_cover u_cover (.*);
bind qn_top qn_top_cover u_cover (.*);
bind qn_cmd_queue qn_cmd_queue_cover u_cover (.*);
bind qn_dma_rd qn_dma_rd_cover u_cover (.*);
bind qn_dma_wr qn_dma_wr_cover u_cover (.*);
bind qn_array qn_array_cover u_cover (.*);
bind qn_wb_wport qn_wb_wport_cover u_cover (.*);
bind qn_spad_bank qn_spad_bank_cover #(
    .PORTS(PORTS),
    .RD_PORTS(RD_PORTS)
) u_cover (.*);
bind qn_fifo qn_fifo_cover #(.DEPTH(DEPTH)) u_cover (.*);
/* verilator lint_on DECLFILENAME */
