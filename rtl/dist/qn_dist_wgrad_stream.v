// Word streams of the weight-gradient sequencer, one current and one next word per stream.
// The fetcher fills the next words of every stream for one iteration, and the consumer moves
// them to the current words in one step. Every stream then hands out one lane a step in lockstep.
module qn_dist_wgrad_stream #(
    parameter integer STREAMS = 16,
    parameter integer WORD_W  = 256
) (
    input wire clk,
    input wire rst_n,

    input wire restart,

    // fetcher side
    input  wire                       wr_valid,
    input  wire [$clog2(STREAMS)-1:0] wr_index,
    input  wire [         WORD_W-1:0] wr_data,
    input  wire                       wr_row_valid,
    input  wire                       wr_iter_last,
    output reg                        next_full,
    output wire                       moved,

    // consumer side
    input  wire                  advance,
    input  wire                  shift,
    output wire                  primed_out,
    output wire [STREAMS*16-1:0] head_data,
    output wire [   STREAMS-1:0] head_valid
);

  localparam integer LANE_W = 16;

  reg [STREAMS-1:0] current_valid;
  reg [STREAMS-1:0] next_valid;
  reg primed;

  // the first iteration of a command moves in without the consumer
  wire prime = !primed && next_full;
  wire move = advance || prime;

  assign moved = move;
  assign primed_out = primed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_full <= 1'b0;
      primed <= 1'b0;
      current_valid <= {STREAMS{1'b0}};
      next_valid <= {STREAMS{1'b0}};
    end else begin
      if (restart) primed <= 1'b0;
      else if (prime) primed <= 1'b1;

      if (wr_valid && wr_iter_last) next_full <= 1'b1;
      else if (move) next_full <= 1'b0;

      if (move) current_valid <= next_valid;
      if (wr_valid) next_valid[wr_index] <= wr_row_valid;
    end
  end

  // Every word moves or shifts in the same step, so the words are registers of their own.
  genvar stream;
  generate
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin : g_stream
      reg [WORD_W-1:0] current_word;
      reg [WORD_W-1:0] next_word;

      always @(posedge clk) begin
        if (move) current_word <= next_word;
        else if (shift) current_word <= {{LANE_W{1'b0}}, current_word[WORD_W-1:LANE_W]};
        if (wr_valid && wr_index == stream) next_word <= wr_data;
      end

      assign head_data[stream*LANE_W+:LANE_W] = current_word[LANE_W-1:0];
      assign head_valid[stream] = current_valid[stream];
    end
  endgenerate

endmodule
