// Pointers and word count of qn_fifo and qn_fifo_rf
module qn_fifo_ptr #(
    parameter integer DEPTH = 4
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         push_valid,
    output wire                                         push_ready,
    output wire                                         push_fire,
    input  wire                                         pop_ready,
    output wire                                         pop_valid,
    output wire                                         pop_fire,
    output reg  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] wr_ptr,
    output reg  [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] rd_ptr,
    output reg  [                  $clog2(DEPTH+1)-1:0] count
);

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_M1 = DEPTH - 1;
  localparam [31:0] DEPTH_U = DEPTH;
  localparam [PTR_W-1:0] PTR_LAST = DEPTH_M1[PTR_W-1:0];
  localparam [CNT_W-1:0] CNT_FULL = DEPTH_U[CNT_W-1:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;

  assign push_ready = (count != CNT_FULL);
  assign pop_valid  = (count != {CNT_W{1'b0}});

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;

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
