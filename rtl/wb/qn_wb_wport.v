// Array write port. Entries wait in a small FIFO and the head is moved into a request register
// that holds until its bank grants it. An entry may carry a fence, which ends a command on this
// port and leaves a token once every earlier word of the port has been granted.
module qn_wb_wport (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ent_push,
    output wire         ent_ready,
    input  wire         ent_word,
    input  wire         ent_fence,
    input  wire [  2:0] ent_tag,
    input  wire [ 12:0] ent_addr,
    input  wire [255:0] ent_data,
    input  wire         ent_numeric,
    input  wire [  4:0] ent_nonfinite,
    input  wire         ent_overflow,
    output reg          wr_req,
    output reg  [ 12:0] wr_addr,
    output reg  [255:0] wr_data,
    input  wire         wr_gnt,
    output wire         scr_numeric,
    output wire [  4:0] scr_nonfinite,
    output wire         scr_overflow,
    output wire         token_valid,
    output wire [  2:0] token_tag,
    input  wire         token_pop
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRY_DEPTH = 4;
  localparam integer TOKEN_DEPTH = 4;
  localparam integer COUNT_W = 5;
  localparam integer ENTRY_W = 1 + 1 + QN_TAG_W + QN_SPAD_AW + QN_WORD_W + 1 + COUNT_W + 1;
  localparam integer TOKEN_CNT_W = $clog2(TOKEN_DEPTH + 1);
  localparam [31:0] TOKEN_DEPTH_U = TOKEN_DEPTH;
  localparam [TOKEN_CNT_W:0] TOKEN_FULL = TOKEN_DEPTH_U[TOKEN_CNT_W:0];

  // entry queue
  wire                  head_valid;
  wire                  head_pop;
  wire                  head_word;
  wire                  head_fence;
  wire [  QN_TAG_W-1:0] head_tag;
  wire [QN_SPAD_AW-1:0] head_addr;
  wire [ QN_WORD_W-1:0] head_data;
  wire                  head_numeric;
  wire [   COUNT_W-1:0] head_nonfinite;
  wire                  head_overflow;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill level is not needed
  qn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRY_DEPTH)
  ) u_entry_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(ent_push),
      .push_ready(ent_ready),
      .push_data({
        ent_word, ent_fence, ent_tag, ent_addr, ent_data, ent_numeric, ent_nonfinite, ent_overflow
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
  reg req_fence;
  reg [QN_TAG_W-1:0] req_tag;
  reg req_numeric;
  reg [COUNT_W-1:0] req_nonfinite;
  reg req_overflow;

  wire granted = wr_req && wr_gnt;

  // Tokens are only pushed from here, so we load a fence only while the token FIFO has room for
  // it and for the fence already waiting in the request register.
  wire [TOKEN_CNT_W-1:0] token_count;
  wire [TOKEN_CNT_W:0] token_claim = {1'b0, token_count} + {{TOKEN_CNT_W{1'b0}}, wr_req && req_fence};
  wire token_room = token_claim < TOKEN_FULL;

  wire load_word = head_valid && head_word && (!wr_req || wr_gnt) && (!head_fence || token_room);
  wire retire_fence = head_valid && !head_word && !wr_req && token_room;

  assign head_pop = load_word || retire_fence;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req    <= 1'b0;
      req_fence <= 1'b0;
    end else if (load_word) begin
      wr_req    <= 1'b1;
      req_fence <= head_fence;
    end else if (wr_gnt) begin
      wr_req    <= 1'b0;
      req_fence <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load_word) begin
      wr_addr       <= head_addr;
      wr_data       <= head_data;
      req_tag       <= head_tag;
      req_numeric   <= head_numeric;
      req_nonfinite <= head_nonfinite;
      req_overflow  <= head_overflow;
    end
  end

  // screening of granted words
  assign scr_numeric   = granted && req_numeric;
  assign scr_nonfinite = granted ? req_nonfinite : {COUNT_W{1'b0}};
  assign scr_overflow  = granted && req_overflow;

  // fence tokens
  wire token_push = (granted && req_fence) || retire_fence;
  wire [QN_TAG_W-1:0] token_push_tag = retire_fence ? head_tag : req_tag;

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
