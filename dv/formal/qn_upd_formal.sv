// Formal harness for the commit gate of qn_upd
module qn_upd_formal (
    input wire         clk,

    // queue choices
    input wire         issue,
    input wire         skip_choice,
    input wire [  2:0] tag_choice,
    input wire [ 15:0] index_choice,
    input wire [  1:0] table_choice,
    input wire         two_entries_choice,
    input wire [  8:0] entry_choice0,
    input wire [  8:0] entry_choice1,

    // faults and screening
    input wire         fault,
    input wire         set_pending,
    input wire         pend_clear,
    input wire [  1:0] scr_words,
    input wire [  5:0] scr_nonfinite,
    input wire         scr_overflow,
    input wire         dma_scr_word,
    input wire [  4:0] dma_scr_nonfinite,

    // register values
    input wire         exp_held,
    input wire [  7:0] exp_value,
    input wire [  7:0] exp_min,
    input wire [  7:0] exp_max,
    input wire [ 15:0] interval,
    input wire [ 31:0] clip,
    input wire [ 39:5] rec_base,
    input wire [  3:0] rec_log2,
    input wire [  7:0] err_cause,

    // scratchpad, writeback and record port
    input wire         grant,
    input wire         read_bad,
    input wire         wb_ready,
    input wire         wb_written,
    input wire         rec_ready,
    input wire         rec_done,
    input wire [  1:0] rec_err,
    input wire [255:0] read_any
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer GRANT_WAIT = 2;
  localparam integer READY_WAIT = 2;
  localparam integer WRITTEN_WAIT = 3;
  localparam integer REC_WAIT = 3;
  localparam integer TABLE_LIMIT = 16;
  localparam integer SKIP_NOTICE = 16;
  localparam integer BEGIN_BOUND = 8;
  localparam integer COMMIT_BOUND = 400;
  localparam integer LAND_DEPTH = 4;
  localparam integer FIFO_DEPTH = 4;

  // progress bounds in cycles
  localparam integer NORM_STEP_CYCLES = 7;
  localparam integer NORM_CYCLES = 164;
  localparam integer RECORD_CYCLES = 8;
  localparam integer ENTRY_CYCLES = 8;

  // reset for the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire         cmd_upd_valid;
  wire         upd_cmd_ready;
  wire [127:0] cmd_upd_cmd;
  wire         upd_cmd_done;
  wire [  2:0] upd_cmd_tag;
  wire [  7:0] upd_wb_ls_exp;
  wire         upd_regs_pending;
  wire         upd_regs_step_skipped;
  wire [ 31:0] upd_regs_h_flags;
  wire         upd_spad_rd_req;
  wire [ 12:0] upd_spad_rd_addr;
  reg          spad_upd_rd_valid;
  reg  [255:0] spad_upd_rd_data;
  wire         upd_wb_valid;
  wire [ 12:0] upd_wb_addr;
  wire [  1:0] upd_wb_fmt;
  wire         upd_dma_rec_valid;

  // queue register
  reg          queue_valid;
  reg          queue_commit;
  reg          queue_skip;
  reg  [  2:0] queue_tag;
  reg  [ 15:0] queue_index;
  reg  [  1:0] table_pick;
  reg          two_entries;
  reg  [  8:0] entry_pick0;
  reg  [  8:0] entry_pick1;
  reg          cmd_open;
  reg          program_in_step;

  wire load = rst_n && issue && !cmd_open;
  wire accept = queue_valid && upd_cmd_ready;
  wire begin_window = cmd_open && !queue_commit;
  wire commit_done = upd_cmd_done && cmd_open && queue_commit;
  wire begin_done = upd_cmd_done && cmd_open && !queue_commit;

  assign cmd_upd_valid = queue_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid     <= 1'b0;
      cmd_open        <= 1'b0;
      program_in_step <= 1'b0;
    end else begin
      if (load) begin
        queue_valid     <= 1'b1;
        cmd_open        <= 1'b1;
        queue_commit    <= program_in_step;
        queue_skip      <= program_in_step && skip_choice;
        queue_tag       <= tag_choice;
        queue_index     <= index_choice;
        table_pick      <= table_choice;
        two_entries     <= two_entries_choice;
        entry_pick0     <= entry_choice0;
        entry_pick1     <= entry_choice1;
        program_in_step <= !program_in_step;
      end else if (accept) begin
        queue_valid <= 1'b0;
      end
      if (upd_cmd_done) begin
        cmd_open <= 1'b0;
      end
    end
  end

  // Table entries are built from a few field values on either side of each region limit, to keep
  // the state small while the check still sees good and bad entries of every kind.
  function [255:0] entry_word;
    input [8:0] pick;
    reg [12:0] grad;
    reg [12:0] master;
    reg [12:0] copy;
    reg [14:0] count;
    begin
      case (pick[1:0])
        2'd0: grad = 13'd16;
        2'd1: grad = 13'd40;
        2'd2: grad = 13'd6140;
        default: grad = 13'd6142;
      endcase
      case (pick[3:2])
        2'd0: master = 13'd6144;
        2'd1: master = 13'd7000;
        2'd2: master = 13'd8190;
        default: master = 13'd100;
      endcase
      case (pick[5:4])
        2'd0: copy = 13'd20;
        2'd1: copy = 13'd60;
        2'd2: copy = 13'd6142;
        default: copy = 13'd6143;
      endcase
      case (pick[7:6])
        2'd0: count = 15'd16;
        2'd1: count = 15'd32;
        2'd2: count = pick[8] ? 15'd0 : 15'd24;
        default: count = 15'd16400;
      endcase
      entry_word = 256'd0;
      entry_word[QN_F_TAB_GRAD_LSB+:QN_SPAD_AW] = grad;
      entry_word[QN_F_TAB_MASTER_LSB+:QN_SPAD_AW] = master;
      entry_word[QN_F_TAB_COPY_LSB+:QN_SPAD_AW] = copy;
      entry_word[QN_F_TAB_COUNT_LSB+:QN_F_TAB_COUNT_W] = count;
      entry_word[QN_F_TAB_ETA_LSB+23+:8] = (pick[7:6] != 2'd2 && pick[8]) ? 8'hFF : 8'h7F;
    end
  endfunction

  function [12:0] entry_grad;
    input [255:0] entry;
    entry_grad = entry[QN_F_TAB_GRAD_LSB+:QN_SPAD_AW];
  endfunction

  function [12:0] entry_master;
    input [255:0] entry;
    entry_master = entry[QN_F_TAB_MASTER_LSB+:QN_SPAD_AW];
  endfunction

  function [12:0] entry_copy;
    input [255:0] entry;
    entry_copy = entry[QN_F_TAB_COPY_LSB+:QN_SPAD_AW];
  endfunction

  function [14:0] entry_count;
    input [255:0] entry;
    entry_count = entry[QN_F_TAB_COUNT_LSB+:QN_F_TAB_COUNT_W];
  endfunction

  function in_range;
    input [12:0] addr;
    input [12:0] base;
    input [14:0] length;
    reg [12:0] offset;
    begin
      offset   = addr - base;
      in_range = {2'b00, offset} < length;
    end
  endfunction

  function entry_ok;
    input [255:0] entry;
    reg [15:0] count;
    reg [15:0] grad_end;
    reg [15:0] master_end;
    reg [15:0] copy_end;
    begin
      count      = {1'b0, entry_count(entry)};
      grad_end   = {3'd0, entry_grad(entry)} + count / 8;
      master_end = {3'd0, entry_master(entry)} + count / 8;
      copy_end   = {3'd0, entry_copy(entry)} + count / 16;
      entry_ok   = (count != 0) && (count % 16 == 0) && (count <= 16384) &&
                   (grad_end <= QN_DATA_LAST + 1) && (entry_master(entry) >= QN_MASTER_FIRST) &&
                   (master_end <= QN_MASTER_LAST + 1) && (copy_end <= QN_DATA_LAST + 1) &&
                   (entry[QN_F_TAB_ETA_LSB+23+:8] != 8'hFF);
    end
  endfunction

  wire [255:0] entry0 = entry_word(entry_pick0);
  wire [255:0] entry1 = entry_word(entry_pick1);
  wire [ 12:0] table_addr = (table_pick == 2'd0) ? 13'd0 : (table_pick == 2'd1) ? 13'd7 : 13'd14;

  assign cmd_upd_cmd = {88'd0, 7'd0, two_entries, 3'd0, table_addr, 8'd0,
                        queue_commit ? QN_OP_COMMIT : QN_OP_STEP_BEGIN};

  wire table_bad = !entry_ok(entry0) || (two_entries && !entry_ok(entry1));
  wire [5:0] grad_words_expected = entry_count(entry0) / 8 +
                                   (two_entries ? entry_count(entry1) / 8 : 6'd0);
  wire [5:0] wb_words_expected = entry_count(entry0) / 8 + entry_count(entry0) / 16 +
      (two_entries ? entry_count(entry1) / 8 + entry_count(entry1) / 16 : 6'd0);

  // scratchpad read port with the fixed latency
  reg [QN_SPAD_RD_LAT-1:0] read_pipe;
  reg [12:0] read_addr_pipe[0:QN_SPAD_RD_LAT-1];
  reg [1:0] grant_wait;
  wire spad_upd_rd_gnt = grant;
  wire [12:0] return_addr = read_addr_pipe[QN_SPAD_RD_LAT-1];
  wire return_table = return_addr < TABLE_LIMIT;
  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_pipe  <= 0;
      grant_wait <= 2'd0;
    end else begin
      read_pipe <= {read_pipe[QN_SPAD_RD_LAT-2:0], upd_spad_rd_req && grant};
      grant_wait <= (upd_spad_rd_req && !grant) ? grant_wait + 2'd1 : 2'd0;
    end
    read_addr_pipe[0] <= upd_spad_rd_addr;
    for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
      read_addr_pipe[stage] <= read_addr_pipe[stage-1];
    end
  end

  // a bad gradient word holds an infinity in lane 0, a good one zeros
  wire [255:0] grad_data = {224'd0, 1'b0, read_bad ? 8'hFF : 8'h00, 23'd0};

  always @(*) begin
    spad_upd_rd_valid = read_pipe[QN_SPAD_RD_LAT-1];
    spad_upd_rd_data  = grad_data;
    if (return_addr == table_addr) begin
      spad_upd_rd_data = entry0;
    end else if (two_entries && return_addr == table_addr + 13'd1) begin
      spad_upd_rd_data = entry1;
    end
`ifdef QN_FORMAL_GATE
    // The gate must hold whatever the scratchpad holds, so the gate proof reads free data.
    spad_upd_rd_data = read_any;
`endif
    if (rst_n && upd_spad_rd_req && grant_wait == GRANT_WAIT) assume(grant);
  end

  // writeback: accepts, then reports each word written
  reg [2:0] ready_wait;
  reg [4:0] wb_open;
  reg [2:0] written_wait;
  wire wb_accept = upd_wb_valid && wb_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_wait   <= 3'd0;
      wb_open      <= 5'd0;
      written_wait <= 3'd0;
    end else begin
      ready_wait   <= (upd_wb_valid && !wb_ready) ? ready_wait + 3'd1 : 3'd0;
      wb_open      <= wb_open + {4'd0, wb_accept} - {4'd0, wb_written};
      written_wait <= (wb_open != 0 && !wb_written) ? written_wait + 3'd1 : 3'd0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (upd_wb_valid && ready_wait == READY_WAIT) assume(wb_ready);
      if (wb_open == 0) assume(!wb_written);
      if (written_wait == WRITTEN_WAIT) assume(wb_written);
    end
  end

  // record port: takes the record, then completes it
  reg       record_open;
  reg [2:0] record_wait;
  wire      dma_upd_rec_ready = rec_ready;
  wire      dma_upd_rec_done = rec_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      record_open <= 1'b0;
      record_wait <= 3'd0;
    end else begin
      if (upd_dma_rec_valid && rec_ready) begin
        record_open <= 1'b1;
      end else if (rec_done) begin
        record_open <= 1'b0;
      end
      record_wait <= ((upd_dma_rec_valid && !rec_ready) || (record_open && !rec_done)) ?
                     record_wait + 3'd1 : 3'd0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      if (!record_open) assume(!rec_done);
      if (upd_dma_rec_valid && record_wait == REC_WAIT) assume(rec_ready);
      if (record_open && record_wait == REC_WAIT) assume(rec_done);
    end
  end

  // STEP_BEGIN is a barrier, so no fault, screening report or flag write meets it
  always @(*) begin
    if (rst_n) begin
      if (begin_window) begin
        assume(!fault && !set_pending && !pend_clear);
        assume(scr_words == 2'd0 && !scr_overflow && !dma_scr_word);
      end
      if (scr_words == 2'd0) assume(scr_nonfinite == 6'd0);
      if (!dma_scr_word) assume(dma_scr_nonfinite == 5'd0);
    end
  end

  qn_upd u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unit_rst_n           (rst_n),
      .cmd_upd_valid        (cmd_upd_valid),
      .upd_cmd_ready        (upd_cmd_ready),
      .cmd_upd_cmd          (cmd_upd_cmd),
      .cmd_upd_tag          (queue_tag),
      .cmd_upd_skip         (queue_skip),
      .cmd_upd_index        (queue_index),
      .upd_cmd_done         (upd_cmd_done),
      .upd_cmd_tag          (upd_cmd_tag),
      .cmd_upd_fault        (fault),
      .cmd_upd_set_pending  (set_pending),
      .wb_upd_scr_words     (scr_words),
      .wb_upd_scr_nonfinite (scr_nonfinite),
      .wb_upd_scr_overflow  (scr_overflow),
      .dma_upd_scr_word     (dma_scr_word),
      .dma_upd_scr_nonfinite(dma_scr_nonfinite),
      .upd_wb_ls_exp        (upd_wb_ls_exp),
      .upd_vec_ls_exp       (),
      .regs_upd_exp_held    (exp_held),
      .regs_upd_exp_value   (exp_value),
      .regs_upd_exp_min     (exp_min),
      .regs_upd_exp_max     (exp_max),
      .regs_upd_interval    (interval),
      .regs_upd_clip        (clip),
      .regs_upd_rec_base    (rec_base),
      .regs_upd_rec_log2    (rec_log2),
      .regs_upd_pend_clear  (pend_clear),
      .regs_upd_err_cause   (err_cause),
      .upd_regs_exp_taken   (),
      .upd_regs_exp         (),
      .upd_regs_clean       (),
      .upd_regs_step        (),
      .upd_regs_pending     (upd_regs_pending),
      .upd_regs_in_step     (),
      .upd_regs_step_faulted(),
      .upd_regs_committing  (),
      .upd_regs_step_skipped(upd_regs_step_skipped),
      .upd_regs_step_done   (),
      .upd_regs_h_step      (),
      .upd_regs_h_norm      (),
      .upd_regs_h_nonfinite (),
      .upd_regs_h_flags     (upd_regs_h_flags),
      .upd_regs_err_valid   (),
      .upd_regs_err_index   (),
      .upd_regs_err_cause   (),
      .upd_spad_rd_req      (upd_spad_rd_req),
      .upd_spad_rd_addr     (upd_spad_rd_addr),
      .spad_upd_rd_gnt      (spad_upd_rd_gnt),
      .spad_upd_rd_valid    (spad_upd_rd_valid),
      .spad_upd_rd_data     (spad_upd_rd_data),
      .upd_wb_valid         (upd_wb_valid),
      .wb_upd_ready         (wb_ready),
      .upd_wb_addr          (upd_wb_addr),
      .upd_wb_data          (),
      .upd_wb_fmt           (upd_wb_fmt),
      .wb_upd_written       (wb_written),
      .upd_dma_rec_valid    (upd_dma_rec_valid),
      .dma_upd_rec_ready    (dma_upd_rec_ready),
      .upd_dma_rec_addr     (),
      .upd_dma_rec_data     (),
      .dma_upd_rec_done     (dma_upd_rec_done),
      .dma_upd_rec_err      (rec_err),
      .upd_idle             ()
  );

  // reference step state
  reg        step_open;
  reg        pending;
  reg        step_bad;
  reg        grad_bad;
  reg        decided_seen;
  reg [5:0]  grad_words_read;
  reg [5:0]  wb_words;
  reg [1:0]  skipped_count;
  reg [4:0]  notice_age;
  reg [8:0]  commit_age;
  reg [3:0]  begin_age;
  reg        any_flag_seen;
  reg        fault_late;
  reg        set_pending_late;
  reg        pend_clear_late;
  reg        screen_late;

  wire decided = u_dut.decided;
  wire screen_bad = (scr_nonfinite != 6'd0) || scr_overflow || (dma_scr_nonfinite != 5'd0);
  wire step_window = step_open && !decided && !commit_done;
  wire record_failed = rec_done && (rec_err != 2'b00);

  wire [9:0] overflow_limit = 10'd183 + {{2{upd_wb_ls_exp[7]}}, upd_wb_ls_exp};
  reg        word_bad;
  integer    lane;
  always @(*) begin
    word_bad = 1'b0;
    for (lane = 0; lane < 8; lane = lane + 1) begin
      if ((spad_upd_rd_data[lane*32+23+:8] == 8'hFF) ||
          ($signed({2'b00, spad_upd_rd_data[lane*32+23+:8]}) >= $signed(overflow_limit))) begin
        word_bad = 1'b1;
      end
    end
  end

  wire grad_return = spad_upd_rd_valid && !return_table && cmd_open && queue_commit && !decided;
  wire expect_skip = step_bad || queue_skip || table_bad || grad_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_open     <= 1'b0;
      pending       <= 1'b0;
      step_bad      <= 1'b0;
      grad_bad      <= 1'b0;
      decided_seen  <= 1'b0;
      fault_late       <= 1'b0;
      set_pending_late <= 1'b0;
      pend_clear_late  <= 1'b0;
      screen_late      <= 1'b0;
      skipped_count <= 2'd0;
      notice_age    <= 5'd0;
      commit_age    <= 9'd0;
      begin_age     <= 4'd0;
    end else begin
      pending <= (pending && !pend_clear_late) || (fault_late && !step_window) ||
                 set_pending_late || record_failed;

      if (begin_done) begin
        step_open <= 1'b1;
        step_bad  <= pending;
      end else if (step_window && (fault_late || screen_late)) begin
        step_bad <= 1'b1;
      end
      if (commit_done) begin
        step_open <= 1'b0;
      end

      if (load && program_in_step) begin
        grad_bad        <= 1'b0;
        grad_words_read <= 6'd0;
        wb_words        <= 6'd0;
      end else begin
        if (grad_return) begin
          grad_words_read <= grad_words_read + 6'd1;
          if (word_bad) grad_bad <= 1'b1;
        end
        if (wb_accept) wb_words <= wb_words + 6'd1;
      end

      decided_seen <= decided;

      // the unit registers faults, flag writes and screening reports before using them
      fault_late       <= fault;
      set_pending_late <= set_pending;
      pend_clear_late  <= pend_clear;
      screen_late      <= screen_bad;
      any_flag_seen <= u_dut.any_flag;

      if (accept && !queue_commit) begin
        skipped_count <= 2'd0;
      end else if (upd_regs_step_skipped && skipped_count != 2'd3) begin
        skipped_count <= skipped_count + 2'd1;
      end

      notice_age <= (step_open && step_bad && skipped_count == 2'd0 && notice_age != 5'd31) ?
                    notice_age + 5'd1 : 5'd0;
      commit_age <= (cmd_open && queue_commit && !commit_done && commit_age != 9'd511) ?
                    commit_age + 9'd1 : 9'd0;
      begin_age  <= (cmd_open && !queue_commit && !begin_done && !queue_valid &&
                     begin_age != 4'd15) ? begin_age + 4'd1 : 4'd0;
    end
  end

  wire any_flag = u_dut.any_flag;
  wire committing = u_dut.committing;
  wire in_step = u_dut.in_step;
  wire skip_reported = u_dut.skip_reported;
  wire idle = (u_dut.state == u_dut.ST_IDLE);
  wire in_begin = (u_dut.state == u_dut.ST_BEGIN);
  wire in_check = (u_dut.state == u_dut.ST_CHECK);
  wire in_pass_one = (u_dut.state == u_dut.ST_PASS_ONE);
  wire in_norm = (u_dut.state == u_dut.ST_NORM);
  wire in_pass_two = (u_dut.state == u_dut.ST_PASS_TWO);

  // walker and pass 2 pipeline of qn_upd_pass
  wire walk_idle = (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_IDLE);
  wire mode_check = (u_dut.u_pass.mode == u_dut.u_pass.MODE_CHECK);
  wire mode_one = (u_dut.u_pass.mode == u_dut.u_pass.MODE_ONE);
  wire mode_two = (u_dut.u_pass.mode == u_dut.u_pass.MODE_TWO);
  wire [3:0] land_count = {1'b0, u_dut.u_pass.landing_count};
  wire [3:0] out_count = {1'b0, u_dut.u_pass.u_pass_two.queue_count};
  wire [3:0] reserved = {1'b0, u_dut.u_pass.landing_reserved};
  wire request_word = u_dut.u_pass.upd_spad_rd_req &&
                      (u_dut.u_pass.read_kind != u_dut.u_pass.KIND_ENTRY);
  wire request_entry = u_dut.u_pass.upd_spad_rd_req && !request_word;
  reg [2:0] reads_landing;
  reg [2:0] entry_reads;
  integer   landing;
  always @(*) begin
    reads_landing = 3'd0;
    entry_reads   = 3'd0;
    for (landing = 0; landing < QN_SPAD_RD_LAT; landing = landing + 1) begin
      if (u_dut.u_pass.read_valid_pipe[landing]) begin
        if (u_dut.u_pass.read_kind_pipe[landing] == u_dut.u_pass.KIND_ENTRY) begin
          entry_reads = entry_reads + 3'd1;
        end else begin
          reads_landing = reads_landing + 3'd1;
        end
      end
    end
  end
  wire before_command = (u_dut.state == u_dut.ST_IDLE) || (u_dut.state == u_dut.ST_BEGIN);
  wire before_commit = before_command || (u_dut.state == u_dut.ST_COMMIT);
  wire before_decision = before_commit || in_check || in_pass_one;
  wire entry_waiting = (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_ENTRY_WAIT);
  wire scaling = (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_SCALE);
  wire streaming = (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_STREAM) ||
                   (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_SETTLE);
  wire stream_quiet = (land_count == 4'd0) && (reserved == 4'd0) && !u_dut.u_pass.word_loaded &&
                      !u_dut.u_pass.grad_waiting && !u_dut.u_pass.valid_s0;
  wire pipe_quiet = (u_dut.u_pass.u_pass_two.valid_delay == 0) && !u_dut.u_pass.u_pass_two.copy_push &&
                    (out_count == 4'd0) && !upd_wb_valid && (u_dut.u_pass.u_pass_two.writes_open == 5'd0);

  function fifo_consistent;
    input [3:0] count;
    input [1:0] write_pointer;
    input [1:0] read_pointer;
    begin
      fifo_consistent = (count <= FIFO_DEPTH) &&
                        (count[1:0] == write_pointer - read_pointer);
    end
  endfunction

  // cycles in the current unit state, walker state and norm step
  reg  [3:0] state_seen;
  reg  [2:0] walk_seen;
  reg  [7:0] state_count;
  reg  [7:0] walk_count;
  wire [7:0] state_age = (u_dut.state == state_seen) ? state_count : 8'd0;
  wire [7:0] walk_age = (u_dut.u_pass.walk_state == walk_seen) ? walk_count : 8'd0;
  reg  [4:0] norm_seen;
  reg  [7:0] norm_count;
  wire       norm_idle = (u_dut.u_norm.state == u_dut.u_norm.ST_IDLE);
  wire       norm_newton = (u_dut.u_norm.state == u_dut.u_norm.ST_SQUARE) ||
                           (u_dut.u_norm.state == u_dut.u_norm.ST_TIMES_HALF) ||
                           (u_dut.u_norm.state == u_dut.u_norm.ST_SUBTRACT) ||
                           (u_dut.u_norm.state == u_dut.u_norm.ST_REFINE);
  wire [7:0] norm_age = (u_dut.u_norm.state == norm_seen && !norm_idle) ? norm_count : 8'd0;

  // place of each norm step on the longest path through the sequence, 1 to 23
  wire [1:0] iteration = u_dut.u_norm.iteration;
  reg  [4:0] norm_place;

  always @(*) begin
    case (u_dut.u_norm.state)
      u_dut.u_norm.ST_ADD_LOW: norm_place = 5'd1;
      u_dut.u_norm.ST_ADD_HIGH: norm_place = 5'd2;
      u_dut.u_norm.ST_ADD_TOTAL: norm_place = 5'd3;
      u_dut.u_norm.ST_CHECK: norm_place = 5'd4;
      u_dut.u_norm.ST_PRESCALE: norm_place = 5'd5;
      u_dut.u_norm.ST_SEED: norm_place = 5'd6;
      u_dut.u_norm.ST_HALF: norm_place = 5'd7;
      u_dut.u_norm.ST_SQUARE: norm_place = 5'd8 + {1'b0, iteration, 2'b00};
      u_dut.u_norm.ST_TIMES_HALF: norm_place = 5'd9 + {1'b0, iteration, 2'b00};
      u_dut.u_norm.ST_SUBTRACT: norm_place = 5'd10 + {1'b0, iteration, 2'b00};
      u_dut.u_norm.ST_REFINE: norm_place = 5'd11 + {1'b0, iteration, 2'b00};
      u_dut.u_norm.ST_POSTSCALE: norm_place = 5'd20;
      u_dut.u_norm.ST_NORM: norm_place = 5'd21;
      u_dut.u_norm.ST_RATIO: norm_place = 5'd22;
      default: norm_place = 5'd23;
    endcase
  end

  always @(posedge clk) begin
    state_seen  <= u_dut.state;
    walk_seen   <= u_dut.u_pass.walk_state;
    state_count <= (state_age != 8'd255) ? state_age + 8'd1 : state_age;
    walk_count  <= (walk_age != 8'd255) ? walk_age + 8'd1 : walk_age;
    norm_seen   <= u_dut.u_norm.state;
    norm_count  <= (norm_age != 8'd255) ? norm_age + 8'd1 : norm_age;
  end

  always @(*) begin
    if (rst_n) begin
`ifdef QN_FORMAL_GATE
      // gate
      if (upd_wb_valid) assert(in_pass_two && decided && !any_flag && committing);

      // unit state around the decision
      if (in_pass_two) assert(decided && !any_flag && committing);
      if (in_norm) assert(decided && committing);
      if (decided) assert(committing && !before_decision);
      if (committing) assert(!before_command);
      if (!before_commit) assert(committing);

      // walker busy only in the unit state of its pass
      assert(walk_idle || (mode_check && in_check) || (mode_one && in_pass_one) ||
             (mode_two && in_pass_two));
      if (u_dut.check_start || u_dut.check_done) assert(in_check && walk_idle);
      if (u_dut.pass_one_start || u_dut.pass_one_done) assert(in_pass_one && walk_idle);
      if (u_dut.pass_two_start || u_dut.pass_two_done) assert(in_pass_two && walk_idle);
      if (scaling) assert(mode_two);
      if (streaming) assert(!mode_check);

      // pass 2 pipeline empty outside a pass 2 walk
      if (walk_idle) assert(pipe_quiet);
      if (!pipe_quiet) assert(mode_two);

      // reads in flight and the landing FIFO
      assert(entry_reads + {2'd0, request_entry} == {2'd0, entry_waiting});
      if (request_word) assert(streaming);
      if (!streaming) assert(stream_quiet && reads_landing == 3'd0);
      assert(u_dut.u_pass.read_valid_pipe[0] == read_pipe[0]);
      assert(u_dut.u_pass.read_valid_pipe[1] == read_pipe[1]);
      assert(u_dut.u_pass.read_valid_pipe[2] == read_pipe[2]);
      assert(u_dut.u_pass.read_valid_pipe[3] == read_pipe[3]);
      assert(reserved == {3'd0, request_word} + {1'b0, reads_landing} + land_count);
      assert(reserved <= LAND_DEPTH);
      assert(fifo_consistent(land_count, u_dut.u_pass.u_landing.wr_ptr, u_dut.u_pass.u_landing.rd_ptr));
      assert(fifo_consistent(out_count, u_dut.u_pass.u_pass_two.u_queue.wr_ptr, u_dut.u_pass.u_pass_two.u_queue.rd_ptr));
      // no word is ever pushed into a full FIFO
      if (u_dut.u_pass.landing_push) assert(u_dut.u_pass.landing_ready);
      if (u_dut.u_pass.u_pass_two.queue_push) assert(u_dut.u_pass.u_pass_two.queue_ready);
      assert(u_dut.u_pass.u_pass_two.writes_open == wb_open);

`ifdef QN_FORMAL_PROGRESS
      // cycles per unit state outside the passes
      if (u_dut.state == u_dut.ST_COMMIT) assert(state_age + {5'd0, u_dut.settle_count} == 8'd4);
      if (upd_dma_rec_valid || record_open) assert(u_dut.state == u_dut.ST_RECORD_WAIT);
      if (u_dut.state != u_dut.ST_RECORD_WAIT) assert(record_wait == 3'd0);
      if (u_dut.state == u_dut.ST_RECORD_WAIT) begin
        assert(state_age < RECORD_CYCLES);
        assert(upd_dma_rec_valid != record_open && record_wait <= REC_WAIT);
        if (upd_dma_rec_valid) assert(state_age == {5'd0, record_wait});
        else assert(state_age <= REC_WAIT + 1 + {5'd0, record_wait});
      end
      if (u_dut.state == u_dut.ST_SKIP || u_dut.state == u_dut.ST_SCALE_DOWN ||
          u_dut.state == u_dut.ST_SCALE_UP || u_dut.state == u_dut.ST_RECORD ||
          u_dut.state == u_dut.ST_PUBLISH) begin
        assert(state_age == 8'd0);
      end

      // the walker is idle in a pass state only in the cycles of its start and done pulses
      if (in_check && walk_idle) assert((u_dut.check_start && state_age == 8'd0) || u_dut.check_done);
      if (in_pass_one && walk_idle) begin
        assert((u_dut.pass_one_start && state_age == 8'd0) || u_dut.pass_one_done);
      end
      if (in_pass_two && walk_idle) begin
        assert((u_dut.pass_two_start && state_age == 8'd0) || u_dut.pass_two_done);
      end

      // cycles per walker state outside the streams
      if (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_ENTRY_READ) assert(walk_age == 8'd0);
      if (entry_waiting) assert(walk_age < ENTRY_CYCLES);
      if (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_ENTRY_USE) assert(walk_age == 8'd0);
      if (scaling) assert(walk_age == {4'd0, u_dut.u_pass.scale_count});
      if (u_dut.u_pass.walk_state == u_dut.u_pass.WALK_FINISH && mode_check) assert(walk_age == 8'd0);

      // cycles per step of the norm sequence, and at most NEWTON_STEPS iterations
      if (!in_norm) assert(norm_idle && !u_dut.norm_done);
      if (in_norm && norm_idle) assert(state_age < 8'd2 || u_dut.norm_done);
      assert(norm_age < NORM_STEP_CYCLES);
      if (norm_newton) assert(u_dut.u_norm.iteration < u_dut.u_norm.NEWTON_STEPS);

      // whole norm sequence, every step no later than its place on the longest path allows
      if (in_norm && !norm_idle) begin
        assert(state_age <= 8'd1 + NORM_STEP_CYCLES * ({3'd0, norm_place} - 8'd1) + norm_age);
      end
      if (in_norm) assert(state_age < NORM_CYCLES);
`endif
`elsif QN_FORMAL_REACH
`else
      if (step_open && step_bad) assert(any_flag);
      if (decided) assert(cmd_open && queue_commit && !queue_valid);

      // a clean decision is one the reference agrees with
      if (decided && !any_flag) assert(!step_bad && !queue_skip);

      // a COMMIT runs inside the open step it closes
      if (committing) assert(cmd_open && queue_commit && !queue_valid && in_step);
      assert(in_step == (step_open != upd_cmd_done));

      // pending flag, faults after the decision included
      assert(upd_regs_pending == pending);

      // STEP_SKIPPED once per skipped step
      assert(skipped_count <= 2'd1);
      if (upd_regs_step_skipped) assert(step_open);
      if (step_open) assert({1'b0, skip_reported} == skipped_count + {1'b0, upd_regs_step_skipped});
      if (step_open && decided_seen) assert(skip_reported == any_flag);
      if (commit_done) assert(upd_regs_h_flags[0] == any_flag_seen);

      if (upd_cmd_done) assert(cmd_open && !queue_valid && upd_cmd_tag == queue_tag);
      assert(begin_age <= BEGIN_BOUND);

      // command in flight, for the induction
      if (queue_valid) assert(cmd_open && idle && !upd_cmd_done);
      if (!cmd_open) assert(idle && !upd_cmd_done);
      if (upd_cmd_done) assert(idle);
      if (cmd_open && !queue_valid) begin
        assert(u_dut.cmd_tag == queue_tag);
        if (queue_commit) begin
          assert(u_dut.skip_request == queue_skip);
          assert(!in_begin && (!idle || upd_cmd_done));
        end else begin
          assert(in_begin || (idle && upd_cmd_done));
        end
      end
      assert(program_in_step == (cmd_open ? !queue_commit : step_open));
      if (in_begin) assert(begin_age + {1'b0, u_dut.settle_count} == 4'd4);
      if (!cmd_open || queue_valid || queue_commit) assert(begin_age == 4'd0);
      if (idle && upd_cmd_done && !queue_commit) assert(begin_age == 4'd5);

      if (cmd_open) assert(step_open == queue_commit);
      if (decided) assert(committing && !before_decision);
      if (committing) assert(!before_command);
      if (!before_commit) assert(committing);
      if (!before_commit && u_dut.skip_request) assert(u_dut.flag_fault);
      if (in_step && skip_reported) assert(any_flag);
      if (cmd_open && !queue_commit && !queue_valid) begin
        assert(skipped_count == 2'd0 && !upd_regs_step_skipped);
      end
      if (record_open || upd_dma_rec_valid) assert(u_dut.state == u_dut.ST_RECORD_WAIT);
      if (record_open) assert(!upd_dma_rec_valid);

      // input registers behind the reference delays
      assert(fault_late == u_dut.u_persistent.fault_late);
      assert(set_pending_late == u_dut.u_persistent.set_pending_late);
      assert(pend_clear_late == u_dut.u_persistent.pending_clear_late);
      assert(screen_late == ((u_dut.screened_nonfinite != 0) || u_dut.screen_overflow_q));
`endif

`ifdef QN_FORMAL_REACH_WRITE
      assert(!(commit_done && !upd_regs_h_flags[0] && wb_words > 6'd2));
`endif
`ifdef QN_FORMAL_REACH_SKIP
      assert(!(commit_done && upd_regs_h_flags[0] && upd_regs_h_flags[12] && two_entries));
`endif
`ifdef QN_FORMAL_FULL
      // table and gradient outcome, words written, progress
      if (upd_wb_valid) begin
        assert(!expect_skip);
        if (upd_wb_fmt == QN_FMT_FP32) begin
          assert(in_range(upd_wb_addr, entry_master(entry0), entry_count(entry0) / 8) ||
                 (two_entries && in_range(upd_wb_addr, entry_master(entry1),
                                          entry_count(entry1) / 8)));
        end else begin
          assert(upd_wb_fmt == QN_FMT_BF16);
          assert(in_range(upd_wb_addr, entry_copy(entry0), entry_count(entry0) / 16) ||
                 (two_entries && in_range(upd_wb_addr, entry_copy(entry1),
                                          entry_count(entry1) / 16)));
        end
      end
      if (commit_done) begin
        assert(upd_regs_h_flags[0] == expect_skip);
        assert(wb_words == (expect_skip ? 6'd0 : wb_words_expected));
        assert(wb_open == 0 && !upd_wb_valid);
      end
      if (decided && !decided_seen && !step_bad && !queue_skip && !table_bad) begin
        assert(grad_words_read == grad_words_expected);
      end
      assert(notice_age <= SKIP_NOTICE);
      assert(commit_age <= COMMIT_BOUND);
`endif
    end
  end

endmodule
