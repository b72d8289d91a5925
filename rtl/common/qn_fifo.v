// Show-ahead FIFO in flops
module qn_fifo #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] pop_data,
    output reg  [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_M1 = DEPTH - 1;
  localparam [31:0] DEPTH_U = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_M1[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_U[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;

  reg  [WIDTH-1:0] storage   [0:DEPTH-1];
  reg  [PTR_W-1:0] wr_ptr;
  reg  [PTR_W-1:0] rd_ptr;

  wire             push_fire;
  wire             pop_fire;

  assign push_ready = (count != CNT_FULL);
  assign pop_valid  = (count != {CNT_W{1'b0}});
  assign pop_data   = storage[rd_ptr];

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

  // storage
  always @(posedge clk) begin
    if (push_fire) storage[wr_ptr] <= push_data;
  end

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {PTR_W{1'b0}};
      rd_ptr <= {PTR_W{1'b0}};
      count  <= {CNT_W{1'b0}};
    end else begin
      if (push_fire) wr_ptr <= (wr_ptr == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr + 1'b1;
      if (pop_fire) rd_ptr <= (rd_ptr == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr + 1'b1;
      if (push_fire && !pop_fire) count <= count + CNT_ONE;
      else if (pop_fire && !push_fire) count <= count - CNT_ONE;
    end
  end

endmodule
