// Bound checker for qn_fifo_rf
module qn_fifo_rf_chk #(
    parameter integer WIDTH = 64,
    parameter integer DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic             push_fire;
  logic             pop_fire;
  int               fill;

  // reference queue and the word of the last pop
  logic [WIDTH-1:0] ref_data  [DEPTH];
  int               ref_head;
  int               ref_tail;
  int               ref_fill;
  logic [WIDTH-1:0] ref_out;
  logic             popped;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;
  assign fill      = int'(count);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the FIFO resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_head <= 0;
      ref_tail <= 0;
      ref_fill <= 0;
      popped   <= 1'b0;
    end else begin
      if (push_fire) begin
        ref_data[ref_tail] <= push_data;
        ref_tail <= (ref_tail + 1) % DEPTH;
      end
      if (pop_fire) begin
        ref_out  <= ref_data[ref_head];
        ref_head <= (ref_head + 1) % DEPTH;
        popped   <= 1'b1;
      end
      ref_fill <= ref_fill + int'(push_fire) - int'(pop_fire);
    end
  end

  // bounds
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> fill < DEPTH)
  else $error("qn_fifo_rf: push accepted while full");

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_fire |-> fill > 0)
  else $error("qn_fifo_rf: pop accepted while empty");

  // flags and count
  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (fill != DEPTH));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (fill != 0));

  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) fill == ref_fill);

  // data order, and the popped word holds until the next pop
  a_out_data :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> out_data == ref_out)
  else $error("qn_fifo_rf: popped word differs from reference");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_fifo_rf qn_fifo_rf_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chk (.*);
