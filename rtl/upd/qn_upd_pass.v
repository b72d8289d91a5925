// Commit table walker with the pass 1 and pass 2 element pipelines.
// A walker reads the commit table one entry at a time and streams the entry's gradient words (and in
// pass 2 its master words) from the scratchpad into a small landing FIFO with reserved room. A
// serializer feeds one element a cycle. Pass 1 squares the descaled gradient into four partial sums
// that circulate through one adder, each element entering in the slot of its phase (j mod 4). Pass 2
// forms W + k*g and its BF16 copy and sends whole words to the writeback.
module qn_upd_pass (
    input  wire         clk,
    input  wire         rst_n,

    // control
    input  wire         pass_check_start,
    input  wire         pass_one_start,
    input  wire         pass_two_start,
    input  wire [ 12:0] pass_table_addr,
    input  wire [  7:0] pass_table_last,
    input  wire [  7:0] pass_ls_exp,
    input  wire [ 31:0] pass_clip,
    output reg          pass_check_done,
    output reg          pass_check_bad,
    output reg          pass_one_done,
    output reg          pass_one_bad,
    output reg  [ 31:0] pass_partial0,
    output reg  [ 31:0] pass_partial1,
    output reg  [ 31:0] pass_partial2,
    output reg  [ 31:0] pass_partial3,
    output reg          pass_two_done,

    // scratchpad read port
    output reg          upd_spad_rd_req,
    output reg  [ 12:0] upd_spad_rd_addr,
    input  wire         spad_upd_rd_gnt,
    input  wire         spad_upd_rd_valid,
    input  wire [255:0] spad_upd_rd_data,

    // writeback words
    output wire         upd_wb_valid,
    input  wire         wb_upd_ready,
    output wire [ 12:0] upd_wb_addr,
    output wire [255:0] upd_wb_data,
    output wire [  1:0] upd_wb_fmt,
    input  wire         wb_upd_written
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam [31:0] FP_NEG_ZERO = 32'h8000_0000;
  localparam integer LAND_DEPTH = 8;
  localparam integer DRAIN_CYCLES = 8;

  // step factor multiplies
  localparam integer SCALE_END = 2 * QN_FMUL_LAT + 1;
  localparam integer SCALE_W = $clog2(SCALE_END + 1);
  localparam [31:0] SCALE_FIRST_U = QN_FMUL_LAT;
  localparam [31:0] SCALE_END_U = SCALE_END;
  localparam [SCALE_W-1:0] SCALE_FIRST = SCALE_FIRST_U[SCALE_W-1:0];
  localparam [SCALE_W-1:0] SCALE_LAST = SCALE_END_U[SCALE_W-1:0];
  localparam [SCALE_W-1:0] SCALE_ONE = 1;

  localparam [1:0] MODE_CHECK = 2'd0;
  localparam [1:0] MODE_ONE = 2'd1;
  localparam [1:0] MODE_TWO = 2'd2;

  localparam [2:0] WK_IDLE = 3'd0;
  localparam [2:0] WK_ENTRY_READ = 3'd1;
  localparam [2:0] WK_ENTRY_WAIT = 3'd2;
  localparam [2:0] WK_ENTRY_USE = 3'd3;
  localparam [2:0] WK_SCALE = 3'd4;
  localparam [2:0] WK_STREAM = 3'd5;
  localparam [2:0] WK_SETTLE = 3'd6;
  localparam [2:0] WK_FINISH = 3'd7;

  localparam [1:0] KIND_ENTRY = 2'd0;
  localparam [1:0] KIND_GRAD = 2'd1;
  localparam [1:0] KIND_MASTER = 2'd2;

  // walker state
  reg  [  2:0] walk_state;
  reg  [  1:0] mode;
  reg  [  7:0] entry_index;
  reg  [ 12:0] entry_grad;
  reg  [ 12:0] entry_master;
  reg  [ 12:0] entry_copy;
  reg  [ 14:0] entry_count;
  reg  [ 31:0] entry_eta;
  reg  [ 12:0] stream_words;
  reg  [ 12:0] stream_word;
  reg          stream_second;
  reg  [  3:0] reserved;
  reg  [  1:0] read_kind;
  reg  [SCALE_W-1:0] scale_wait;
  reg  [ 31:0] step_factor;
  wire [ 31:0] scale_product;
  reg  [ 31:0] factor;
  reg  [ 12:0] master_base;
  reg  [ 12:0] copy_base;

  // table entry fields
  wire [ 13:0] entry_words = {2'b00, entry_count[14:3]};
  wire [ 13:0] entry_copy_words = {3'b000, entry_count[14:4]};
  wire         entry_count_ok = (entry_count != 15'd0) && (entry_count[3:0] == 4'd0) &&
                                (entry_count <= 15'd16384);
  wire         entry_grad_ok = ({1'b0, entry_grad} + entry_words) <= 14'd6144;
  wire         entry_master_ok = (entry_master >= QN_MASTER_FIRST[12:0]) &&
                                 (({1'b0, entry_master} + entry_words) <= 14'd8192);
  wire         entry_copy_ok = ({1'b0, entry_copy} + entry_copy_words) <= 14'd6144;
  wire         entry_eta_ok = (entry_eta[30:23] != 8'hFF);
  wire         entry_ok = entry_count_ok && entry_grad_ok && entry_master_ok && entry_copy_ok &&
                          entry_eta_ok;

  // powers of two of the loss scale
  wire         exp_is_max = (pass_ls_exp == 8'sd127);
  wire [  7:0] neg_exp_biased = 8'd127 - pass_ls_exp;
  wire [ 31:0] descale = exp_is_max ? 32'h0040_0000 : {1'b0, neg_exp_biased, 23'd0};
  wire [  9:0] overflow_exp = 10'd183 + {{2{pass_ls_exp[7]}}, pass_ls_exp};

  // landing FIFO
  wire [  1:0] read_kind_out;
  wire         land_push = spad_upd_rd_valid && (read_kind_out != KIND_ENTRY);
  // room is reserved before a read is issued, so the push side never sees a full FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  wire         land_ready;
  wire [  3:0] land_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire         land_valid;
  wire [256:0] land_data;
  reg          land_pop;
  reg  [  1:0] kind_pipe[0:QN_SPAD_RD_LAT-1];
  reg          kind_valid_pipe[0:QN_SPAD_RD_LAT-1];

  qn_fifo #(
      .WIDTH(257),
      .DEPTH(LAND_DEPTH)
  ) u_land (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(land_push),
      .push_ready(land_ready),
      .push_data ({read_kind_out == KIND_MASTER, spad_upd_rd_data}),
      .pop_valid (land_valid),
      .pop_ready (land_pop),
      .pop_data  (land_data),
      .count     (land_count)
  );

  // read kinds in flight
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
        kind_pipe[stage]       <= KIND_ENTRY;
        kind_valid_pipe[stage] <= 1'b0;
      end
    end else begin
      kind_pipe[0]       <= read_kind;
      kind_valid_pipe[0] <= upd_spad_rd_req && spad_upd_rd_gnt;
      for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1) begin
        kind_pipe[stage]       <= kind_pipe[stage-1];
        kind_valid_pipe[stage] <= kind_valid_pipe[stage-1];
      end
    end
  end
  assign read_kind_out = kind_pipe[QN_SPAD_RD_LAT-1];

  // serializer and element pipelines
  reg  [255:0] grad_word;
  reg  [255:0] master_word;
  reg          have_grad;
  reg          word_loaded;
  reg  [  2:0] lane;
  reg  [ 12:0] element_word;
  reg  [  1:0] slot;
  reg  [  1:0] element_phase;

  reg          e0_valid;
  reg  [ 31:0] e0_grad;
  reg  [ 31:0] e0_master;
  reg  [  2:0] e0_lane;
  reg  [ 12:0] e0_word;

  wire         pipe_en;
  wire         serial_ok;
  wire [ 31:0] lane_grad = grad_word[lane*32+:32];
  wire [ 31:0] lane_master = master_word[lane*32+:32];
  wire         aligned = (mode != MODE_ONE) || (slot == element_phase + 2'd1);
  wire         fetch_next = !word_loaded || (serial_ok && lane == 3'd7);

  assign serial_ok = word_loaded && aligned && pipe_en;

  // word loader: pass 2 pairs a gradient word with the master word behind it
  always @(*) begin
    land_pop = 1'b0;
    if (land_valid && fetch_next) begin
      land_pop = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_grad     <= 1'b0;
      word_loaded   <= 1'b0;
      lane          <= 3'd0;
      element_word  <= 13'd0;
      element_phase <= 2'd0;
      slot          <= 2'd0;
      e0_valid      <= 1'b0;
    end else begin
      slot <= slot + 2'd1;

      if (pass_one_start || pass_two_start) begin
        element_phase <= 2'd0;
      end

      // word index within the entry, the phase keeps counting over the whole table
      if (walk_state == WK_ENTRY_USE) begin
        element_word <= 13'd0;
      end

      if (serial_ok) begin
        lane          <= lane + 3'd1;
        element_phase <= element_phase + 2'd1;
        if (lane == 3'd7) begin
          word_loaded  <= 1'b0;
          element_word <= element_word + 13'd1;
        end
      end

      if (land_pop) begin
        if (mode == MODE_TWO && !land_data[256]) begin
          have_grad <= 1'b1;
        end else begin
          have_grad   <= 1'b0;
          word_loaded <= 1'b1;
          lane        <= 3'd0;
        end
      end

      if (pipe_en) begin
        e0_valid <= serial_ok;
      end
    end
  end

  always @(posedge clk) begin
    if (land_pop) begin
      if (mode == MODE_TWO && land_data[256]) begin
        master_word <= land_data[255:0];
      end else begin
        grad_word <= land_data[255:0];
      end
    end
    if (pipe_en && serial_ok) begin
      e0_grad   <= lane_grad;
      e0_master <= lane_master;
      e0_lane   <= lane;
      e0_word   <= element_word;
    end
  end

  // pass 1: screen, descale, square, accumulate by phase
  wire [ 7:0] e0_exp = e0_grad[30:23];
  wire        e0_bad = (e0_exp == 8'hFF) || ({2'b00, e0_exp} >= overflow_exp);

  // The square reaches the adder 2 + 2 * QN_FMUL_LAT cycles after its serializer slot, which
  // must be a multiple of four so that phase j lands in partial sum j.
  localparam integer SQUARE_AT = 2 * QN_FMUL_LAT;

  wire [31:0] descaled;
  wire [31:0] square;
  wire [31:0] partial_out;
  reg  [SQUARE_AT-1:0] square_valid;
  reg  [ 2:0] clear_count;

  qn_fp_mul u_descale (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (e0_grad),
      .in_b       (descale),
      .out_product(descaled)
  );

  qn_fp_mul u_square (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (descaled),
      .in_b       (descaled),
      .out_product(square)
  );

  qn_fp_add u_partial (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (square_valid[SQUARE_AT-1] ? square : FP_NEG_ZERO),
      .in_b   ((clear_count != 3'd0) ? FP_NEG_ZERO : partial_out),
      .out_sum(partial_out)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= {SQUARE_AT{1'b0}};
      clear_count  <= 3'd0;
    end else begin
      square_valid <= {square_valid[SQUARE_AT-2:0], e0_valid && (mode == MODE_ONE)};
      if (pass_one_start) begin
        clear_count <= 3'd4;
      end else if (clear_count != 3'd0) begin
        clear_count <= clear_count - 3'd1;
      end
    end
  end

  // pass 2
  wire two_drained;

  qn_upd_pass_two u_pass_two (
      .clk           (clk),
      .rst_n         (rst_n),
      .element_valid (e0_valid && (mode == MODE_TWO)),
      .element_ready (pipe_en),
      .element_grad  (e0_grad),
      .element_master(e0_master),
      .element_lane  (e0_lane),
      .element_word  (e0_word),
      .step_factor   (factor),
      .master_base   (master_base),
      .copy_base     (copy_base),
      .drained       (two_drained),
      .upd_wb_valid  (upd_wb_valid),
      .wb_upd_ready  (wb_upd_ready),
      .upd_wb_addr   (upd_wb_addr),
      .upd_wb_data   (upd_wb_data),
      .upd_wb_fmt    (upd_wb_fmt),
      .wb_upd_written(wb_upd_written)
  );

  // walker
  wire stream_idle = !land_valid && !word_loaded && !have_grad && !e0_valid &&
                     (reserved == 4'd0);
  wire pipes_idle = (square_valid == {SQUARE_AT{1'b0}}) && two_drained;
  wire want_stream = (walk_state == WK_STREAM) && (reserved < LAND_DEPTH[3:0]);
  wire read_slot_free = !upd_spad_rd_req || spad_upd_rd_gnt;
  wire stream_issue = read_slot_free && want_stream;
  wire pop_any = land_pop;

  wire [12:0] stream_addr = (mode == MODE_TWO && stream_second) ?
                            entry_master + stream_word : entry_grad + stream_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= 4'd0;
    end else begin
      reserved <= reserved + {3'd0, stream_issue} - {3'd0, pop_any};
    end
  end

  reg [3:0] settle_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state       <= WK_IDLE;
      mode             <= MODE_CHECK;
      entry_index      <= 8'd0;
      stream_words     <= 13'd0;
      stream_word      <= 13'd0;
      stream_second    <= 1'b0;
      upd_spad_rd_req  <= 1'b0;
      upd_spad_rd_addr <= 13'd0;
      read_kind        <= KIND_ENTRY;
      scale_wait       <= {SCALE_W{1'b0}};
      settle_count     <= 4'd0;
      factor           <= 32'd0;
      master_base      <= 13'd0;
      copy_base        <= 13'd0;
      pass_check_done  <= 1'b0;
      pass_check_bad   <= 1'b0;
      pass_one_done    <= 1'b0;
      pass_one_bad     <= 1'b0;
      pass_two_done    <= 1'b0;
      pass_partial0    <= 32'd0;
      pass_partial1    <= 32'd0;
      pass_partial2    <= 32'd0;
      pass_partial3    <= 32'd0;
      entry_grad       <= 13'd0;
      entry_master     <= 13'd0;
      entry_copy       <= 13'd0;
      entry_count      <= 15'd0;
      entry_eta        <= 32'd0;
      step_factor      <= 32'd0;
    end else begin
      pass_check_done <= 1'b0;
      pass_one_done   <= 1'b0;
      pass_two_done   <= 1'b0;

      if (upd_spad_rd_req && spad_upd_rd_gnt) begin
        upd_spad_rd_req <= 1'b0;
      end

      if (mode == MODE_ONE && e0_valid && e0_bad) begin
        pass_one_bad <= 1'b1;
      end

      case (walk_state)
        WK_IDLE: begin
          entry_index <= 8'd0;
          if (pass_check_start || pass_one_start || pass_two_start) begin
            mode <= pass_check_start ? MODE_CHECK : (pass_one_start ? MODE_ONE : MODE_TWO);
            if (pass_check_start) begin
              pass_check_bad <= 1'b0;
            end
            if (pass_one_start) begin
              pass_one_bad <= 1'b0;
            end
            walk_state <= WK_ENTRY_READ;
          end
        end

        WK_ENTRY_READ: begin
          if (read_slot_free) begin
            upd_spad_rd_req  <= 1'b1;
            upd_spad_rd_addr <= pass_table_addr + {5'd0, entry_index};
            read_kind        <= KIND_ENTRY;
            walk_state       <= WK_ENTRY_WAIT;
          end
        end

        WK_ENTRY_WAIT: begin
          if (spad_upd_rd_valid && read_kind_out == KIND_ENTRY && kind_valid_pipe[QN_SPAD_RD_LAT-1])
          begin
            entry_grad   <= spad_upd_rd_data[QN_F_TAB_GRAD_LSB+:QN_SPAD_AW];
            entry_master <= spad_upd_rd_data[QN_F_TAB_MASTER_LSB+:QN_SPAD_AW];
            entry_copy   <= spad_upd_rd_data[QN_F_TAB_COPY_LSB+:QN_SPAD_AW];
            entry_count  <= spad_upd_rd_data[QN_F_TAB_COUNT_LSB+:QN_F_TAB_COUNT_W];
            entry_eta    <= spad_upd_rd_data[QN_F_TAB_ETA_LSB+:32];
            walk_state <= WK_ENTRY_USE;
          end
        end

        WK_ENTRY_USE: begin
          stream_words  <= entry_words[12:0];
          stream_word   <= 13'd0;
          stream_second <= 1'b0;
          master_base   <= entry_master;
          copy_base     <= entry_copy;
          if (mode == MODE_CHECK) begin
            if (!entry_ok) begin
              pass_check_bad <= 1'b1;
            end
            walk_state <= WK_FINISH;
          end else if (mode == MODE_TWO) begin
            scale_wait <= {SCALE_W{1'b0}};
            walk_state <= WK_SCALE;
          end else begin
            walk_state <= WK_STREAM;
          end
        end

        // k = -((eta * clip) * 2^-e)
        WK_SCALE: begin
          scale_wait <= scale_wait + SCALE_ONE;
          if (scale_wait == SCALE_FIRST) begin
            step_factor <= scale_product;
          end
          if (scale_wait == SCALE_LAST) begin
            factor     <= {~scale_product[31], scale_product[30:0]};
            walk_state <= WK_STREAM;
          end
        end

        WK_STREAM: begin
          if (stream_issue) begin
            upd_spad_rd_req  <= 1'b1;
            upd_spad_rd_addr <= stream_addr;
            read_kind        <= (mode == MODE_TWO && stream_second) ? KIND_MASTER : KIND_GRAD;
            if (mode == MODE_TWO && !stream_second) begin
              stream_second <= 1'b1;
            end else begin
              stream_second <= 1'b0;
              stream_word   <= stream_word + 13'd1;
              if (stream_word + 13'd1 == stream_words) begin
                walk_state <= WK_SETTLE;
              end
            end
          end
        end

        WK_SETTLE: begin
          if (stream_idle && !upd_spad_rd_req && (mode != MODE_TWO || pipes_idle)) begin
            walk_state <= WK_FINISH;
          end
        end

        WK_FINISH: begin
          if (entry_index != pass_table_last) begin
            entry_index <= entry_index + 8'd1;
            walk_state  <= WK_ENTRY_READ;
            settle_count <= 4'd0;
          end else if (mode == MODE_CHECK) begin
            pass_check_done <= 1'b1;
            walk_state      <= WK_IDLE;
          end else if (pipes_idle) begin
            settle_count <= settle_count + 4'd1;
            if (mode == MODE_ONE) begin
              case (slot)
                2'd0: pass_partial0 <= partial_out;
                2'd1: pass_partial1 <= partial_out;
                2'd2: pass_partial2 <= partial_out;
                default: pass_partial3 <= partial_out;
              endcase
            end
            if (settle_count == DRAIN_CYCLES[3:0] - 4'd1) begin
              settle_count <= 4'd0;
              if (mode == MODE_ONE) begin
                pass_one_done <= 1'b1;
              end else begin
                pass_two_done <= 1'b1;
              end
              walk_state <= WK_IDLE;
            end
          end
        end

        default: walk_state <= WK_IDLE;
      endcase
    end
  end

  // per-entry step factor
  qn_fp_mul u_scale (
      .clk        (clk),
      .en         (1'b1),
      .in_a       ((scale_wait <= SCALE_FIRST) ? entry_eta : step_factor),
      .in_b       ((scale_wait <= SCALE_FIRST) ? pass_clip : descale),
      .out_product(scale_product)
  );

endmodule
