// Commit table walker with the pass 1 element pipeline.
// The walker reads the commit table one entry at a time and streams the entry's gradient words
// (and in pass 2 its master words) into a landing FIFO with reserved room. A serializer feeds one
// element a cycle. Pass 1 squares the descaled gradient into four partial sums that circulate
// through the shared adder, each element entering in the slot of its phase (j mod 4). The shared
// multiplier and adder of qn_upd_fpu also serve the step factor, pass 2 and the norm sequence.
module qn_upd_pass (
    clk,
    rst_n,
    check_start,
    pass_one_start,
    pass_two_start,
    table_addr,
    table_last_entry,
    scale_exp,
    clip_factor,
    check_done,
    table_bad,
    pass_one_done,
    gradient_bad,
    partial_sum0,
    partial_sum1,
    partial_sum2,
    partial_sum3,
    pass_two_done,
    norm_busy,
    norm_add_a,
    norm_add_b,
    norm_mul_a,
    norm_mul_b,
    add_sum,
    mul_product,
    upd_spad_rd_req,
    upd_spad_rd_addr,
    spad_upd_rd_gnt,
    spad_upd_rd_valid,
    spad_upd_rd_data,
    upd_wb_valid,
    wb_upd_ready,
    upd_wb_addr,
    upd_wb_data,
    upd_wb_fmt,
    wb_upd_written
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer FORMAT_W = 2;
  localparam integer LANE_W = $clog2(QN_FP32_LANES);
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer KIND_W = 2;
  localparam integer MODE_W = 2;
  localparam integer WALK_W = 3;
  localparam integer ADDR_SUM_W = QN_SPAD_AW + 1;
  localparam integer FP_BIAS = 127;
  localparam integer BOUND_W = QN_FP32_EXP_W + 2;
  localparam integer LANDING_DEPTH = 4;
  localparam integer LANDING_W = QN_WORD_W + 1;
  localparam integer LANDING_COUNT_W = $clog2(LANDING_DEPTH + 1);
  localparam integer DRAIN_CYCLES = 8;
  localparam integer DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam integer CLEAR_W = $clog2(QN_PHASES + 1);

  localparam [31:0] OVERFLOW_BIASED_U = QN_OVF_EXP + FP_BIAS;
  localparam [BOUND_W-1:0] OVERFLOW_BIASED = OVERFLOW_BIASED_U[BOUND_W-1:0];
  localparam [QN_FP32_EXP_W-1:0] EXP_SPECIAL = {QN_FP32_EXP_W{1'b1}};
  localparam [QN_F_TAB_COUNT_W-1:0] ELEMENTS_LIMIT = 15'd16384;
  localparam [31:0] DATA_END_U = QN_DATA_LAST + 1;
  localparam [31:0] MASTER_END_U = QN_MASTER_LAST + 1;
  localparam [31:0] MASTER_FIRST_U = QN_MASTER_FIRST;
  localparam [ADDR_SUM_W-1:0] DATA_END = DATA_END_U[ADDR_SUM_W-1:0];
  localparam [ADDR_SUM_W-1:0] MASTER_END = MASTER_END_U[ADDR_SUM_W-1:0];
  localparam [QN_SPAD_AW-1:0] MASTER_FIRST = MASTER_FIRST_U[QN_SPAD_AW-1:0];
  localparam [31:0] DRAIN_LAST_U = DRAIN_CYCLES - 1;
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_LAST_U[DRAIN_W-1:0];
  localparam [31:0] LAST_LANE_U = QN_FP32_LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_U[LANE_W-1:0];

  // step factor multiplies
  localparam integer SCALE_END = 2 * QN_FMUL_LAT + 1;
  localparam integer SCALE_COUNT_W = $clog2(SCALE_END + 1);
  localparam [31:0] SCALE_FIRST_U = QN_FMUL_LAT;
  localparam [31:0] SCALE_END_U = SCALE_END;
  localparam [SCALE_COUNT_W-1:0] SCALE_FIRST = SCALE_FIRST_U[SCALE_COUNT_W-1:0];
  localparam [SCALE_COUNT_W-1:0] SCALE_LAST = SCALE_END_U[SCALE_COUNT_W-1:0];

  localparam [MODE_W-1:0] MODE_CHECK = 2'd0;
  localparam [MODE_W-1:0] MODE_ONE = 2'd1;
  localparam [MODE_W-1:0] MODE_TWO = 2'd2;

  localparam [WALK_W-1:0] WALK_IDLE = 3'd0;
  localparam [WALK_W-1:0] WALK_ENTRY_READ = 3'd1;
  localparam [WALK_W-1:0] WALK_ENTRY_WAIT = 3'd2;
  localparam [WALK_W-1:0] WALK_ENTRY_USE = 3'd3;
  localparam [WALK_W-1:0] WALK_SCALE = 3'd4;
  localparam [WALK_W-1:0] WALK_STREAM = 3'd5;
  localparam [WALK_W-1:0] WALK_SETTLE = 3'd6;
  localparam [WALK_W-1:0] WALK_FINISH = 3'd7;

  localparam [KIND_W-1:0] KIND_ENTRY = 2'd0;
  localparam [KIND_W-1:0] KIND_GRAD = 2'd1;
  localparam [KIND_W-1:0] KIND_MASTER = 2'd2;

  input wire clk;
  input wire rst_n;

  // control
  input wire check_start;
  input wire pass_one_start;
  input wire pass_two_start;
  input wire [QN_SPAD_AW-1:0] table_addr;
  input wire [QN_F_COMMIT_CNT_W-1:0] table_last_entry;
  input wire [QN_LS_EXP_W-1:0] scale_exp;
  input wire [QN_FP32_W-1:0] clip_factor;
  output reg check_done;
  output reg table_bad;
  output reg pass_one_done;
  output reg gradient_bad;
  output reg [QN_FP32_W-1:0] partial_sum0;
  output reg [QN_FP32_W-1:0] partial_sum1;
  output reg [QN_FP32_W-1:0] partial_sum2;
  output reg [QN_FP32_W-1:0] partial_sum3;
  output reg pass_two_done;

  // norm sequence on the shared units
  input wire norm_busy;
  input wire [QN_FP32_W-1:0] norm_add_a;
  input wire [QN_FP32_W-1:0] norm_add_b;
  input wire [QN_FP32_W-1:0] norm_mul_a;
  input wire [QN_FP32_W-1:0] norm_mul_b;
  output wire [QN_FP32_W-1:0] add_sum;
  output wire [QN_FP32_W-1:0] mul_product;

  // scratchpad read port
  output reg upd_spad_rd_req;
  output reg [QN_SPAD_AW-1:0] upd_spad_rd_addr;
  input wire spad_upd_rd_gnt;
  input wire spad_upd_rd_valid;
  input wire [QN_WORD_W-1:0] spad_upd_rd_data;

  // writeback words
  output wire upd_wb_valid;
  input wire wb_upd_ready;
  output wire [QN_SPAD_AW-1:0] upd_wb_addr;
  output wire [QN_WORD_W-1:0] upd_wb_data;
  output wire [FORMAT_W-1:0] upd_wb_fmt;
  input wire wb_upd_written;

  // walker state
  reg [WALK_W-1:0] walk_state;
  reg [MODE_W-1:0] mode;
  reg [QN_F_COMMIT_CNT_W-1:0] entry_index;
  reg [QN_SPAD_AW-1:0] entry_grad_base;
  reg [QN_SPAD_AW-1:0] entry_master_base;
  reg [QN_SPAD_AW-1:0] entry_copy_base;
  reg [QN_F_TAB_COUNT_W-1:0] entry_elements;
  reg [QN_F_TAB_ETA_W-1:0] entry_eta;
  reg [QN_SPAD_AW-1:0] stream_words;
  reg [QN_SPAD_AW-1:0] stream_index;
  reg stream_master;
  reg [LANDING_COUNT_W-1:0] landing_reserved;
  reg [KIND_W-1:0] read_kind;
  reg [SCALE_COUNT_W-1:0] scale_count;
  reg [QN_FP32_W-1:0] eta_clip;
  reg [QN_FP32_W-1:0] step_factor;
  reg [QN_SPAD_AW-1:0] master_base;
  reg [QN_SPAD_AW-1:0] copy_base;
  reg [DRAIN_W-1:0] drain_count;

  // table entry checks
  wire [ADDR_SUM_W-1:0] entry_grad_words = {
    {(ADDR_SUM_W + LANE_W - QN_F_TAB_COUNT_W) {1'b0}}, entry_elements[QN_F_TAB_COUNT_W-1:LANE_W]
  };
  wire [ADDR_SUM_W-1:0] entry_copy_words = {
    {(ADDR_SUM_W + LANE_W + 1 - QN_F_TAB_COUNT_W) {1'b0}},
    entry_elements[QN_F_TAB_COUNT_W-1:LANE_W+1]
  };
  wire entry_count_ok = (entry_elements != {QN_F_TAB_COUNT_W{1'b0}}) &&
      (entry_elements[LANE_W:0] == {(LANE_W + 1) {1'b0}}) && (entry_elements <= ELEMENTS_LIMIT);
  wire entry_grad_ok = ({1'b0, entry_grad_base} + entry_grad_words) <= DATA_END;
  wire entry_master_ok = (entry_master_base >= MASTER_FIRST) &&
      (({1'b0, entry_master_base} + entry_grad_words) <= MASTER_END);
  wire entry_copy_ok = ({1'b0, entry_copy_base} + entry_copy_words) <= DATA_END;
  wire entry_eta_ok = (entry_eta[QN_FP32_EXP_LSB+:QN_FP32_EXP_W] != EXP_SPECIAL);
  wire entry_ok = entry_count_ok && entry_grad_ok && entry_master_ok && entry_copy_ok &&
      entry_eta_ok;

  // gradient overflow bound
  wire [BOUND_W-1:0] overflow_limit =
      OVERFLOW_BIASED + {{(BOUND_W - QN_LS_EXP_W) {scale_exp[QN_LS_EXP_W-1]}}, scale_exp};

  // landing FIFO
  wire [KIND_W-1:0] return_kind;
  wire landing_push = spad_upd_rd_valid && (return_kind != KIND_ENTRY);
  // room is reserved before a read is issued, so the push side never sees a full FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire landing_ready;
  wire [LANDING_COUNT_W-1:0] landing_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire landing_valid;
  wire [LANDING_W-1:0] landing_data;
  wire landing_is_master = landing_data[QN_WORD_W];
  wire landing_pop;
  reg [KIND_W-1:0] read_kind_pipe[0:QN_SPAD_RD_LAT-1];
  reg read_valid_pipe[0:QN_SPAD_RD_LAT-1];

  qn_fifo #(
      .WIDTH(LANDING_W),
      .DEPTH(LANDING_DEPTH)
  ) u_landing (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(landing_push),
      .push_ready(landing_ready),
      .push_data ({return_kind == KIND_MASTER, spad_upd_rd_data}),
      .pop_valid (landing_valid),
      .pop_ready (landing_pop),
      .pop_data  (landing_data),
      .count     (landing_count)
  );

  // read kinds in flight
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
        read_kind_pipe[stage]  <= KIND_ENTRY;
        read_valid_pipe[stage] <= 1'b0;
      end
    end else begin
      read_kind_pipe[0]  <= read_kind;
      read_valid_pipe[0] <= upd_spad_rd_req && spad_upd_rd_gnt;
      for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
        read_kind_pipe[stage]  <= read_kind_pipe[stage-1];
        read_valid_pipe[stage] <= read_valid_pipe[stage-1];
      end
    end
  end
  assign return_kind = read_kind_pipe[QN_SPAD_RD_LAT-1];

  // serializer
  reg [QN_WORD_W-1:0] grad_word;
  reg [QN_WORD_W-1:0] master_word;
  reg grad_waiting;
  reg word_loaded;
  reg [LANE_W-1:0] lane;
  reg [PHASE_W-1:0] adder_slot;
  reg [PHASE_W-1:0] element_phase;

  reg valid_s0;
  reg [QN_FP32_W-1:0] grad_s0;
  reg [QN_FP32_W-1:0] master_s0;

  wire pipe_advance;
  wire serial_fire;
  wire [QN_FP32_W-1:0] lane_grad = grad_word[lane*QN_FP32_W+:QN_FP32_W];
  wire [QN_FP32_W-1:0] lane_master = master_word[lane*QN_FP32_W+:QN_FP32_W];
  wire phase_aligned = (mode != MODE_ONE) || (adder_slot == element_phase + 1'b1);
  wire load_next = !word_loaded || (serial_fire && lane == LAST_LANE);

  assign serial_fire = word_loaded && phase_aligned && pipe_advance;

  // pass 2 pairs a gradient word with the master word behind it
  assign landing_pop = landing_valid && load_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_waiting  <= 1'b0;
      word_loaded   <= 1'b0;
      lane          <= {LANE_W{1'b0}};
      element_phase <= {PHASE_W{1'b0}};
      adder_slot    <= {PHASE_W{1'b0}};
      valid_s0      <= 1'b0;
    end else begin
      adder_slot <= adder_slot + 1'b1;

      if (pass_one_start || pass_two_start) begin
        element_phase <= {PHASE_W{1'b0}};
      end

      if (serial_fire) begin
        lane          <= lane + 1'b1;
        element_phase <= element_phase + 1'b1;
        if (lane == LAST_LANE) begin
          word_loaded <= 1'b0;
        end
      end

      if (landing_pop) begin
        if (mode == MODE_TWO && !landing_is_master) begin
          grad_waiting <= 1'b1;
        end else begin
          grad_waiting <= 1'b0;
          word_loaded  <= 1'b1;
          lane         <= {LANE_W{1'b0}};
        end
      end

      if (pipe_advance) begin
        valid_s0 <= serial_fire;
      end
    end
  end

  always @(posedge clk) begin
    if (landing_pop) begin
      if (mode == MODE_TWO && landing_is_master) begin
        master_word <= landing_data[QN_WORD_W-1:0];
      end else begin
        grad_word <= landing_data[QN_WORD_W-1:0];
      end
    end
    if (pipe_advance && serial_fire) begin
      grad_s0   <= lane_grad;
      master_s0 <= lane_master;
    end
  end

  // pass 1: screen, descale, square, accumulate by phase
  wire [QN_FP32_EXP_W-1:0] grad_exp_s0 = grad_s0[QN_FP32_EXP_LSB+:QN_FP32_EXP_W];
  wire [BOUND_W-1:0] grad_bound_s0 = {{(BOUND_W - QN_FP32_EXP_W) {1'b0}}, grad_exp_s0};
  wire grad_bad_s0 = (grad_exp_s0 == EXP_SPECIAL) || (grad_bound_s0 >= overflow_limit);

  // The square reaches the adder 2 + 2 * QN_FMUL_LAT cycles after its serializer slot, which
  // must be a multiple of four so that phase j lands in partial sum j.
  localparam integer SQUARE_DELAY = 2 * QN_FMUL_LAT;

  wire [QN_FP32_W-1:0] square;
  reg [SQUARE_DELAY-1:0] square_valid;
  reg [CLEAR_W-1:0] clear_count;

  qn_fp_mul u_square (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (mul_product),
      .in_b       (mul_product),
      .out_product(square)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= {SQUARE_DELAY{1'b0}};
      clear_count  <= {CLEAR_W{1'b0}};
    end else begin
      square_valid <= {square_valid[SQUARE_DELAY-2:0], valid_s0 && (mode == MODE_ONE)};
      if (pass_one_start) begin
        clear_count <= QN_PHASES[CLEAR_W-1:0];
      end else if (clear_count != {CLEAR_W{1'b0}}) begin
        clear_count <= clear_count - 1'b1;
      end
    end
  end

  // pass 2
  wire pass_two_drained;
  wire [QN_FP32_W-1:0] update_master;

  qn_upd_pass_two u_pass_two (
      .clk           (clk),
      .rst_n         (rst_n),
      .element_valid (valid_s0 && (mode == MODE_TWO)),
      .element_ready (pipe_advance),
      .element_master(master_s0),
      .entry_start   (walk_state == WALK_ENTRY_USE),
      .update_master (update_master),
      .new_master    (add_sum),
      .master_base   (master_base),
      .copy_base     (copy_base),
      .drained       (pass_two_drained),
      .upd_wb_valid  (upd_wb_valid),
      .wb_upd_ready  (wb_upd_ready),
      .upd_wb_addr   (upd_wb_addr),
      .upd_wb_data   (upd_wb_data),
      .upd_wb_fmt    (upd_wb_fmt),
      .wb_upd_written(wb_upd_written)
  );

  // walker
  wire stream_idle = !landing_valid && !word_loaded && !grad_waiting && !valid_s0 &&
      (landing_reserved == {LANDING_COUNT_W{1'b0}});
  wire pipes_idle = (square_valid == {SQUARE_DELAY{1'b0}}) && pass_two_drained;
  wire landing_room = (landing_reserved < LANDING_DEPTH[LANDING_COUNT_W-1:0]);
  wire want_stream = (walk_state == WALK_STREAM) && landing_room;
  wire read_slot_free = !upd_spad_rd_req || spad_upd_rd_gnt;
  wire stream_issue = read_slot_free && want_stream;
  wire [QN_SPAD_AW-1:0] stream_next = stream_index + 1'b1;
  wire [QN_SPAD_AW-1:0] stream_addr = (mode == MODE_TWO && stream_master) ?
      entry_master_base + stream_index : entry_grad_base + stream_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landing_reserved <= {LANDING_COUNT_W{1'b0}};
    end else begin
      landing_reserved <= landing_reserved + {{(LANDING_COUNT_W - 1) {1'b0}}, stream_issue} -
          {{(LANDING_COUNT_W - 1) {1'b0}}, landing_pop};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state        <= WALK_IDLE;
      mode              <= MODE_CHECK;
      entry_index       <= {QN_F_COMMIT_CNT_W{1'b0}};
      stream_words      <= {QN_SPAD_AW{1'b0}};
      stream_index      <= {QN_SPAD_AW{1'b0}};
      stream_master     <= 1'b0;
      upd_spad_rd_req   <= 1'b0;
      upd_spad_rd_addr  <= {QN_SPAD_AW{1'b0}};
      read_kind         <= KIND_ENTRY;
      scale_count       <= {SCALE_COUNT_W{1'b0}};
      drain_count       <= {DRAIN_W{1'b0}};
      step_factor       <= {QN_FP32_W{1'b0}};
      master_base       <= {QN_SPAD_AW{1'b0}};
      copy_base         <= {QN_SPAD_AW{1'b0}};
      check_done        <= 1'b0;
      table_bad         <= 1'b0;
      pass_one_done     <= 1'b0;
      gradient_bad      <= 1'b0;
      pass_two_done     <= 1'b0;
      partial_sum0      <= {QN_FP32_W{1'b0}};
      partial_sum1      <= {QN_FP32_W{1'b0}};
      partial_sum2      <= {QN_FP32_W{1'b0}};
      partial_sum3      <= {QN_FP32_W{1'b0}};
      entry_grad_base   <= {QN_SPAD_AW{1'b0}};
      entry_master_base <= {QN_SPAD_AW{1'b0}};
      entry_copy_base   <= {QN_SPAD_AW{1'b0}};
      entry_elements    <= {QN_F_TAB_COUNT_W{1'b0}};
      entry_eta         <= {QN_F_TAB_ETA_W{1'b0}};
      eta_clip          <= {QN_FP32_W{1'b0}};
    end else begin
      check_done    <= 1'b0;
      pass_one_done <= 1'b0;
      pass_two_done <= 1'b0;

      if (upd_spad_rd_req && spad_upd_rd_gnt) begin
        upd_spad_rd_req <= 1'b0;
      end

      if (mode == MODE_ONE && valid_s0 && grad_bad_s0) begin
        gradient_bad <= 1'b1;
      end

      case (walk_state)
        WALK_IDLE: begin
          entry_index <= {QN_F_COMMIT_CNT_W{1'b0}};
          if (check_start || pass_one_start || pass_two_start) begin
            mode <= check_start ? MODE_CHECK : (pass_one_start ? MODE_ONE : MODE_TWO);
            if (check_start) begin
              table_bad <= 1'b0;
            end
            if (pass_one_start) begin
              gradient_bad <= 1'b0;
            end
            walk_state <= WALK_ENTRY_READ;
          end
        end

        WALK_ENTRY_READ: begin
          if (read_slot_free) begin
            upd_spad_rd_req <= 1'b1;
            upd_spad_rd_addr <= table_addr +
                {{(QN_SPAD_AW - QN_F_COMMIT_CNT_W) {1'b0}}, entry_index};
            read_kind <= KIND_ENTRY;
            walk_state <= WALK_ENTRY_WAIT;
          end
        end

        WALK_ENTRY_WAIT: begin
          if (spad_upd_rd_valid && return_kind == KIND_ENTRY &&
              read_valid_pipe[QN_SPAD_RD_LAT-1]) begin
            entry_grad_base   <= spad_upd_rd_data[QN_F_TAB_GRAD_LSB+:QN_SPAD_AW];
            entry_master_base <= spad_upd_rd_data[QN_F_TAB_MASTER_LSB+:QN_SPAD_AW];
            entry_copy_base   <= spad_upd_rd_data[QN_F_TAB_COPY_LSB+:QN_SPAD_AW];
            entry_elements    <= spad_upd_rd_data[QN_F_TAB_COUNT_LSB+:QN_F_TAB_COUNT_W];
            entry_eta         <= spad_upd_rd_data[QN_F_TAB_ETA_LSB+:QN_F_TAB_ETA_W];
            walk_state        <= WALK_ENTRY_USE;
          end
        end

        WALK_ENTRY_USE: begin
          stream_words  <= entry_grad_words[QN_SPAD_AW-1:0];
          stream_index  <= {QN_SPAD_AW{1'b0}};
          stream_master <= 1'b0;
          master_base   <= entry_master_base;
          copy_base     <= entry_copy_base;
          if (mode == MODE_CHECK) begin
            if (!entry_ok) begin
              table_bad <= 1'b1;
            end
            walk_state <= WALK_FINISH;
          end else if (mode == MODE_TWO) begin
            scale_count <= {SCALE_COUNT_W{1'b0}};
            walk_state  <= WALK_SCALE;
          end else begin
            walk_state <= WALK_STREAM;
          end
        end

        WALK_SCALE: begin
          scale_count <= scale_count + 1'b1;
          if (scale_count == SCALE_FIRST) begin
            eta_clip <= mul_product;
          end
          if (scale_count == SCALE_LAST) begin
            step_factor <= {~mul_product[QN_FP32_W-1], mul_product[QN_FP32_W-2:0]};
            walk_state  <= WALK_STREAM;
          end
        end

        WALK_STREAM: begin
          if (stream_issue) begin
            upd_spad_rd_req  <= 1'b1;
            upd_spad_rd_addr <= stream_addr;
            read_kind        <= (mode == MODE_TWO && stream_master) ? KIND_MASTER : KIND_GRAD;
            if (mode == MODE_TWO && !stream_master) begin
              stream_master <= 1'b1;
            end else begin
              stream_master <= 1'b0;
              stream_index  <= stream_next;
              if (stream_next == stream_words) begin
                walk_state <= WALK_SETTLE;
              end
            end
          end
        end

        WALK_SETTLE: begin
          if (stream_idle && !upd_spad_rd_req && (mode != MODE_TWO || pipes_idle)) begin
            walk_state <= WALK_FINISH;
          end
        end

        WALK_FINISH: begin
          if (entry_index != table_last_entry) begin
            entry_index <= entry_index + 1'b1;
            walk_state  <= WALK_ENTRY_READ;
            drain_count <= {DRAIN_W{1'b0}};
          end else if (mode == MODE_CHECK) begin
            check_done <= 1'b1;
            walk_state <= WALK_IDLE;
          end else if (pipes_idle) begin
            drain_count <= drain_count + 1'b1;
            if (mode == MODE_ONE) begin
              case (adder_slot)
                2'd0: partial_sum0 <= add_sum;
                2'd1: partial_sum1 <= add_sum;
                2'd2: partial_sum2 <= add_sum;
                default: partial_sum3 <= add_sum;
              endcase
            end
            if (drain_count == DRAIN_LAST) begin
              drain_count <= {DRAIN_W{1'b0}};
              if (mode == MODE_ONE) begin
                pass_one_done <= 1'b1;
              end else begin
                pass_two_done <= 1'b1;
              end
              walk_state <= WALK_IDLE;
            end
          end
        end
      endcase
    end
  end

  // shared multiplier and adder
  qn_upd_fpu u_fpu (
      .clk          (clk),
      .pipe_advance (pipe_advance),
      .norm_busy    (norm_busy),
      .norm_mul_a   (norm_mul_a),
      .norm_mul_b   (norm_mul_b),
      .norm_add_a   (norm_add_a),
      .norm_add_b   (norm_add_b),
      .scaling      (walk_state == WALK_SCALE),
      .scale_first  (scale_count <= SCALE_FIRST),
      .scale_exp    (scale_exp),
      .entry_eta    (entry_eta),
      .clip_factor  (clip_factor),
      .eta_clip     (eta_clip),
      .pass_two     (mode == MODE_TWO),
      .step_factor  (step_factor),
      .grad_s0      (grad_s0),
      .update_master(update_master),
      .square_valid (square_valid[SQUARE_DELAY-1]),
      .square       (square),
      .clear_sums   (clear_count != {CLEAR_W{1'b0}}),
      .mul_product  (mul_product),
      .add_sum      (add_sum)
  );

endmodule
