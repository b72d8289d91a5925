// Pass 2 element pipeline of COMMIT.
// Every element of an entry gets W + k*g from the multiplier and adder of the walker, while we
// delay its master to meet the product, and we collect the eight FP32 results of a word and
// sixteen BF16 copies of two words. Each full master word and each full copy word goes into a
// small queue in front of the writeback port. The queue keeps room for the words already in the
// pipeline, so element_ready stalls the pipeline early.
module qn_upd_pass_two (
    clk,
    rst_n,
    element_valid,
    element_ready,
    element_master,
    entry_start,
    update_master,
    new_master,
    master_base,
    copy_base,
    drained,
    upd_wb_valid,
    wb_upd_ready,
    upd_wb_addr,
    upd_wb_data,
    upd_wb_fmt,
    wb_upd_written
);

  `include "qn_params.vh"

  localparam integer LANE_W = $clog2(QN_FP32_LANES);
  localparam integer COPY_LANE_W = $clog2(QN_BF16_LANES);
  localparam integer FORMAT_W = 2;
  localparam integer QUEUE_W = FORMAT_W + QN_SPAD_AW + QN_WORD_W;
  localparam integer QUEUE_DEPTH = 4;
  localparam integer QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam integer QUEUE_ROOM = 2;
  localparam integer OPEN_W = 5;
  localparam integer PIPE_DEPTH = QN_FMUL_LAT + QN_FADD_LAT;
  localparam integer PIPE_LAST = PIPE_DEPTH - 1;
  localparam [31:0] LAST_LANE_U = QN_FP32_LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_U[LANE_W-1:0];
  localparam [QUEUE_COUNT_W-1:0] QUEUE_ROOM_COUNT = QUEUE_ROOM[QUEUE_COUNT_W-1:0];
  localparam [OPEN_W-1:0] OPEN_ONE = 1;

  input wire clk;
  input wire rst_n;

  // elements
  input wire element_valid;
  output wire element_ready;
  input wire [QN_FP32_W-1:0] element_master;
  input wire entry_start;
  output wire [QN_FP32_W-1:0] update_master;
  input wire [QN_FP32_W-1:0] new_master;
  input wire [QN_SPAD_AW-1:0] master_base;
  input wire [QN_SPAD_AW-1:0] copy_base;
  output wire drained;

  // writeback words
  output reg upd_wb_valid;
  input wire wb_upd_ready;
  output wire [QN_SPAD_AW-1:0] upd_wb_addr;
  output wire [QN_WORD_W-1:0] upd_wb_data;
  output wire [FORMAT_W-1:0] upd_wb_fmt;
  input wire wb_upd_written;

  // master delay and BF16 copy
  wire [QN_BF16_W-1:0] new_copy;
  reg [QN_FP32_W-1:0] master_delay[0:QN_FMUL_LAT-1];
  reg [PIPE_DEPTH-1:0] valid_delay;
  integer delay;

  assign update_master = master_delay[QN_FMUL_LAT-1];

  qn_f32_to_bf16 u_copy (
      .in_value (new_master),
      .out_value(new_copy)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_delay <= {PIPE_DEPTH{1'b0}};
    end else if (element_ready) begin
      valid_delay <= {valid_delay[PIPE_DEPTH-2:0], element_valid};
    end
  end

  always @(posedge clk) begin
    if (element_ready) begin
      master_delay[0] <= element_master;
      for (delay = 1; delay < QN_FMUL_LAT; delay = delay + 1) begin
        master_delay[delay] <= master_delay[delay-1];
      end
    end
  end

  // Results leave in element order, so we count lanes and words at the output rather than carry
  // them through the pipeline. An entry starts only once pass 2 is drained.
  wire result_valid = element_ready && valid_delay[PIPE_LAST];
  reg [LANE_W-1:0] result_lane;
  reg [QN_SPAD_AW-1:0] result_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_lane <= {LANE_W{1'b0}};
      result_word <= {QN_SPAD_AW{1'b0}};
    end else if (entry_start) begin
      result_lane <= {LANE_W{1'b0}};
      result_word <= {QN_SPAD_AW{1'b0}};
    end else if (result_valid) begin
      result_lane <= result_lane + 1'b1;
      if (result_lane == LAST_LANE) begin
        result_word <= result_word + 1'b1;
      end
    end
  end

  // word assembly
  wire [COPY_LANE_W-1:0] copy_lane = {result_word[0], result_lane};
  reg [QN_WORD_W-QN_FP32_W-1:0] master_lanes;
  reg [QN_WORD_W-1:0] copy_lanes;
  reg copy_push;
  reg [QN_SPAD_AW-1:0] copy_addr;

  wire master_push = result_valid && (result_lane == LAST_LANE);
  wire queue_push = master_push || copy_push;
  wire [QUEUE_W-1:0] queue_push_data = copy_push ? {QN_FMT_BF16, copy_addr, copy_lanes} :
                                       {QN_FMT_FP32, master_base + result_word,
                                        {new_master, master_lanes}};
  // element_ready keeps room for the two pushes that can follow it
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] queue_count;
  wire queue_valid;
  wire queue_pop;
  wire [QUEUE_W-1:0] queue_head;
  reg [QUEUE_W-1:0] write_word;

  assign element_ready = (queue_count <= QUEUE_ROOM_COUNT);

  always @(posedge clk) begin
    if (result_valid && result_lane != LAST_LANE) begin
      master_lanes[result_lane*QN_FP32_W+:QN_FP32_W] <= new_master;
    end
    if (result_valid) begin
      copy_lanes[copy_lane*QN_BF16_W+:QN_BF16_W] <= new_copy;
    end
    if (master_push && result_word[0]) begin
      copy_addr <= copy_base + {1'b0, result_word[QN_SPAD_AW-1:1]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_push <= 1'b0;
    end else begin
      copy_push <= master_push && result_word[0];
    end
  end

  qn_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(queue_push),
      .push_ready(queue_ready),
      .push_data (queue_push_data),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_head),
      .count     (queue_count)
  );

  // Words leave from a register rather than through the FIFO read mux, because the mux and the
  // port buffers alone used up the half-cycle output budget in layout.
  assign queue_pop = queue_valid && (!upd_wb_valid || wb_upd_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) upd_wb_valid <= 1'b0;
    else if (!upd_wb_valid || wb_upd_ready) upd_wb_valid <= queue_valid;
  end

  always @(posedge clk) begin
    if (queue_pop) write_word <= queue_head;
  end

  assign upd_wb_fmt  = write_word[QN_SPAD_AW+QN_WORD_W+:FORMAT_W];
  assign upd_wb_addr = write_word[QN_WORD_W+:QN_SPAD_AW];
  assign upd_wb_data = write_word[QN_WORD_W-1:0];

  // outstanding writeback words
  reg [OPEN_W-1:0] writes_open;
  wire write_sent = upd_wb_valid && wb_upd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= {OPEN_W{1'b0}};
    end else begin
      writes_open <= writes_open + (write_sent ? OPEN_ONE : {OPEN_W{1'b0}}) -
                     (wb_upd_written ? OPEN_ONE : {OPEN_W{1'b0}});
    end
  end

  assign drained = (valid_delay == {PIPE_DEPTH{1'b0}}) && !copy_push && !queue_valid &&
                   !upd_wb_valid && (writes_open == {OPEN_W{1'b0}});

endmodule
