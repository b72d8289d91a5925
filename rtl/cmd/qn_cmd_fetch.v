// Ring fetcher and tail pointer
//
// We reserve queue room for a burst before it is requested, so returning beats are never held
// back. Bursts cover whole beats inside one 256-byte block, and halves before the fetch start or
// past the requested count are thrown away. Once a beat is lost (error response, fetching
// disabled or soft reset) every later beat is dropped until nothing is outstanding, and the next
// burst starts again at the tail.
module qn_cmd_fetch (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         enable,
    input  wire         stop,
    input  wire [ 39:8] ring_base,
    input  wire [  4:0] ring_log2,
    input  wire [ 15:0] head,
    input  wire         tail_write,
    input  wire [ 15:0] tail_write_data,
    input  wire         tail_load,
    input  wire [ 15:0] tail_load_data,
    input  wire         halt_clear,
    output reg  [ 15:0] tail,
    output reg          halted,
    output reg          halt_pulse,
    output wire         idle,
    output wire         ring_pending,
    output reg          fetch_valid,
    input  wire         fetch_ready,
    output reg  [ 39:0] fetch_addr,
    output reg  [  3:0] fetch_beats,
    input  wire         beat_valid,
    input  wire [255:0] beat_data,
    input  wire [  1:0] beat_resp,
    input  wire         beat_last,
    input  wire [  5:0] queue_count,
    output wire [  1:0] push_count,
    output wire [145:0] push_data_first,
    output wire [145:0] push_data_second
);

  `include "qn_params.vh"

  localparam integer IDX_W = QN_RING_IDX_W;
  localparam integer SIZE_W = 5;
  localparam integer DESC_DEPTH = 4;
  localparam integer DESC_PTR_W = 2;
  localparam [31:0] BURST_CMDS_U = 2 * QN_AXI_MAX_BEATS;
  localparam [31:0] QUEUE_DEPTH_U = QN_CMDQ_DEPTH;
  localparam [31:0] DESC_DEPTH_U = DESC_DEPTH;
  localparam [SIZE_W-1:0] BURST_CMDS = BURST_CMDS_U[SIZE_W-1:0];
  localparam [5:0] QUEUE_DEPTH = QUEUE_DEPTH_U[5:0];
  localparam [DESC_PTR_W:0] DESC_FULL = DESC_DEPTH_U[DESC_PTR_W:0];
  localparam [DESC_PTR_W-1:0] DESC_PTR_ONE = 1;
  localparam integer HALF_W = QN_CMD_W;

  wire [     IDX_W-1:0] ring_mask;
  reg  [     IDX_W-1:0] plan_mask;
  reg  [     IDX_W-1:0] head_masked;

  reg  [     IDX_W-1:0] fetch_ptr;
  reg  [           5:0] reserved;
  reg                   dropping;

  reg                   plan_valid;
  reg                   plan_gap;
  reg  [     IDX_W-1:0] start_q;
  reg  [    SIZE_W-1:0] avail_q;
  reg  [    SIZE_W-1:0] boundary_q;
  reg  [     IDX_W-1:0] plan_start;
  reg  [    SIZE_W-1:0] plan_size;

  reg  [     IDX_W-1:0] desc_start     [0:DESC_DEPTH-1];
  reg  [    SIZE_W-1:0] desc_size      [0:DESC_DEPTH-1];
  reg  [DESC_PTR_W-1:0] desc_write_ptr;
  reg  [DESC_PTR_W-1:0] desc_read_ptr;
  reg  [  DESC_PTR_W:0] desc_count;

  reg                   arrive_first;
  reg  [     IDX_W-1:0] arrive_index;
  reg  [    SIZE_W-1:0] arrive_remain;

  wire [     IDX_W-1:0] next_start;
  wire [     IDX_W-1:0] avail;
  wire [           5:0] room;
  wire [    SIZE_W-1:0] to_boundary;
  wire [    SIZE_W-1:0] avail_clamped;
  wire [    SIZE_W-1:0] room_clamped;
  wire [    SIZE_W-1:0] size_first;
  wire [    SIZE_W-1:0] next_size;
  wire                  plan_fire;
  wire                  request_load;

  wire [     IDX_W-1:0] beat_index;
  wire [    SIZE_W-1:0] beat_remain;
  wire                  beat_odd_start;
  wire                  want_low;
  wire                  want_high;
  wire [           1:0] want;
  wire                  beat_accept;
  wire                  beat_ok;
  wire [     IDX_W-1:0] high_index;
  // bit 0 and the top bit are the rounding and carry of halving the command span
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      SIZE_W:0] beat_span;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring_mask = ~({IDX_W{1'b1}} << ring_log2);
  assign idle = (desc_count == {(DESC_PTR_W + 1) {1'b0}});
  assign ring_pending = (head_masked != tail);

  // next burst
  assign next_start = idle ? tail : fetch_ptr;
  assign avail = (head_masked - next_start) & plan_mask;
  assign room = QUEUE_DEPTH - queue_count - reserved;
  assign to_boundary = BURST_CMDS - {1'b0, next_start[3:0]};
  assign avail_clamped = (avail >= {{(IDX_W - SIZE_W) {1'b0}}, BURST_CMDS}) ? BURST_CMDS :
      avail[SIZE_W-1:0];
  assign room_clamped = (room >= {1'b0, BURST_CMDS}) ? BURST_CMDS : room[SIZE_W-1:0];
  assign size_first = (avail_q < room_clamped) ? avail_q : room_clamped;
  assign next_size = (size_first < boundary_q) ? size_first : boundary_q;

  // Start, commands available and distance to the block end are registered from the cycle
  // before, so a plan waits one more cycle after the last one has updated the fetch pointer.
  // Room can only have grown since, because arrivals move reserved entries into the queue.
  assign plan_fire = enable && !stop && !halted && !dropping && !plan_valid && !plan_gap &&
      (desc_count != DESC_FULL) && (avail_q != {SIZE_W{1'b0}}) && (room != 6'd0);
  assign request_load = plan_valid && !fetch_valid;
  assign beat_span = {1'b0, plan_size} + {{SIZE_W{1'b0}}, plan_start[0]} + {{SIZE_W{1'b0}}, 1'b1};

  // returning beat
  assign beat_index = arrive_first ? desc_start[desc_read_ptr] : arrive_index;
  assign beat_remain = arrive_first ? desc_size[desc_read_ptr] : arrive_remain;
  assign beat_odd_start = arrive_first && desc_start[desc_read_ptr][0];
  assign want_low = !beat_odd_start;
  assign want_high = beat_odd_start ? (beat_remain != {SIZE_W{1'b0}}) :
      (beat_remain >= {{(SIZE_W - 2) {1'b0}}, 2'd2});
  assign want = {1'b0, want_low} + {1'b0, want_high};
  assign beat_accept = enable && !stop && !dropping && !halted;
  assign beat_ok = !beat_resp[1];
  assign high_index = (beat_index + {{(IDX_W - 1) {1'b0}}, want_low}) & ring_mask;

  assign push_count = !(beat_valid && beat_accept) ? 2'd0 : beat_ok ? want : 2'd1;
  assign push_data_first = !beat_ok ? {{HALF_W{1'b0}}, beat_index, 1'b1, beat_resp[0]} :
      want_low ? {beat_data[HALF_W-1:0], beat_index, 2'b00} :
      {beat_data[2*HALF_W-1:HALF_W], high_index, 2'b00};
  assign push_data_second = {beat_data[2*HALF_W-1:HALF_W], high_index, 2'b00};

  // burst descriptors
  always @(posedge clk) begin
    if (plan_fire) begin
      desc_start[desc_write_ptr] <= start_q;
      desc_size[desc_write_ptr]  <= next_size;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_write_ptr <= {DESC_PTR_W{1'b0}};
      desc_read_ptr  <= {DESC_PTR_W{1'b0}};
      desc_count     <= {(DESC_PTR_W + 1) {1'b0}};
    end else begin
      if (plan_fire) desc_write_ptr <= desc_write_ptr + DESC_PTR_ONE;
      if (beat_valid && beat_last) desc_read_ptr <= desc_read_ptr + DESC_PTR_ONE;
      desc_count <= desc_count + {{DESC_PTR_W{1'b0}}, plan_fire} -
          {{DESC_PTR_W{1'b0}}, beat_valid && beat_last};
    end
  end

  // plan, then request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_mask   <= {IDX_W{1'b0}};
      head_masked <= {IDX_W{1'b0}};
      plan_gap    <= 1'b0;
      start_q     <= {IDX_W{1'b0}};
      avail_q     <= {SIZE_W{1'b0}};
      boundary_q  <= {SIZE_W{1'b0}};
      plan_valid  <= 1'b0;
      plan_start  <= {IDX_W{1'b0}};
      plan_size   <= {SIZE_W{1'b0}};
      fetch_ptr   <= {IDX_W{1'b0}};
      fetch_valid <= 1'b0;
      fetch_addr  <= {QN_AXI_AW{1'b0}};
      fetch_beats <= 4'd0;
    end else begin
      plan_mask   <= ring_mask;
      head_masked <= head & ring_mask;
      plan_gap    <= plan_valid;
      start_q     <= next_start;
      avail_q     <= avail_clamped;
      boundary_q  <= to_boundary;

      if (plan_fire) begin
        plan_valid <= 1'b1;
        plan_start <= start_q;
        plan_size  <= next_size;
      end else if (request_load) begin
        plan_valid <= 1'b0;
      end

      // a plan never fires in the cycle after another, so the pointer can follow a cycle late
      if (plan_valid)
        fetch_ptr <= (plan_start + {{(IDX_W - SIZE_W) {1'b0}}, plan_size}) & ring_mask;

      if (request_load) begin
        fetch_valid <= 1'b1;
        fetch_addr  <= {ring_base, 8'd0} + {19'd0, plan_start[IDX_W-1:1], 5'd0};
        fetch_beats <= beat_span[SIZE_W-1:1];
      end else if (fetch_valid && fetch_ready) begin
        fetch_valid <= 1'b0;
      end
    end
  end

  // arrivals, tail and halt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_first  <= 1'b1;
      arrive_index  <= {IDX_W{1'b0}};
      arrive_remain <= {SIZE_W{1'b0}};
      reserved      <= 6'd0;
      dropping      <= 1'b0;
      halted        <= 1'b0;
      halt_pulse    <= 1'b0;
      tail          <= {IDX_W{1'b0}};
    end else begin
      halt_pulse <= beat_valid && beat_accept && !beat_ok;

      if (beat_valid) begin
        arrive_first  <= beat_last;
        arrive_index  <= (beat_index + {{(IDX_W - 2) {1'b0}}, want}) & ring_mask;
        arrive_remain <= beat_remain - {{(SIZE_W - 2) {1'b0}}, want};
      end

      // the burst is reserved as its request is loaded, before it can be issued
      reserved <= reserved + (request_load ? {1'b0, plan_size} : 6'd0) -
          (beat_valid ? {4'd0, want} : 6'd0);

      if (beat_valid && (!beat_accept || !beat_ok)) dropping <= 1'b1;
      else if (idle) dropping <= 1'b0;

      if (beat_valid && beat_accept && !beat_ok) halted <= 1'b1;
      else if (halt_clear) halted <= 1'b0;

      if (tail_load) tail <= tail_load_data;
      else if (tail_write) tail <= tail_write_data & ring_mask;
      else if (beat_valid && beat_accept && beat_ok)
        tail <= (tail + {{(IDX_W - 2) {1'b0}}, want}) & ring_mask;
    end
  end

endmodule
