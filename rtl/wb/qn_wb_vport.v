// Vector-side write port, shared round-robin by vector unit words and update unit words. Vector
// words are screened before they enter the request register. A vector word marked last completes
// its command, and every update word is reported back once its bank has granted it.
module qn_wb_vport (
    clk,
    rst_n,
    overflow_exp,
    overflow_disabled,
    vec_wb_valid,
    wb_vec_ready,
    vec_wb_addr,
    vec_wb_data,
    vec_wb_fmt,
    vec_wb_grad,
    vec_wb_last,
    vec_wb_tag,
    upd_wb_valid,
    wb_upd_ready,
    upd_wb_addr,
    upd_wb_data,
    wr_req,
    wr_addr,
    wr_data,
    wr_gnt,
    screen_numeric,
    screen_nonfinite,
    screen_overflow,
    vector_done,
    vector_done_tag,
    update_written
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IN_DEPTH = 2;
  localparam integer FORMAT_W = 2;
  localparam integer EXP_W = 8;
  localparam integer NONFINITE_W = $clog2(QN_WORD_W / 16 + 1);
  localparam integer VECTOR_ENTRY_W = QN_SPAD_AW + QN_WORD_W + FORMAT_W + 1 + 1 + QN_TAG_W;
  localparam integer UPDATE_ENTRY_W = QN_SPAD_AW + QN_WORD_W;
  localparam integer SOURCES = 2;
  localparam integer SOURCE_VECTOR = 0;
  localparam integer SOURCE_UPDATE = 1;

  input wire clk;
  input wire rst_n;
  input wire [EXP_W-1:0] overflow_exp;
  input wire overflow_disabled;
  input wire vec_wb_valid;
  output wire wb_vec_ready;
  input wire [QN_SPAD_AW-1:0] vec_wb_addr;
  input wire [QN_WORD_W-1:0] vec_wb_data;
  input wire [FORMAT_W-1:0] vec_wb_fmt;
  input wire vec_wb_grad;
  input wire vec_wb_last;
  input wire [QN_TAG_W-1:0] vec_wb_tag;
  input wire upd_wb_valid;
  output wire wb_upd_ready;
  input wire [QN_SPAD_AW-1:0] upd_wb_addr;
  input wire [QN_WORD_W-1:0] upd_wb_data;
  output reg wr_req;
  output reg [QN_SPAD_AW-1:0] wr_addr;
  output reg [QN_WORD_W-1:0] wr_data;
  input wire wr_gnt;
  output wire screen_numeric;
  output wire [NONFINITE_W-1:0] screen_nonfinite;
  output wire screen_overflow;
  output reg vector_done;
  output reg [QN_TAG_W-1:0] vector_done_tag;
  output reg update_written;

  // input queues
  wire                  vector_head_valid;
  wire                  vector_head_pop;
  wire [QN_SPAD_AW-1:0] vector_head_addr;
  wire [ QN_WORD_W-1:0] vector_head_data;
  wire [  FORMAT_W-1:0] vector_head_format;
  wire                  vector_head_grad;
  wire                  vector_head_last;
  wire [  QN_TAG_W-1:0] vector_head_tag;
  wire                  update_head_valid;
  wire                  update_head_pop;
  wire [QN_SPAD_AW-1:0] update_head_addr;
  wire [ QN_WORD_W-1:0] update_head_data;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill levels are not needed
  qn_fifo #(
      .WIDTH(VECTOR_ENTRY_W),
      .DEPTH(IN_DEPTH)
  ) u_vector_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(vec_wb_valid),
      .push_ready(wb_vec_ready),
      .push_data({vec_wb_addr, vec_wb_data, vec_wb_fmt, vec_wb_grad, vec_wb_last, vec_wb_tag}),
      .pop_valid(vector_head_valid),
      .pop_ready(vector_head_pop),
      .pop_data({
        vector_head_addr,
        vector_head_data,
        vector_head_format,
        vector_head_grad,
        vector_head_last,
        vector_head_tag
      }),
      .count()
  );

  qn_fifo #(
      .WIDTH(UPDATE_ENTRY_W),
      .DEPTH(IN_DEPTH)
  ) u_update_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(upd_wb_valid),
      .push_ready(wb_upd_ready),
      .push_data ({upd_wb_addr, upd_wb_data}),
      .pop_valid (update_head_valid),
      .pop_ready (update_head_pop),
      .pop_data  ({update_head_addr, update_head_data}),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // screening of the vector head
  wire                   head_numeric;
  wire [NONFINITE_W-1:0] head_nonfinite;
  wire                   head_overflow;

  qn_wb_screen u_screen (
      .word             (vector_head_data),
      .format           (vector_head_format),
      .grad             (vector_head_grad),
      .overflow_exp     (overflow_exp),
      .overflow_disabled(overflow_disabled),
      .numeric          (head_numeric),
      .nonfinite        (head_nonfinite),
      .overflow         (head_overflow)
  );

  // source arbitration
  wire               load = !wr_req || wr_gnt;
  wire [SOURCES-1:0] source_grant;

  qn_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({update_head_valid, vector_head_valid}),
      .advance(load),
      .grant  (source_grant)
  );

  wire take_vector = load && source_grant[SOURCE_VECTOR];
  wire take_update = load && source_grant[SOURCE_UPDATE];

  assign vector_head_pop = take_vector;
  assign update_head_pop = take_update;

  // request register
  reg                   request_vector;
  reg                   request_last;
  reg [   QN_TAG_W-1:0] request_tag;
  reg                   request_numeric;
  reg [NONFINITE_W-1:0] request_nonfinite;
  reg                   request_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req         <= 1'b0;
      request_vector <= 1'b0;
      request_last   <= 1'b0;
    end else if (load) begin
      wr_req         <= take_vector || take_update;
      request_vector <= take_vector;
      request_last   <= take_vector && vector_head_last;
    end
  end

  always @(posedge clk) begin
    if (take_vector) begin
      wr_addr           <= vector_head_addr;
      wr_data           <= vector_head_data;
      request_tag       <= vector_head_tag;
      request_numeric   <= head_numeric;
      request_nonfinite <= head_nonfinite;
      request_overflow  <= head_overflow;
    end else if (take_update) begin
      wr_addr           <= update_head_addr;
      wr_data           <= update_head_data;
      request_numeric   <= 1'b0;
      request_nonfinite <= {NONFINITE_W{1'b0}};
      request_overflow  <= 1'b0;
    end
  end

  // grant reports
  wire granted = wr_req && wr_gnt;

  assign screen_numeric   = granted && request_numeric;
  assign screen_nonfinite = granted ? request_nonfinite : {NONFINITE_W{1'b0}};
  assign screen_overflow  = granted && request_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_done     <= 1'b0;
      vector_done_tag <= {QN_TAG_W{1'b0}};
      update_written  <= 1'b0;
    end else begin
      vector_done     <= granted && request_vector && request_last;
      vector_done_tag <= request_tag;
      update_written  <= granted && !request_vector;
    end
  end

endmodule
