// Error row reads of the weight-gradient sequencer, one word per output channel of the row tile
// for every output row and error word.
module qn_dist_wgrad_err #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer REC_W = 8
) (
    clk,
    rst_n,
    cmd_error_words,
    cmd_out_height,
    cmd_error_plane,
    record_valid,
    record,
    record_pop,
    ahead_clear,
    item_valid,
    item_ready,
    item_addr,
    item_index,
    item_iter_last
);

  `include "qn_dist_wgrad_rec.vh"

  input wire clk;
  input wire rst_n;

  input wire [WG_WORD_W-1:0] cmd_error_words;
  input wire [WG_DIM_W-1:0] cmd_out_height;
  input wire [AW-1:0] cmd_error_plane;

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
  output wire item_iter_last;

  wire [WG_ROWS_W-1:0] record_rows = record[WG_ROWS+:WG_ROWS_W];
  wire [AW-1:0] record_error_base = record[WG_ERROR_BASE+:AW];

  reg busy;
  reg in_iter;
  reg ahead;
  reg [WG_DIM_W-1:0] out_row;
  reg [WG_WORD_W-1:0] word;
  reg [WG_ROWS_W-1:0] row;
  reg [AW-1:0] out_row_addr;
  reg [AW-1:0] addr;

  wire fire = item_valid && item_ready;
  wire iter_last = (row == record_rows - 5'd1);
  wire row_last = (word == cmd_error_words - 3'd1);
  wire block_last = row_last && (out_row == cmd_out_height - 7'd1);

  assign item_valid = in_iter;
  assign item_addr = addr;
  assign item_index = {2'd0, row};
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

  always @(posedge clk) begin
    if (!busy && record_valid) begin
      out_row <= 7'd0;
      word <= 3'd0;
      out_row_addr <= record_error_base;
    end else if (busy && !in_iter && !ahead) begin
      row  <= 5'd0;
      addr <= out_row_addr + {{(AW - 3) {1'b0}}, word};
    end else if (fire) begin
      row  <= row + 5'd1;
      addr <= addr + cmd_error_plane;
      if (iter_last) begin
        word <= row_last ? 3'd0 : word + 3'd1;
        if (row_last) begin
          out_row <= out_row + 7'd1;
          out_row_addr <= out_row_addr + {{(AW - 3) {1'b0}}, cmd_error_words};
        end
      end
    end
  end

endmodule
