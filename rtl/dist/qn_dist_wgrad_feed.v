// Input row reads of the weight-gradient sequencer.
// For every output row and input word we read the row of each (ci, ky) group of the pass into the
// feed stream at the group's last kx tap. A group row outside the map gets an empty word instead.
module qn_dist_wgrad_feed #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer REC_W = 8
) (
    clk,
    rst_n,
    cmd_kernel,
    cmd_row_words,
    cmd_height,
    cmd_out_height,
    cmd_channel_step,
    record_valid,
    record,
    record_pop,
    ahead_clear,
    item_valid,
    item_ready,
    item_addr,
    item_index,
    item_read,
    item_iter_last
);

  `include "qn_dist_wgrad_rec.vh"

  localparam integer SLOTS = 4 * N;
  localparam [WG_DIM_W-1:0] SLOT_COUNT = SLOTS[WG_DIM_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire [WG_KERNEL_W-1:0] cmd_kernel;
  input wire [WG_WORD_W-1:0] cmd_row_words;
  input wire [WG_DIM_W-1:0] cmd_height;
  input wire [WG_DIM_W-1:0] cmd_out_height;
  input wire [AW-1:0] cmd_channel_step;

  input wire record_valid;
  // verilator lint_off UNUSEDSIGNAL
  // the record carries the fields of every unit
  input wire [REC_W-1:0] record;
  // verilator lint_on UNUSEDSIGNAL
  output wire record_pop;

  input wire ahead_clear;

  output wire item_valid;
  input wire item_ready;
  output wire [AW-1:0] item_addr;
  output wire [WG_DIM_W-1:0] item_index;
  output wire item_read;
  output wire item_iter_last;

  wire [WG_DIM_W-1:0] record_slots = record[WG_SLOTS+:WG_DIM_W];
  wire [WG_TAP_W-1:0] record_kx_first = record[WG_KX_FIRST+:WG_TAP_W];
  wire [WG_TAP_W-1:0] record_ky_first = record[WG_KY_FIRST+:WG_TAP_W];
  wire [AW-1:0] record_input_row = record[WG_INPUT_ROW+:AW];
  wire signed [WG_IY_W-1:0] record_iy_first = record[WG_IY_FIRST+:WG_IY_W];

  reg busy;
  reg in_iter;
  reg ahead;
  reg [WG_DIM_W-1:0] out_row;
  reg [WG_WORD_W-1:0] word;
  reg [AW-1:0] out_row_addr;
  reg signed [WG_IY_W-1:0] out_row_iy;
  reg [WG_DIM_W-1:0] slot;
  reg [WG_TAP_W-1:0] ky;
  reg [AW-1:0] addr;
  reg signed [WG_IY_W-1:0] iy;

  wire [AW-1:0] row_step = {{(AW - 3) {1'b0}}, cmd_row_words};
  wire [WG_TAP_W-1:0] kernel_last = cmd_kernel[3:0] - 4'd1;
  wire fire = item_valid && item_ready;
  wire iter_last = (slot + 7'd1 >= record_slots);
  wire row_last = (word == cmd_row_words - 3'd1);
  wire block_last = row_last && (out_row == cmd_out_height - 7'd1);

  assign item_valid = in_iter;
  assign item_addr = addr;
  assign item_index = (slot < SLOT_COUNT) ? slot : SLOT_COUNT;
  assign item_read = (iy >= 8'sd0) && (iy < $signed({1'b0, cmd_height}));
  assign item_iter_last = iter_last;
  assign record_pop = fire && iter_last && block_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      in_iter <= 1'b0;
      ahead <= 1'b0;
    end else begin
      if (fire && iter_last) ahead <= 1'b1;
      else if (ahead_clear) ahead <= 1'b0;

      if (!busy && record_valid) busy <= 1'b1;
      else if (record_pop) busy <= 1'b0;

      if (busy && !in_iter && !ahead) in_iter <= 1'b1;
      else if (fire && iter_last) in_iter <= 1'b0;
    end
  end

  // group walk of one iteration
  always @(posedge clk) begin
    if (!busy && record_valid) begin
      out_row <= 7'd0;
      word <= 3'd0;
      out_row_addr <= record_input_row;
      out_row_iy <= record_iy_first;
    end else if (busy && !in_iter && !ahead) begin
      slot <= {3'd0, kernel_last} - {3'd0, record_kx_first};
      ky   <= record_ky_first;
      addr <= out_row_addr + {{(AW - 3) {1'b0}}, word};
      iy   <= out_row_iy;
    end else if (fire) begin
      slot <= slot + {2'd0, cmd_kernel};
      if (ky == kernel_last) begin
        ky   <= 4'd0;
        addr <= addr + cmd_channel_step;
        iy   <= iy - $signed({4'd0, kernel_last});
      end else begin
        ky   <= ky + 4'd1;
        addr <= addr + row_step;
        iy   <= iy + 8'sd1;
      end
      if (iter_last) begin
        word <= row_last ? 3'd0 : word + 3'd1;
        if (row_last) begin
          out_row <= out_row + 7'd1;
          out_row_addr <= out_row_addr + row_step;
          out_row_iy <= out_row_iy + 8'sd1;
        end
      end
    end
  end

endmodule
