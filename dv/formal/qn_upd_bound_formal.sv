// Formal harness for the length of a small COMMIT of qn_upd
module qn_upd_bound_formal (
    input wire         clk,

    // table choices
    input wire [  1:0] entry_choice0,
    input wire [  1:0] entry_choice1,
    input wire [ 31:0] clip,

    // scratchpad, writeback and record port
    input wire         grant,
    input wire         wb_ready,
    input wire         wb_written,
    input wire         rec_ready,
    input wire         rec_done,
    input wire         read_bad
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  // longest stall of the scratchpad grant, the writeback ready and the written report
  localparam integer STALL = 2;

`ifdef QN_FORMAL_TWO_ENTRIES
  localparam integer ENTRIES = 2;
`else
  localparam integer ENTRIES = 1;
`endif

  // Cycles per unit state of a COMMIT. COMMIT, CHECK and NORM come from the progress task, and pass
  // 1 is our estimate, which tasks one and two check. The pass 2 tasks prove the pass 2 figures,
  // one for a single entry and two for the parts of a two-entry pass 2 split at its second entry.
  localparam integer COMMIT_CYCLES = 5;
  localparam integer CHECK_CYCLES = 2 + 11 * ENTRIES;
  localparam integer PASS_ONE_CYCLES = 20 + 44 * ENTRIES;
  localparam integer NORM_CYCLES = 164;
`ifdef QN_FORMAL_ONE_ENTRY_CYCLES
  localparam integer ONE_ENTRY_CYCLES = `QN_FORMAL_ONE_ENTRY_CYCLES;
`else
  localparam integer ONE_ENTRY_CYCLES = 81;
`endif
  localparam integer FIRST_ENTRY_CYCLES = 74;
  localparam integer LAST_ENTRY_CYCLES = 80;
  localparam integer PASS_TWO_CYCLES = (ENTRIES == 1) ? ONE_ENTRY_CYCLES :
                                       FIRST_ENTRY_CYCLES + LAST_ENTRY_CYCLES - 1;

  // last value of commit_cycles in each state, and in the cycle of the record request
  localparam integer LAST_COMMIT = COMMIT_CYCLES;
  localparam integer LAST_CHECK = LAST_COMMIT + CHECK_CYCLES;
  localparam integer LAST_PASS_ONE = LAST_CHECK + PASS_ONE_CYCLES;
  localparam integer LAST_SKIP = LAST_PASS_ONE + 1;
  localparam integer LAST_NORM = LAST_PASS_ONE + NORM_CYCLES;
  localparam integer LAST_PASS_TWO = LAST_NORM + PASS_TWO_CYCLES;
  localparam integer LAST_SCALE_UP = LAST_PASS_TWO + 1;
  localparam integer SKIP_BOUND = LAST_SKIP + 3;
  localparam integer BOUND = LAST_SCALE_UP + 2;
  localparam integer COUNT_W = 10;

  localparam [12:0] TABLE_ADDR = 13'd0;

`ifdef QN_FORMAL_NO_RESET
  // The NORM and pass 2 tasks start halfway through a COMMIT, with every register free except the
  // ones their start state pins down, so no reset is applied.
  wire rst_n = 1'b1;
  reg  first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
`else
  // reset for the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;
`endif

  wire         upd_cmd_ready;
  wire         upd_cmd_done;
  wire         upd_spad_rd_req;
  wire [ 12:0] upd_spad_rd_addr;
  reg          spad_upd_rd_valid;
  reg  [255:0] spad_upd_rd_data;
  wire         upd_wb_valid;
  wire         upd_dma_rec_valid;

  // STEP_BEGIN, then one COMMIT
  reg          queue_valid;
  reg          queue_commit;
  reg          two_entries;
  reg  [  1:0] entry_pick0;
  reg  [  1:0] entry_pick1;
  wire         accept = queue_valid && upd_cmd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid  <= 1'b1;
      queue_commit <= 1'b0;
      two_entries  <= (ENTRIES == 2);
      entry_pick0  <= entry_choice0;
      entry_pick1  <= entry_choice1;
    end else begin
      if (accept) queue_valid <= 1'b0;
      if (upd_cmd_done && !queue_commit) begin
        queue_valid  <= 1'b1;
        queue_commit <= 1'b1;
      end
    end
  end

  wire [127:0] cmd_upd_cmd = {88'd0, 7'd0, two_entries, 3'd0, TABLE_ADDR, 8'd0,
                              queue_commit ? QN_OP_COMMIT : QN_OP_STEP_BEGIN};

  // Each entry covers 16 elements, that is two gradient words, two master words and one copy
  // word. A pick can break the count or the step size, which sends the COMMIT down the skip path.
  function [255:0] entry_word;
    input [1:0] pick;
    input [12:0] offset;
    begin
      entry_word = 256'd0;
      entry_word[QN_F_TAB_GRAD_LSB+:QN_SPAD_AW] = 13'd16 + offset;
      entry_word[QN_F_TAB_MASTER_LSB+:QN_SPAD_AW] = 13'd6144 + offset;
      entry_word[QN_F_TAB_COPY_LSB+:QN_SPAD_AW] = 13'd32 + offset;
      entry_word[QN_F_TAB_COUNT_LSB+:QN_F_TAB_COUNT_W] = pick[0] ? 15'd0 : 15'd16;
      entry_word[QN_F_TAB_ETA_LSB+:32] = pick[1] ? 32'h7F80_0000 : 32'h3C23_D70A;
    end
  endfunction

  wire [255:0] entry0 = entry_word(entry_pick0, 13'd0);
  wire [255:0] entry1 = entry_word(entry_pick1, 13'd2);

  // scratchpad read port with the fixed latency
  reg [QN_SPAD_RD_LAT-1:0] read_pipe;
  reg [12:0] read_addr_pipe[0:QN_SPAD_RD_LAT-1];
  reg [1:0] grant_wait;
  wire [12:0] return_addr = read_addr_pipe[QN_SPAD_RD_LAT-1];
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pipe  <= 0;
      grant_wait <= 2'd0;
    end else begin
      read_pipe  <= {read_pipe[QN_SPAD_RD_LAT-2:0], upd_spad_rd_req && grant};
      grant_wait <= (upd_spad_rd_req && !grant) ? grant_wait + 2'd1 : 2'd0;
    end
    read_addr_pipe[0] <= upd_spad_rd_addr;
    for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
      read_addr_pipe[stage] <= read_addr_pipe[stage-1];
    end
  end

  // A gradient word holds an infinity in lane 0 or zeros, which is all the timing can depend on.
  wire [255:0] grad_data = {224'd0, 1'b0, read_bad ? 8'hFF : 8'h00, 23'd0};

  always @(*) begin
    spad_upd_rd_valid = read_pipe[QN_SPAD_RD_LAT-1];
    spad_upd_rd_data  = grad_data;
    if (return_addr == TABLE_ADDR) begin
      spad_upd_rd_data = entry0;
    end else if (two_entries && return_addr == TABLE_ADDR + 13'd1) begin
      spad_upd_rd_data = entry1;
    end
    if (rst_n && upd_spad_rd_req && grant_wait == STALL) assume(grant);
  end

  // writeback: accepts, then reports each word written
  reg [1:0] ready_wait;
  reg [4:0] wb_open;
  reg [1:0] written_wait;
  wire wb_accept = upd_wb_valid && wb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_wait   <= 2'd0;
      wb_open      <= 5'd0;
      written_wait <= 2'd0;
    end else begin
      ready_wait   <= (upd_wb_valid && !wb_ready) ? ready_wait + 2'd1 : 2'd0;
      wb_open      <= wb_open + {4'd0, wb_accept} - {4'd0, wb_written};
      written_wait <= (wb_open != 0 && !wb_written) ? written_wait + 2'd1 : 2'd0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (upd_wb_valid && ready_wait == STALL) assume(wb_ready);
      if (wb_open == 0) assume(!wb_written);
      if (written_wait == STALL) assume(wb_written);
    end
  end

  // record port: takes the record, then completes it
  reg record_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_open <= 1'b0;
    end else if (upd_dma_rec_valid && rec_ready) begin
      record_open <= 1'b1;
    end else if (rec_done) begin
      record_open <= 1'b0;
    end
  end

  always @(*) begin
    if (rst_n && !record_open) assume(!rec_done);
  end

  qn_upd u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unit_rst_n           (rst_n),
      .cmd_upd_valid        (queue_valid),
      .upd_cmd_ready        (upd_cmd_ready),
      .cmd_upd_cmd          (cmd_upd_cmd),
      .cmd_upd_tag          (3'd0),
      .cmd_upd_skip         (1'b0),
      .cmd_upd_index        (16'd0),
      .upd_cmd_done         (upd_cmd_done),
      .upd_cmd_tag          (),
      .cmd_upd_fault        (1'b0),
      .cmd_upd_set_pending  (1'b0),
      .wb_upd_scr_words     (2'd0),
      .wb_upd_scr_nonfinite (6'd0),
      .wb_upd_scr_overflow  (1'b0),
      .dma_upd_scr_word     (1'b0),
      .dma_upd_scr_nonfinite(5'd0),
      .upd_wb_ls_exp        (),
      .upd_vec_ls_exp       (),
      .regs_upd_exp_held    (1'b0),
      .regs_upd_exp_value   (8'd0),
      .regs_upd_exp_min     (8'd0),
      .regs_upd_exp_max     (8'd16),
      .regs_upd_interval    (16'd8),
      .regs_upd_clip        (clip),
      .regs_upd_rec_base    (35'd0),
      .regs_upd_rec_log2    (4'd0),
      .regs_upd_pend_clear  (1'b0),
      .regs_upd_err_cause   (8'd0),
      .upd_regs_exp_taken   (),
      .upd_regs_exp         (),
      .upd_regs_clean       (),
      .upd_regs_step        (),
      .upd_regs_pending     (),
      .upd_regs_in_step     (),
      .upd_regs_step_faulted(),
      .upd_regs_committing  (),
      .upd_regs_step_skipped(),
      .upd_regs_step_done   (),
      .upd_regs_h_step      (),
      .upd_regs_h_norm      (),
      .upd_regs_h_nonfinite (),
      .upd_regs_h_flags     (),
      .upd_regs_err_valid   (),
      .upd_regs_err_index   (),
      .upd_regs_err_cause   (),
      .upd_spad_rd_req      (upd_spad_rd_req),
      .upd_spad_rd_addr     (upd_spad_rd_addr),
      .spad_upd_rd_gnt      (grant),
      .spad_upd_rd_valid    (spad_upd_rd_valid),
      .spad_upd_rd_data     (spad_upd_rd_data),
      .upd_wb_valid         (upd_wb_valid),
      .wb_upd_ready         (wb_ready),
      .upd_wb_addr          (),
      .upd_wb_data          (),
      .upd_wb_fmt           (),
      .wb_upd_written       (wb_written),
      .upd_dma_rec_valid    (upd_dma_rec_valid),
      .dma_upd_rec_ready    (rec_ready),
      .upd_dma_rec_addr     (),
      .upd_dma_rec_data     (),
      .dma_upd_rec_done     (rec_done),
      .dma_upd_rec_err      (2'd0),
      .upd_idle             ()
  );

  wire [3:0] state = u_dut.state;

  // Unit and harness state at the three cuts of a COMMIT: the start of NORM, the start of pass 2 and
  // the start of its second entry. Every cut is asserted by the task before it and assumed by the
  // task after it. Registers left out are loaded before they are used again or carry data only.
  reg walk_was_finish;
  always @(posedge clk) walk_was_finish <= (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_FINISH);

  wire read_quiet = !u_dut.u_pass.upd_spad_rd_req && (read_pipe == 0) && (grant_wait == 0) &&
                    !u_dut.u_pass.read_valid_pipe[0] && !u_dut.u_pass.read_valid_pipe[1] &&
                    !u_dut.u_pass.read_valid_pipe[2] && !u_dut.u_pass.read_valid_pipe[3];
  wire landing_quiet = (u_dut.u_pass.landing_count == 0) &&
                       (u_dut.u_pass.landing_reserved == 0) &&
                       (u_dut.u_pass.u_landing.wr_ptr == u_dut.u_pass.u_landing.rd_ptr) &&
                       !u_dut.u_pass.word_loaded && !u_dut.u_pass.grad_waiting &&
                       !u_dut.u_pass.valid_s0 && (u_dut.u_pass.square_valid == 0) &&
                       (u_dut.u_pass.drain_count == 0);
  wire writes_quiet = (u_dut.u_pass.u_pass_two.valid_delay == 0) &&
                      !u_dut.u_pass.u_pass_two.copy_push &&
                      (u_dut.u_pass.u_pass_two.queue_count == 0) &&
                      (u_dut.u_pass.u_pass_two.u_queue.wr_ptr ==
                       u_dut.u_pass.u_pass_two.u_queue.rd_ptr) &&
                      !upd_wb_valid && (u_dut.u_pass.u_pass_two.writes_open == 0) &&
                      (wb_open == 0) && (ready_wait == 0) && (written_wait == 0);
  wire table_good = !queue_valid && queue_commit && (two_entries == (ENTRIES == 2)) &&
                    (entry_pick0 == 2'd0) && (!two_entries || entry_pick1 == 2'd0) &&
                    (u_dut.table_addr == TABLE_ADDR) &&
                    (u_dut.table_last_entry == {7'd0, two_entries});
  wire quiet = read_quiet && landing_quiet && writes_quiet && table_good && !u_dut.check_start &&
               !u_dut.pass_one_start && !u_dut.pass_two_done && !upd_dma_rec_valid && !record_open;

  wire walk_idle = (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_IDLE);
  wire norm_idle = (u_dut.u_norm.state == u_dut.u_norm.ST_IDLE);
  wire norm_done = u_dut.u_norm.done;

  // The norm sequence is idle whenever its start or done pulse is high. Part of the NORM cut,
  // because the induction through NORM needs it.
  wire norm_first = (state == u_dut.ST_NORM) && u_dut.norm_start;
  wire norm_ready = walk_idle && quiet && !u_dut.pass_two_start && u_dut.decided &&
                    !u_dut.any_flag && (!u_dut.norm_start || (norm_idle && !norm_done)) &&
                    (!norm_done || norm_idle);

  wire pass_two_first = (state == u_dut.ST_PASS_TWO) && u_dut.pass_two_start;
  wire pass_two_ready = walk_idle && quiet && !u_dut.norm_start && norm_idle;
  wire entry_first = (state == u_dut.ST_PASS_TWO) && walk_was_finish &&
                     (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_ENTRY_READ);
  wire entry_ready = !u_dut.pass_two_start && (u_dut.u_pass.mode == u_dut.u_pass.MODE_TWO) &&
                     (u_dut.u_pass.entry_index == 8'd1) && two_entries && quiet &&
                     !u_dut.norm_start && norm_idle;

`ifndef QN_FORMAL_NO_RESET
  // The COMMIT is taken in cycle 8 after reset. The task depths rely on it to reach one cycle past
  // the deadline of the state before each cut.
  reg [3:0] reset_cycles;

  always @(posedge clk) begin
    if (!rst_n) reset_cycles <= 4'd1;
    else if (reset_cycles != 4'd15) reset_cycles <= reset_cycles + 4'd1;
  end

  // cycles from COMMIT acceptance to the record request
  reg               commit_open;
  reg [COUNT_W-1:0] commit_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_open   <= 1'b0;
      commit_cycles <= {COUNT_W{1'b0}};
    end else if (accept && queue_commit) begin
      commit_open   <= 1'b1;
      commit_cycles <= 1;
    end else if (commit_open) begin
      if (upd_dma_rec_valid) begin
        commit_open <= 1'b0;
      end else if (commit_cycles != {COUNT_W{1'b1}}) begin
        commit_cycles <= commit_cycles + 1'b1;
      end
    end
  end

  // cycles in NORM, bounded by the progress task
  reg [7:0] norm_cycles;

  always @(posedge clk) begin
    if (!rst_n || state != u_dut.ST_NORM) norm_cycles <= 8'd1;
    else if (norm_cycles != 8'd255) norm_cycles <= norm_cycles + 8'd1;
  end

  // states seen in this COMMIT
  reg passed_norm;
  reg passed_two;

  always @(posedge clk) begin
    if (!rst_n || (accept && queue_commit)) begin
      passed_norm <= 1'b0;
      passed_two  <= 1'b0;
    end else begin
      if (state == u_dut.ST_NORM) passed_norm <= 1'b1;
      if (state == u_dut.ST_PASS_TWO) passed_two <= 1'b1;
    end
  end

  // A step that ends NORM with a flag set skips pass 2 and would take LAST_NORM + 3 cycles. Flags
  // cannot be set in this harness, so the check pass and pass 1 are the only skip paths here.
  wire [COUNT_W-1:0] deadline = passed_two ? BOUND : passed_norm ? LAST_NORM + 3 : SKIP_BOUND;

  always @(*) begin
    if (rst_n && accept && queue_commit) assert(reset_cycles == 4'd8);
    if (rst_n && commit_open) begin
`ifdef QN_FORMAL_ENTER
      if (state == u_dut.ST_NORM && !passed_norm) assert(norm_first && norm_ready);
`else
      if (state == u_dut.ST_COMMIT) assert(commit_cycles <= LAST_COMMIT);
      if (state == u_dut.ST_CHECK) assert(commit_cycles <= LAST_CHECK);
      if (state == u_dut.ST_PASS_ONE) assert(commit_cycles <= LAST_PASS_ONE);
      if (state == u_dut.ST_SKIP) assert(commit_cycles <= LAST_SKIP);
      if (state == u_dut.ST_NORM) begin
        // The progress task proves this bound by induction. We take it as given, because the
        // solver gets stuck proving the 23 norm steps again for every cycle NORM can start in.
        assume(norm_cycles <= NORM_CYCLES);
        assert(commit_cycles <= LAST_NORM);
      end
      if (state == u_dut.ST_PASS_TWO) assert(commit_cycles <= LAST_PASS_TWO);
      assert(commit_cycles <= deadline);
`ifdef QN_FORMAL_BOUND_REACH
      assert(!passed_two);
`endif
`endif
    end
  end
`elsif QN_FORMAL_NORM

  // cut state kept through NORM, and handed to pass 2
  reg in_norm = 1'b1;
  always @(posedge clk) if (state != u_dut.ST_NORM) in_norm <= 1'b0;

  always @(*) begin
    if (first_cycle) assume(norm_first && norm_ready);
    if (in_norm) begin
      if (state == u_dut.ST_NORM) assert(norm_ready);
      else assert(pass_two_first && pass_two_ready);
`ifdef QN_FORMAL_NORM_REACH
      assert(!pass_two_first);
`endif
    end
  end
`else

  // Cycles from the start of the task, which counts as 1. Task pass_two_first ends when the walker
  // starts the second entry, the others end at the record request.
`ifdef QN_FORMAL_PASS_TWO_LAST
  localparam integer PASS_TWO_LIMIT = LAST_ENTRY_CYCLES;
`else
  localparam integer PASS_TWO_LIMIT = ONE_ENTRY_CYCLES;
`endif

  reg       pass_two_open = 1'b1;
  reg [7:0] pass_two_cycles = 8'd1;
  reg       entry_seen = 1'b0;

  always @(posedge clk) begin
    if (entry_first) entry_seen <= 1'b1;
    if (pass_two_open) begin
      if (upd_dma_rec_valid) begin
        pass_two_open <= 1'b0;
      end else if (pass_two_cycles != 8'd255) begin
        pass_two_cycles <= pass_two_cycles + 8'd1;
      end
    end
  end

  always @(*) begin
`ifdef QN_FORMAL_PASS_TWO_LAST
    if (first_cycle) assume(state == u_dut.ST_PASS_TWO && entry_first && entry_ready);
`else
    if (first_cycle) assume(pass_two_first && pass_two_ready);
`endif
`ifdef QN_FORMAL_PASS_TWO_FIRST
    if (entry_first) assert(entry_ready);
    if (!entry_seen) assert(pass_two_cycles <= FIRST_ENTRY_CYCLES);
`else
    if (pass_two_open) begin
      if (state == u_dut.ST_PASS_TWO) assert(pass_two_cycles <= PASS_TWO_LIMIT);
      assert(pass_two_cycles <= PASS_TWO_LIMIT + 3);
    end
`endif
  end
`endif

endmodule
