// Error row reads of the weight-gradient sequencer, one word per output channel of the row tile
// for every output row and error word.
module qn_dist_wgrad_err #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer REC_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [   2:0] cst_ro,
    input wire [   6:0] cst_oh,
    input wire [AW-1:0] cst_ohro,

    input  wire             rec_valid,
    // verilator lint_off UNUSEDSIGNAL
    // the record carries the fields of every unit
    input  wire [REC_W-1:0] rec,
    // verilator lint_on UNUSEDSIGNAL
    output wire             rec_pop,

    input wire ahead_clear,

    output wire          item_valid,
    input  wire          item_ready,
    output wire [AW-1:0] item_addr,
    output wire [   6:0] item_index,
    output wire          item_iter_last
);

  `include "qn_dist_wgrad_rec.vh"

  wire [4:0] r_rows = rec[R_ROWS+:5];
  wire [AW-1:0] r_ebase = rec[R_EBASE+:AW];

  reg busy;
  reg in_iter;
  reg ahead;
  reg [6:0] oy;
  reg [2:0] w;
  reg [4:0] r;
  reg [AW-1:0] orow_addr;
  reg [AW-1:0] addr;

  wire fire = item_valid && item_ready;
  wire iter_last = (r == r_rows - 5'd1);
  wire row_last = (w == cst_ro - 3'd1);
  wire blk_last = row_last && (oy == cst_oh - 7'd1);

  assign item_valid = in_iter;
  assign item_addr = addr;
  assign item_index = {2'd0, r};
  assign item_iter_last = iter_last;
  assign rec_pop = fire && iter_last && blk_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_iter <= 1'b0;
      ahead <= 1'b0;
    end else begin
      if (fire && iter_last) ahead <= 1'b1;
      else if (ahead_clear) ahead <= 1'b0;

      if (!busy && rec_valid) busy <= 1'b1;
      else if (rec_pop) busy <= 1'b0;

      if (busy && !in_iter && !ahead) in_iter <= 1'b1;
      else if (fire && iter_last) in_iter <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!busy && rec_valid) begin
      oy <= 7'd0;
      w <= 3'd0;
      orow_addr <= r_ebase;
    end else if (busy && !in_iter && !ahead) begin
      r <= 5'd0;
      addr <= orow_addr + {{(AW - 3) {1'b0}}, w};
    end else if (fire) begin
      r <= r + 5'd1;
      addr <= addr + cst_ohro;
      if (iter_last) begin
        w <= row_last ? 3'd0 : w + 3'd1;
        if (row_last) begin
          oy <= oy + 7'd1;
          orow_addr <= orow_addr + {{(AW - 3) {1'b0}}, cst_ro};
        end
      end
    end
  end

endmodule
