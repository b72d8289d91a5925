// Vector-side write port, shared round-robin by vector unit words and update unit words. Vector
// words are screened before they enter the request register. A vector word marked last completes
// its command, and every update word is reported back once its bank has granted it.
module qn_wb_vport (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] ovf_exp,
    input  wire         ovf_off,
    input  wire         vec_wb_valid,
    output wire         wb_vec_ready,
    input  wire [ 12:0] vec_wb_addr,
    input  wire [255:0] vec_wb_data,
    input  wire [  1:0] vec_wb_fmt,
    input  wire         vec_wb_grad,
    input  wire         vec_wb_last,
    input  wire [  2:0] vec_wb_tag,
    input  wire         upd_wb_valid,
    output wire         wb_upd_ready,
    input  wire [ 12:0] upd_wb_addr,
    input  wire [255:0] upd_wb_data,
    output reg          wr_req,
    output reg  [ 12:0] wr_addr,
    output reg  [255:0] wr_data,
    input  wire         wr_gnt,
    output wire         scr_numeric,
    output wire [  4:0] scr_nonfinite,
    output wire         scr_overflow,
    output reg          vec_done,
    output reg  [  2:0] vec_done_tag,
    output reg          upd_written
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer IN_DEPTH = 2;
  localparam integer COUNT_W = 5;
  localparam integer VEC_ENTRY_W = QN_SPAD_AW + QN_WORD_W + 2 + 1 + 1 + QN_TAG_W;
  localparam integer UPD_ENTRY_W = QN_SPAD_AW + QN_WORD_W;
  localparam integer SRC_VEC = 0;
  localparam integer SRC_UPD = 1;

  // input queues
  wire                  vec_head_valid;
  wire                  vec_head_pop;
  wire [QN_SPAD_AW-1:0] vec_head_addr;
  wire [ QN_WORD_W-1:0] vec_head_data;
  wire [           1:0] vec_head_fmt;
  wire                  vec_head_grad;
  wire                  vec_head_last;
  wire [  QN_TAG_W-1:0] vec_head_tag;
  wire                  upd_head_valid;
  wire                  upd_head_pop;
  wire [QN_SPAD_AW-1:0] upd_head_addr;
  wire [ QN_WORD_W-1:0] upd_head_data;

  /* verilator lint_off PINCONNECTEMPTY */
  // fill levels are not needed
  qn_fifo #(
      .WIDTH(VEC_ENTRY_W),
      .DEPTH(IN_DEPTH)
  ) u_vec_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(vec_wb_valid),
      .push_ready(wb_vec_ready),
      .push_data({vec_wb_addr, vec_wb_data, vec_wb_fmt, vec_wb_grad, vec_wb_last, vec_wb_tag}),
      .pop_valid(vec_head_valid),
      .pop_ready(vec_head_pop),
      .pop_data({
        vec_head_addr, vec_head_data, vec_head_fmt, vec_head_grad, vec_head_last, vec_head_tag
      }),
      .count()
  );

  qn_fifo #(
      .WIDTH(UPD_ENTRY_W),
      .DEPTH(IN_DEPTH)
  ) u_upd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(upd_wb_valid),
      .push_ready(wb_upd_ready),
      .push_data ({upd_wb_addr, upd_wb_data}),
      .pop_valid (upd_head_valid),
      .pop_ready (upd_head_pop),
      .pop_data  ({upd_head_addr, upd_head_data}),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // screening of the vector head
  wire               head_numeric;
  wire [COUNT_W-1:0] head_nonfinite;
  wire               head_overflow;

  qn_wb_screen u_screen (
      .word     (vec_head_data),
      .fmt      (vec_head_fmt),
      .grad     (vec_head_grad),
      .ovf_exp  (ovf_exp),
      .ovf_off  (ovf_off),
      .numeric  (head_numeric),
      .nonfinite(head_nonfinite),
      .overflow (head_overflow)
  );

  // source arbitration
  wire       load = !wr_req || wr_gnt;
  wire [1:0] src_gnt;

  qn_rr_arb #(
      .N(2)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({upd_head_valid, vec_head_valid}),
      .advance(load),
      .grant  (src_gnt)
  );

  wire take_vec = load && src_gnt[SRC_VEC];
  wire take_upd = load && src_gnt[SRC_UPD];

  assign vec_head_pop = take_vec;
  assign upd_head_pop = take_upd;

  // request register
  reg                req_vec;
  reg                req_last;
  reg [QN_TAG_W-1:0] req_tag;
  reg                req_numeric;
  reg [ COUNT_W-1:0] req_nonfinite;
  reg                req_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req   <= 1'b0;
      req_vec  <= 1'b0;
      req_last <= 1'b0;
    end else if (load) begin
      wr_req   <= take_vec || take_upd;
      req_vec  <= take_vec;
      req_last <= take_vec && vec_head_last;
    end
  end

  always @(posedge clk) begin
    if (take_vec) begin
      wr_addr       <= vec_head_addr;
      wr_data       <= vec_head_data;
      req_tag       <= vec_head_tag;
      req_numeric   <= head_numeric;
      req_nonfinite <= head_nonfinite;
      req_overflow  <= head_overflow;
    end else if (take_upd) begin
      wr_addr       <= upd_head_addr;
      wr_data       <= upd_head_data;
      req_numeric   <= 1'b0;
      req_nonfinite <= {COUNT_W{1'b0}};
      req_overflow  <= 1'b0;
    end
  end

  // grant reports
  wire granted = wr_req && wr_gnt;

  assign scr_numeric   = granted && req_numeric;
  assign scr_nonfinite = granted ? req_nonfinite : {COUNT_W{1'b0}};
  assign scr_overflow  = granted && req_overflow;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_done     <= 1'b0;
      vec_done_tag <= {QN_TAG_W{1'b0}};
      upd_written  <= 1'b0;
    end else begin
      vec_done     <= granted && req_vec && req_last;
      vec_done_tag <= req_tag;
      upd_written  <= granted && !req_vec;
    end
  end

endmodule
