// Channel reduction of BIAS_GRAD. The 32 partial sums of a finished channel are loaded at once and
// combined in place by one adder, level by level as ((P0 + P1) + (P2 + P3)) + ..., then the bias
// is added. An operation issues when both of its operands have come back from the adder. Results
// are rounded to the output format and collected into the output word lane by lane.
module qn_vec_tree (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          load,
    input  wire [1023:0] load_sums,
    input  wire [  31:0] load_bias,
    input  wire [  12:0] load_addr,
    input  wire [   3:0] load_lane,
    input  wire          load_fp32,
    input  wire          load_emit,
    input  wire          load_last,
    input  wire [   2:0] load_tag,
    output reg           busy,
    output reg           word_valid,
    output reg  [  12:0] word_addr,
    output reg  [ 255:0] word_data,
    output reg           word_fp32,
    output reg           word_last,
    output reg  [   2:0] word_tag
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SUMS = 32;
  localparam integer LEVELS = 5;
  localparam integer ADD_LAT = QN_FADD_LAT;
  localparam [2:0] LEVEL_BIAS = 3'd6;

  reg [31:0] sums[0:SUMS-1];
  reg [SUMS-1:0] ready;
  reg running;
  reg [2:0] level;
  reg [3:0] index;
  reg [31:0] bias;
  reg [12:0] addr;
  reg [3:0] lane;
  reg fp32;
  reg emit;
  reg last;
  reg [2:0] tag;

  // Next operation
  wire [4:0] dst = {1'b0, index} << level;
  wire [4:0] src = dst | (5'd1 << (level - 3'd1));
  wire at_bias = (level == LEVEL_BIAS);
  wire [3:0] level_last = 4'd15 >> (level - 3'd1);
  wire can_issue = running && (at_bias ? ready[0] : (ready[dst] && ready[src]));

  reg op_valid_s0;
  reg op_bias_s0;
  reg [4:0] op_dst_s0;
  reg [31:0] op_a_s0;
  reg [31:0] op_b_s0;

  always @(posedge clk) begin
    op_dst_s0 <= dst;
    op_a_s0   <= at_bias ? bias : sums[dst];
    op_b_s0   <= at_bias ? sums[0] : sums[src];
  end

  // Adder and its return
  wire [31:0] sum_out;
  reg [ADD_LAT-1:0] back_valid;
  reg [ADD_LAT-1:0] back_bias;
  reg [5*ADD_LAT-1:0] back_dst;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (op_a_s0),
      .in_b   (op_b_s0),
      .out_sum(sum_out)
  );

  wire ret_valid = back_valid[ADD_LAT-1];
  wire ret_bias = back_bias[ADD_LAT-1];
  wire [4:0] ret_dst = back_dst[5*ADD_LAT-1-:5];

  integer entry;
  always @(posedge clk) begin
    back_dst <= {back_dst[5*ADD_LAT-6:0], op_dst_s0};
    if (load) begin
      for (entry = 0; entry < SUMS; entry = entry + 1) sums[entry] <= load_sums[entry*32+:32];
    end else if (ret_valid && !ret_bias) begin
      sums[ret_dst] <= sum_out;
    end
  end

  // Sequencing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      running <= 1'b0;
      ready <= {SUMS{1'b0}};
      level <= 3'd1;
      index <= 4'd0;
      op_valid_s0 <= 1'b0;
      op_bias_s0 <= 1'b0;
      back_valid <= {ADD_LAT{1'b0}};
      back_bias <= {ADD_LAT{1'b0}};
    end else begin
      op_valid_s0 <= can_issue;
      op_bias_s0  <= can_issue && at_bias;
      back_valid  <= {back_valid[ADD_LAT-2:0], op_valid_s0};
      back_bias   <= {back_bias[ADD_LAT-2:0], op_bias_s0};
      if (load) begin
        busy <= 1'b1;
        running <= 1'b1;
        ready <= {SUMS{1'b1}};
        level <= 3'd1;
        index <= 4'd0;
      end else begin
        if (can_issue) begin
          ready[dst] <= 1'b0;
          if (at_bias) begin
            running <= 1'b0;
          end else if (index == level_last) begin
            index <= 4'd0;
            level <= (level == LEVELS[2:0]) ? LEVEL_BIAS : level + 3'd1;
          end else begin
            index <= index + 4'd1;
          end
        end
        if (ret_valid && !ret_bias) ready[ret_dst] <= 1'b1;
        if (ret_valid && ret_bias) busy <= 1'b0;
      end
    end
  end

  // Output word
  wire [15:0] result_bf16;

  qn_f32_to_bf16 u_round (
      .in_value (sum_out),
      .out_value(result_bf16)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid <= 1'b0;
      word_data  <= 256'd0;
    end else begin
      word_valid <= ret_valid && ret_bias && emit;
      if (word_valid) word_data <= 256'd0;
      if (ret_valid && ret_bias) begin
        if (fp32) word_data[lane[2:0]*32+:32] <= sum_out;
        else word_data[lane*16+:16] <= result_bf16;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      bias <= load_bias;
      addr <= load_addr;
      lane <= load_lane;
      fp32 <= load_fp32;
      emit <= load_emit;
      last <= load_last;
      tag  <= load_tag;
    end
    word_addr <= addr;
    word_fp32 <= fp32;
    word_last <= last;
    word_tag  <= tag;
  end

endmodule
