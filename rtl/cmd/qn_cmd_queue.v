// Command queue in flops, two pushes and one pop a cycle
module qn_cmd_queue (
    clk,
    rst_n,
    flush,
    push_count,
    push_data_first,
    push_data_second,
    pop_valid,
    pop_ready,
    pop_data,
    count
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_cmd.vh"

  localparam integer PTR_W = $clog2(QN_CMDQ_DEPTH);
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [QN_CMDQ_PUSH_W-1:0] PUSH_NONE = 2'd0;
  localparam [QN_CMDQ_PUSH_W-1:0] PUSH_BOTH = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [QN_CMDQ_PUSH_W-1:0] push_count;
  input wire [QN_CMDQ_ENTRY_W-1:0] push_data_first;
  input wire [QN_CMDQ_ENTRY_W-1:0] push_data_second;
  output wire pop_valid;
  input wire pop_ready;
  output wire [QN_CMDQ_ENTRY_W-1:0] pop_data;
  output reg [QN_CMDQ_COUNT_W-1:0] count;

  reg     [QN_CMDQ_ENTRY_W-1:0] storage        [0:QN_CMDQ_DEPTH-1];
  reg     [          PTR_W-1:0] write_ptr;
  reg     [          PTR_W-1:0] read_ptr;

  wire    [          PTR_W-1:0] write_ptr_next;
  wire                          pop_fire;

  integer                       i;

  assign write_ptr_next = write_ptr + PTR_ONE;
  assign pop_valid = (count != {QN_CMDQ_COUNT_W{1'b0}});
  assign pop_data = storage[read_ptr];
  assign pop_fire = pop_valid && pop_ready && !flush;

  // storage
  always @(posedge clk) begin
    for (i = 0; i < QN_CMDQ_DEPTH; i = i + 1) begin
      if (!flush && (push_count != PUSH_NONE) && (write_ptr == i[PTR_W-1:0]))
        storage[i] <= push_data_first;
      else if (!flush && (push_count == PUSH_BOTH) && (write_ptr_next == i[PTR_W-1:0]))
        storage[i] <= push_data_second;
    end
  end

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_W{1'b0}};
      read_ptr  <= {PTR_W{1'b0}};
      count     <= {QN_CMDQ_COUNT_W{1'b0}};
    end else if (flush) begin
      read_ptr <= write_ptr;
      count    <= {QN_CMDQ_COUNT_W{1'b0}};
    end else begin
      write_ptr <= write_ptr + {{(PTR_W - QN_CMDQ_PUSH_W) {1'b0}}, push_count};
      if (pop_fire) read_ptr <= read_ptr + PTR_ONE;
      count <= count + {{(QN_CMDQ_COUNT_W - QN_CMDQ_PUSH_W) {1'b0}}, push_count} -
          {{(QN_CMDQ_COUNT_W - 1) {1'b0}}, pop_fire};
    end
  end

endmodule
