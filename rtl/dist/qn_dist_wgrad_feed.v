// Input row reads of the weight-gradient sequencer.
// For every output row and input word we read the row of each (ci, ky) group of the pass into the
// feed stream at the group's last kx tap. A group row outside the map gets an empty word instead.
module qn_dist_wgrad_feed #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer REC_W = 8
) (
    input wire clk,
    input wire rst_n,

    input wire [   4:0] cst_k,
    input wire [   2:0] cst_r,
    input wire [   6:0] cst_h,
    input wire [   6:0] cst_oh,
    input wire [AW-1:0] cst_wrap,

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
    output wire          item_read,
    output wire          item_iter_last
);

  `include "qn_dist_wgrad_rec.vh"

  localparam integer SLOTS = 4 * N;
  localparam [6:0] SLOT_CNT = SLOTS[6:0];

  wire [6:0] r_slots = rec[R_SLOTS+:7];
  wire [3:0] r_kx0 = rec[R_KX0+:4];
  wire [3:0] r_ky0 = rec[R_KY0+:4];
  wire [AW-1:0] r_arow = rec[R_AROW+:AW];
  wire signed [7:0] r_iy0 = rec[R_IY0+:8];

  reg busy;
  reg in_iter;
  reg ahead;
  reg [6:0] oy;
  reg [2:0] w;
  reg [AW-1:0] orow_addr;
  reg signed [7:0] orow_iy;
  reg [6:0] j;
  reg [3:0] ky;
  reg [AW-1:0] addr;
  reg signed [7:0] iy;

  wire [AW-1:0] r_ext = {{(AW - 3) {1'b0}}, cst_r};
  wire [3:0] k_last = cst_k[3:0] - 4'd1;
  wire fire = item_valid && item_ready;
  wire iter_last = (j + 7'd1 >= r_slots);
  wire row_last = (w == cst_r - 3'd1);
  wire blk_last = row_last && (oy == cst_oh - 7'd1);

  assign item_valid = in_iter;
  assign item_addr = addr;
  assign item_index = (j < SLOT_CNT) ? j : SLOT_CNT;
  assign item_read = (iy >= 8'sd0) && (iy < $signed({1'b0, cst_h}));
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

  // group walk of one iteration
  always @(posedge clk) begin
    if (!busy && rec_valid) begin
      oy <= 7'd0;
      w <= 3'd0;
      orow_addr <= r_arow;
      orow_iy <= r_iy0;
    end else if (busy && !in_iter && !ahead) begin
      j <= {3'd0, k_last} - {3'd0, r_kx0};
      ky <= r_ky0;
      addr <= orow_addr + {{(AW - 3) {1'b0}}, w};
      iy <= orow_iy;
    end else if (fire) begin
      j <= j + {2'd0, cst_k};
      if (ky == k_last) begin
        ky <= 4'd0;
        addr <= addr + cst_wrap;
        iy <= iy - $signed({4'd0, k_last});
      end else begin
        ky <= ky + 4'd1;
        addr <= addr + r_ext;
        iy <= iy + 8'sd1;
      end
      if (iter_last) begin
        w <= row_last ? 3'd0 : w + 3'd1;
        if (row_last) begin
          oy <= oy + 7'd1;
          orow_addr <= orow_addr + r_ext;
          orow_iy <= orow_iy + 8'sd1;
        end
      end
    end
  end

endmodule
