// One processing element: a BF16 multiplier feeding an FP32 adder whose four pipeline stages
// hold the four phase accumulators. In mode A the adder adds the product to the accumulator of
// the slot's phase, and in mode B the same adder serves as a node of the column adder tree. Each
// value in the adder carries an empty tag, and an empty operand enters the adder as -0, which is
// the exact identity of IEEE addition, so an idle slot passes its accumulator unchanged.
module qn_pe (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [15:0] row_data_l1,
    input  wire        row_act_l1,
    input  wire [15:0] col_data_l1,
    input  wire        col_act_l1,
    input  wire        valid_l1,
    input  wire        mode_l1,
    input  wire        stat_load_l1,
    input  wire        tree_l1,
    input  wire        swap_l1,
    input  wire [ 1:0] phase_l1,
    input  wire        restart_l1,
    input  wire        shift_l1,
    input  wire [31:0] left_value,
    input  wire        left_empty,
    input  wire [31:0] right_value,
    input  wire        right_empty,
    output wire [31:0] product,
    output wire        product_empty,
    output wire [31:0] sum,
    output wire        sum_empty,
    input  wire [31:0] chain_in_value,
    input  wire        chain_in_full,
    output wire [31:0] chain_out_value,
    output wire        chain_out_full
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PHASE_W = 2;
  // Empty operands enter the adder as -0. Note that a non-canonical NaN preload passing an idle
  // slot therefore leaves as the canonical NaN.
  localparam [31:0] NEG_ZERO = 32'h8000_0000;

  // Fan-out level two
  reg [15:0] row_l2;
  reg [15:0] operand_l2;
  reg [15:0] stationary;
  reg act_l2;
  reg tree_l2;
  reg swap_l2;
  reg [PHASE_W-1:0] phase_l2;
  reg restart_l2;
  reg shift_l2;

  always @(posedge clk) begin
    row_l2 <= row_data_l1;
    operand_l2 <= mode_l1 ? stationary : col_data_l1;
    if (stat_load_l1) stationary <= col_data_l1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_l2 <= 1'b0;
      tree_l2 <= 1'b0;
      swap_l2 <= 1'b0;
      phase_l2 <= {PHASE_W{1'b0}};
      restart_l2 <= 1'b0;
      shift_l2 <= 1'b0;
    end else begin
      act_l2 <= valid_l1 & row_act_l1 & col_act_l1;
      tree_l2 <= tree_l1;
      swap_l2 <= swap_l1;
      phase_l2 <= phase_l1;
      restart_l2 <= restart_l1;
      shift_l2 <= shift_l1;
    end
  end

  // Multiplier
  reg [QN_BMUL_LAT-1:0] act_pipe;

  qn_bf16_mul u_mul (
      .clk        (clk),
      .en         (1'b1),
      .in_a       (row_l2),
      .in_b       (operand_l2),
      .out_product(product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) act_pipe <= {QN_BMUL_LAT{1'b0}};
    else act_pipe <= {act_pipe[QN_BMUL_LAT-2:0], act_l2};
  end

  assign product_empty = !act_pipe[QN_BMUL_LAT-1];

  // Shadow bank
  reg [31:0] shadow_value[0:QN_PHASES-1];
  reg [QN_PHASES-1:0] shadow_full;

  // Adder operands
  wire [31:0] acc_value = swap_l2 ? shadow_value[phase_l2] : sum;
  // A restart empties the final row accumulator in either mode, so the first mode A slot can
  // follow the last mode B root into the final adder without waiting for its result.
  wire acc_empty = swap_l2 ? !shadow_full[phase_l2] : (sum_empty | restart_l2);
  wire [31:0] x_value = tree_l2 ? left_value : product;
  wire x_empty = tree_l2 ? left_empty : product_empty;
  wire [31:0] y_value = tree_l2 ? right_value : acc_value;
  wire y_empty = tree_l2 ? (right_empty | restart_l2) : acc_empty;

  // Adder and its empty tags
  reg [QN_FADD_LAT-1:0] tag_pipe;

  qn_fp_add u_add (
      .clk    (clk),
      .en     (1'b1),
      .in_a   (x_empty ? NEG_ZERO : x_value),
      .in_b   (y_empty ? NEG_ZERO : y_value),
      .out_sum(sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_pipe <= {QN_FADD_LAT{1'b1}};
    else tag_pipe <= {tag_pipe[QN_FADD_LAT-2:0], x_empty & y_empty};
  end

  assign sum_empty = tag_pipe[QN_FADD_LAT-1];

  // Swap and chain shift
  integer i;

  always @(posedge clk) begin
    if (swap_l2) begin
      shadow_value[phase_l2] <= sum;
    end else if (shift_l2) begin
      shadow_value[0] <= chain_in_value;
      for (i = 1; i < QN_PHASES; i = i + 1) shadow_value[i] <= shadow_value[i-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_full <= {QN_PHASES{1'b0}};
    end else if (swap_l2) begin
      shadow_full[phase_l2] <= !sum_empty;
    end else if (shift_l2) begin
      shadow_full <= {shadow_full[QN_PHASES-2:0], chain_in_full};
    end
  end

  assign chain_out_value = shadow_value[QN_PHASES-1];
  assign chain_out_full  = shadow_full[QN_PHASES-1];

endmodule
