// Array write port. Entries wait in a small FIFO and the head is moved into a request register
// that holds until its bank grants it. An entry may carry a fence, which ends a command on this
// port and leaves a token once every earlier word of the port has been granted.
module qn_wb_wport (
    clk,
    rst_n,
    entry_push,
    entry_ready,
    entry_word,
    entry_fence,
    entry_tag,
    entry_addr,
    entry_data,
    entry_numeric,
    entry_nonfinite,
    entry_overflow,
    wr_req,
    wr_addr,
    wr_data,
    wr_gnt,
    screen_numeric,
    screen_nonfinite,
    screen_overflow,
    token_valid,
    token_tag,
    token_pop
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_DEPTH = 4;
  localparam integer TOKEN_DEPTH = 4;
  localparam integer NONFINITE_W = $clog2(QN_WORD_W / 16 + 1);
  localparam integer ENTRY_W = 1 + 1 + QN_TAG_W + QN_SPAD_AW + QN_WORD_W + 1 + NONFINITE_W + 1;
  localparam integer TOKEN_COUNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam [31:0] TOKEN_DEPTH_U = TOKEN_DEPTH;
  localparam [TOKEN_COUNT_W:0] TOKEN_FULL = TOKEN_DEPTH_U[TOKEN_COUNT_W:0];

  input wire clk;
  input wire rst_n;
  input wire entry_push;
  output wire entry_ready;
  input wire entry_word;
  input wire entry_fence;
  input wire [QN_TAG_W-1:0] entry_tag;
  input wire [QN_SPAD_AW-1:0] entry_addr;
  input wire [QN_WORD_W-1:0] entry_data;
  input wire entry_numeric;
  input wire [NONFINITE_W-1:0] entry_nonfinite;
  input wire entry_overflow;
  output reg wr_req;
  output reg [QN_SPAD_AW-1:0] wr_addr;
  output reg [QN_WORD_W-1:0] wr_data;
  input wire wr_gnt;
  output wire screen_numeric;
  output wire [NONFINITE_W-1:0] screen_nonfinite;
  output wire screen_overflow;
  output wire token_valid;
  output wire [QN_TAG_W-1:0] token_tag;
  input wire token_pop;

  // entry queue
  wire                   head_valid;
  wire                   head_pop;
  wire                   head_word;
  wire                   head_fence;
  wire [   QN_TAG_W-1:0] head_tag;
  wire [ QN_SPAD_AW-1:0] head_addr;
  wire [  QN_WORD_W-1:0] head_data;
  wire                   head_numeric;
  wire [NONFINITE_W-1:0] head_nonfinite;
  wire                   head_overflow;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill level is not needed
  qn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(entry_push),
      .push_ready(entry_ready),
      .push_data({
        entry_word,
        entry_fence,
        entry_tag,
        entry_addr,
        entry_data,
        entry_numeric,
        entry_nonfinite,
        entry_overflow
      }),
      .pop_valid(head_valid),
      .pop_ready(head_pop),
      .pop_data({
        head_word,
        head_fence,
        head_tag,
        head_addr,
        head_data,
        head_numeric,
        head_nonfinite,
        head_overflow
      }),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // request register
  reg request_fence;
  reg [QN_TAG_W-1:0] request_tag;
  reg request_numeric;
  reg [NONFINITE_W-1:0] request_nonfinite;
  reg request_overflow;

  wire granted = wr_req && wr_gnt;

  // Tokens are only pushed from here, so we load a fence only while the token FIFO has room for
  // it and for the fence already waiting in the request register.
  wire [TOKEN_COUNT_W-1:0] token_count;
  wire fence_waiting = wr_req && request_fence;
  wire [TOKEN_COUNT_W:0] token_claim = {1'b0, token_count} + {{TOKEN_COUNT_W{1'b0}}, fence_waiting};
  wire token_room = token_claim < TOKEN_FULL;

  wire load_word = head_valid && head_word && (!wr_req || wr_gnt) && (!head_fence || token_room);
  wire retire_fence = head_valid && !head_word && !wr_req && token_room;

  assign head_pop = load_word || retire_fence;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req        <= 1'b0;
      request_fence <= 1'b0;
    end else if (load_word) begin
      wr_req        <= 1'b1;
      request_fence <= head_fence;
    end else if (wr_gnt) begin
      wr_req        <= 1'b0;
      request_fence <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_word) begin
      wr_addr           <= head_addr;
      wr_data           <= head_data;
      request_tag       <= head_tag;
      request_numeric   <= head_numeric;
      request_nonfinite <= head_nonfinite;
      request_overflow  <= head_overflow;
    end
  end

  // screening of granted words
  assign screen_numeric   = granted && request_numeric;
  assign screen_nonfinite = granted ? request_nonfinite : {NONFINITE_W{1'b0}};
  assign screen_overflow  = granted && request_overflow;

  // fence tokens
  wire token_push = (granted && request_fence) || retire_fence;
  wire [QN_TAG_W-1:0] token_push_tag = retire_fence ? head_tag : request_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  // room is checked through the count
  qn_fifo #(
      .WIDTH(QN_TAG_W),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(token_push),
      .push_ready(),
      .push_data (token_push_tag),
      .pop_valid (token_valid),
      .pop_ready (token_pop),
      .pop_data  (token_tag),
      .count     (token_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
