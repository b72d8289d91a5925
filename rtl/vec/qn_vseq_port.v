// One scratchpad read port of the vector sequencer. Addresses queue up in a small FIFO and go out
// through a request register that is reloaded in the cycle of its grant. A request is raised only
// while the return FIFO has room for it counting every word already requested, because read data
// cannot be held back.
module qn_vseq_port #(
    parameter integer ADDR_DEPTH = 4,
    parameter integer RET_DEPTH  = 8
) (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_addr,
    rd_req,
    rd_addr,
    rd_gnt,
    rd_valid,
    rd_data,
    pop_valid,
    pop_ready,
    pop_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer USED_W = $clog2(RET_DEPTH + 1);
  localparam [31:0] RET_DEPTH_U = RET_DEPTH;
  localparam [USED_W-1:0] USED_MAX = RET_DEPTH_U[USED_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  output wire push_ready;
  input wire [QN_SPAD_AW-1:0] push_addr;
  output reg rd_req;
  output reg [QN_SPAD_AW-1:0] rd_addr;
  input wire rd_gnt;
  input wire rd_valid;
  input wire [QN_WORD_W-1:0] rd_data;
  output wire pop_valid;
  input wire pop_ready;
  output wire [QN_WORD_W-1:0] pop_data;

  wire                  addr_valid;
  wire [QN_SPAD_AW-1:0] addr_head;
  // Only the bound checker looks at this, because the credits keep the return FIFO from filling.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  ret_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  load_req;
  wire                  pop_fire;
  reg  [    USED_W-1:0] used;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill counts of both FIFOs are not needed because the credit counter covers them.
  qn_fifo #(
      .WIDTH(QN_SPAD_AW),
      .DEPTH(ADDR_DEPTH)
  ) u_addr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_addr),
      .pop_valid (addr_valid),
      .pop_ready (load_req),
      .pop_data  (addr_head),
      .count     ()
  );

  qn_fifo #(
      .WIDTH(QN_WORD_W),
      .DEPTH(RET_DEPTH)
  ) u_ret_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_valid),
      .push_ready(ret_push_ready),
      .push_data (rd_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign load_req = addr_valid && (!rd_req || rd_gnt) && (used != USED_MAX);
  assign pop_fire = pop_valid && pop_ready;

  // request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req  <= 1'b0;
      rd_addr <= {QN_SPAD_AW{1'b0}};
    end else if (load_req) begin
      rd_req  <= 1'b1;
      rd_addr <= addr_head;
    end else if (rd_gnt) begin
      rd_req <= 1'b0;
    end
  end

  // return credits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) used <= {USED_W{1'b0}};
    else if (load_req && !pop_fire) used <= used + 1'b1;
    else if (pop_fire && !load_req) used <= used - 1'b1;
  end


endmodule
