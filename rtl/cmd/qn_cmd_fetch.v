// Ring fetcher and tail pointer
//
// We reserve queue room for a burst before it is requested, so returning beats are never held
// back. Bursts cover whole beats inside one 256-byte block, and halves before the fetch start or
// past the requested count are thrown away. Once a beat is lost (error response, fetching
// disabled or soft reset) every later beat is dropped until nothing is outstanding, and the next
// burst starts again at the tail. When fetching stops (ENABLE cleared, soft reset or fetch error),
// a planned burst, a request the DMA has not taken and a taken request the DMA has not yet put on
// AR are withdrawn, so no ring read leaves with a stale base or start or after a halt. The DMA
// forms fetch_on from ENABLE and our fetch_run as we do, and takes a request only while it is on.
module qn_cmd_fetch (
    clk,
    rst_n,
    enable,
    stop,
    ring_base,
    ring_log2,
    head,
    tail_write,
    tail_write_data,
    tail_load,
    tail_load_data,
    halt_clear,
    tail,
    halted,
    halt_pulse,
    idle,
    fetch_valid,
    fetch_ready,
    fetch_addr,
    fetch_beats,
    fetch_run,
    fetch_withdraw,
    beat_valid,
    beat_data,
    beat_resp,
    beat_last,
    queue_count,
    push_count,
    push_data_first,
    push_data_second
);

  `include "qn_params.vh"
  `include "qn_isa.vh"
  `include "qn_cmd.vh"

  localparam integer INDEX_W = QN_RING_IDX_W;
  localparam integer COUNT_W = QN_CMDQ_COUNT_W;
  localparam integer CMDS_PER_BEAT = QN_AXI_DW / QN_CMD_W;
  localparam integer BEAT_INDEX_LSB = $clog2(CMDS_PER_BEAT);
  localparam integer BEAT_BYTES_LOG2 = $clog2(QN_AXI_DW / 8);
  localparam integer RING_BASE_LSB = 8;
  localparam integer BURST_CMDS_INT = CMDS_PER_BEAT * QN_AXI_MAX_BEATS;
  localparam integer BLOCK_INDEX_W = $clog2(BURST_CMDS_INT);
  localparam integer SIZE_W = $clog2(BURST_CMDS_INT + 1);
  localparam integer BEATS_W = SIZE_W - BEAT_INDEX_LSB;
  localparam integer BURST_SLOTS = 4;
  localparam integer BURST_PTR_W = $clog2(BURST_SLOTS);
  localparam integer RESP_ERROR = 1;
  localparam integer RESP_DECERR = 0;

  localparam [31:0] BURST_CMDS_U = BURST_CMDS_INT;
  localparam [31:0] QUEUE_DEPTH_U = QN_CMDQ_DEPTH;
  localparam [31:0] BURST_SLOTS_U = BURST_SLOTS;
  localparam [SIZE_W-1:0] BURST_CMDS = BURST_CMDS_U[SIZE_W-1:0];
  localparam [SIZE_W-1:0] SIZE_TWO = 2;
  localparam [COUNT_W-1:0] QUEUE_DEPTH = QUEUE_DEPTH_U[COUNT_W-1:0];
  localparam [BURST_PTR_W:0] BURSTS_FULL = BURST_SLOTS_U[BURST_PTR_W:0];
  localparam [BURST_PTR_W-1:0] BURST_PTR_ONE = 1;
  localparam [QN_CMDQ_PUSH_W-1:0] PUSH_NONE = 2'd0;
  localparam [QN_CMDQ_PUSH_W-1:0] PUSH_ONE = 2'd1;
  localparam integer RING_LOG2_W = $clog2(INDEX_W + 1);
  localparam integer RESP_W = 2;

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire stop;
  input wire [QN_AXI_AW-1:RING_BASE_LSB] ring_base;
  input wire [RING_LOG2_W-1:0] ring_log2;
  input wire [QN_RING_IDX_W-1:0] head;
  input wire tail_write;
  input wire [QN_RING_IDX_W-1:0] tail_write_data;
  input wire tail_load;
  input wire [QN_RING_IDX_W-1:0] tail_load_data;
  input wire halt_clear;
  output reg [QN_RING_IDX_W-1:0] tail;
  output reg halted;
  output reg halt_pulse;
  output wire idle;
  output wire fetch_valid;
  input wire fetch_ready;
  output reg [QN_AXI_AW-1:0] fetch_addr;
  output reg [BEATS_W-1:0] fetch_beats;
  output wire fetch_run;
  input wire fetch_withdraw;
  input wire beat_valid;
  input wire [QN_AXI_DW-1:0] beat_data;
  input wire [RESP_W-1:0] beat_resp;
  input wire beat_last;
  input wire [QN_CMDQ_COUNT_W-1:0] queue_count;
  output wire [QN_CMDQ_PUSH_W-1:0] push_count;
  output wire [QN_CMDQ_ENTRY_W-1:0] push_data_first;
  output wire [QN_CMDQ_ENTRY_W-1:0] push_data_second;

  wire [       INDEX_W-1:0] ring_mask;
  reg  [       INDEX_W-1:0] plan_mask;
  reg  [       INDEX_W-1:0] head_masked;

  reg  [       INDEX_W-1:0] fetch_ptr;
  reg  [       COUNT_W-1:0] reserved;
  reg                       dropping;
  reg                       restore_wait;
  reg                       tail_moved;
  wire                      fetch_on;
  wire                      fetch_take;

  reg                       plan_valid;
  reg                       plan_gap;
  reg  [       INDEX_W-1:0] start_q;
  reg  [        SIZE_W-1:0] available_q;
  reg  [        SIZE_W-1:0] boundary_q;
  reg  [       INDEX_W-1:0] plan_start;
  reg  [        SIZE_W-1:0] plan_size;
  reg                       request_valid;
  reg  [        SIZE_W-1:0] request_size;
  reg  [        SIZE_W-1:0] taken_size;
  wire                      withdraw_plan;
  wire                      withdraw_request;
  wire [     BURST_PTR_W:0] withdraw_count;

  reg  [       INDEX_W-1:0] burst_start       [0:BURST_SLOTS-1];
  reg  [        SIZE_W-1:0] burst_size        [0:BURST_SLOTS-1];
  reg  [   BURST_PTR_W-1:0] burst_write_ptr;
  reg  [   BURST_PTR_W-1:0] burst_read_ptr;
  reg  [     BURST_PTR_W:0] burst_count;

  reg                       arrival_first;
  reg  [       INDEX_W-1:0] arrival_index;
  reg  [        SIZE_W-1:0] arrival_remaining;

  wire [       INDEX_W-1:0] next_start;
  wire [       INDEX_W-1:0] available;
  wire [       COUNT_W-1:0] room;
  wire [        SIZE_W-1:0] to_boundary;
  wire [        SIZE_W-1:0] available_clamped;
  wire [        SIZE_W-1:0] room_clamped;
  wire [        SIZE_W-1:0] size_limit;
  wire [        SIZE_W-1:0] next_size;
  wire                      plan_fire;
  wire                      request_load;
  wire [     QN_AXI_AW-1:0] ring_offset;

  wire [       INDEX_W-1:0] beat_index;
  wire [        SIZE_W-1:0] beat_remaining;
  wire                      beat_odd_start;
  wire                      take_low;
  wire                      take_high;
  wire [QN_CMDQ_PUSH_W-1:0] take_count;
  wire                      beat_accept;
  wire                      beat_ok;
  wire [       INDEX_W-1:0] high_index;
  // bit 0 and the top bit are the rounding and carry of halving the command span
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          SIZE_W:0] beat_span;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ring_mask = ~({INDEX_W{1'b1}} << ring_log2);
  assign fetch_run = !stop && !restore_wait && !halted;
  assign fetch_on = enable && fetch_run;
  assign idle = (burst_count == {(BURST_PTR_W + 1) {1'b0}});

  // next burst
  assign next_start = idle ? tail : fetch_ptr;
  assign available = (head_masked - next_start) & plan_mask;
  assign room = QUEUE_DEPTH - queue_count - reserved;
  assign to_boundary = BURST_CMDS - {1'b0, next_start[BLOCK_INDEX_W-1:0]};
  assign available_clamped = (available >= {{(INDEX_W - SIZE_W) {1'b0}}, BURST_CMDS}) ?
      BURST_CMDS : available[SIZE_W-1:0];
  assign room_clamped = (room >= {{(COUNT_W - SIZE_W) {1'b0}}, BURST_CMDS}) ? BURST_CMDS :
      room[SIZE_W-1:0];
  assign size_limit = (available_q < room_clamped) ? available_q : room_clamped;
  assign next_size = (size_limit < boundary_q) ? size_limit : boundary_q;

  // Start, count and block distance are registered from the cycle before, so a plan waits a cycle
  // after a fetch pointer move and two after a ring size change, which guards a RING_LOG2 write
  // with ENABLE set. Room can only have grown since, as arrivals move reserved entries in.
  assign plan_fire = fetch_on && !dropping && !tail_moved && (plan_mask == ring_mask) &&
      !plan_valid && !plan_gap && (burst_count != BURSTS_FULL) &&
      (available_q != {SIZE_W{1'b0}}) && (room != {COUNT_W{1'b0}});
  assign request_load = fetch_on && plan_valid && !request_valid;

  // Withdrawn bursts are the newest records, so they come off the write side. The DMA drops its
  // taken request in the first cycle with fetching off and reports it a cycle later, when the plan
  // and the request are gone and dropping holds off the next plan, so its record is then the only
  // one left.
  assign withdraw_plan = !fetch_on && plan_valid;
  assign withdraw_request = !fetch_on && request_valid;
  assign withdraw_count = {{BURST_PTR_W{1'b0}}, withdraw_plan} +
      {{BURST_PTR_W{1'b0}}, withdraw_request} + {{BURST_PTR_W{1'b0}}, fetch_withdraw};

  // The request goes out as registered, and the DMA takes it only while fetching is on, so it
  // never takes one that is about to be withdrawn. Both sides form fetch_on from the same flops.
  assign fetch_valid = request_valid;
  assign fetch_take = request_valid && fetch_on && fetch_ready;
  assign beat_span = {1'b0, plan_size} + {{SIZE_W{1'b0}}, plan_start[0]} + {{SIZE_W{1'b0}}, 1'b1};
  assign ring_offset = {
    {(QN_AXI_AW - INDEX_W + BEAT_INDEX_LSB - BEAT_BYTES_LOG2) {1'b0}},
    plan_start[INDEX_W-1:BEAT_INDEX_LSB],
    {BEAT_BYTES_LOG2{1'b0}}
  };

  // returning beat
  assign beat_index = arrival_first ? burst_start[burst_read_ptr] : arrival_index;
  assign beat_remaining = arrival_first ? burst_size[burst_read_ptr] : arrival_remaining;
  assign beat_odd_start = arrival_first && burst_start[burst_read_ptr][0];
  assign take_low = !beat_odd_start;
  assign take_high = beat_odd_start ? (beat_remaining != {SIZE_W{1'b0}}) :
      (beat_remaining >= SIZE_TWO);
  assign take_count = {1'b0, take_low} + {1'b0, take_high};
  assign beat_accept = fetch_on && !dropping;
  assign beat_ok = !beat_resp[RESP_ERROR];
  assign high_index = (beat_index + {{(INDEX_W - 1) {1'b0}}, take_low}) & ring_mask;

  assign push_count = !(beat_valid && beat_accept) ? PUSH_NONE : beat_ok ? take_count : PUSH_ONE;
  assign push_data_first = !beat_ok ? {{QN_CMD_W{1'b0}}, beat_index, 1'b1, beat_resp[RESP_DECERR]} :
      take_low ? {beat_data[QN_CMD_W-1:0], beat_index, 2'b00} :
      {beat_data[2*QN_CMD_W-1:QN_CMD_W], high_index, 2'b00};
  assign push_data_second = {beat_data[2*QN_CMD_W-1:QN_CMD_W], high_index, 2'b00};

  // burst records
  always @(posedge clk) begin
    if (plan_fire) begin
      burst_start[burst_write_ptr] <= start_q;
      burst_size[burst_write_ptr]  <= next_size;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_write_ptr <= {BURST_PTR_W{1'b0}};
      burst_read_ptr  <= {BURST_PTR_W{1'b0}};
      burst_count     <= {(BURST_PTR_W + 1) {1'b0}};
    end else begin
      if (plan_fire) burst_write_ptr <= burst_write_ptr + BURST_PTR_ONE;
      else burst_write_ptr <= burst_write_ptr - withdraw_count[BURST_PTR_W-1:0];
      if (beat_valid && beat_last) burst_read_ptr <= burst_read_ptr + BURST_PTR_ONE;
      burst_count <= burst_count + {{BURST_PTR_W{1'b0}}, plan_fire} -
          {{BURST_PTR_W{1'b0}}, beat_valid && beat_last} - withdraw_count;
    end
  end

  // plan, then request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_mask     <= {INDEX_W{1'b0}};
      head_masked   <= {INDEX_W{1'b0}};
      plan_gap      <= 1'b0;
      start_q       <= {INDEX_W{1'b0}};
      available_q   <= {SIZE_W{1'b0}};
      boundary_q    <= {SIZE_W{1'b0}};
      plan_valid    <= 1'b0;
      plan_start    <= {INDEX_W{1'b0}};
      plan_size     <= {SIZE_W{1'b0}};
      fetch_ptr     <= {INDEX_W{1'b0}};
      request_valid <= 1'b0;
      request_size  <= {SIZE_W{1'b0}};
      taken_size    <= {SIZE_W{1'b0}};
      fetch_addr    <= {QN_AXI_AW{1'b0}};
      fetch_beats   <= {BEATS_W{1'b0}};
    end else begin
      plan_mask   <= ring_mask;
      head_masked <= head & ring_mask;
      plan_gap    <= plan_valid;
      start_q     <= next_start;
      available_q <= available_clamped;
      boundary_q  <= to_boundary;

      if (plan_fire) begin
        plan_valid <= 1'b1;
        plan_start <= start_q;
        plan_size  <= next_size;
      end else if (request_load || withdraw_plan) begin
        plan_valid <= 1'b0;
      end

      // a plan never fires in the cycle after another, so the pointer can follow a cycle late
      fetch_ptr <= ring_mask &
          (plan_valid ? plan_start + {{(INDEX_W - SIZE_W) {1'b0}}, plan_size} : fetch_ptr);

      if (request_load) begin
        request_valid <= 1'b1;
        request_size  <= plan_size;
        fetch_addr    <= {ring_base, {RING_BASE_LSB{1'b0}}} + ring_offset;
        fetch_beats   <= beat_span[SIZE_W-1:1];
      end else if (fetch_take || withdraw_request) begin
        request_valid <= 1'b0;
      end
      if (fetch_take) taken_size <= request_size;
    end
  end

  // arrivals, tail and halt
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_first     <= 1'b1;
      arrival_index     <= {INDEX_W{1'b0}};
      arrival_remaining <= {SIZE_W{1'b0}};
      reserved          <= {COUNT_W{1'b0}};
      dropping          <= 1'b0;
      restore_wait      <= 1'b1;
      tail_moved        <= 1'b0;
      halted            <= 1'b0;
      halt_pulse        <= 1'b0;
      tail              <= {INDEX_W{1'b0}};
    end else begin
      halt_pulse <= beat_valid && beat_accept && !beat_ok;

      if (beat_valid) begin
        arrival_first <= beat_last;
        arrival_index     <= (beat_index + {{(INDEX_W - QN_CMDQ_PUSH_W) {1'b0}}, take_count}) &
            ring_mask;
        arrival_remaining <= beat_remaining - {{(SIZE_W - QN_CMDQ_PUSH_W) {1'b0}}, take_count};
      end

      // the burst is reserved as its request is loaded, before it can be issued
      reserved <= reserved +
          (request_load ? {{(COUNT_W - SIZE_W) {1'b0}}, plan_size} : {COUNT_W{1'b0}}) -
          (withdraw_request ? {{(COUNT_W - SIZE_W) {1'b0}}, request_size} : {COUNT_W{1'b0}}) -
          (fetch_withdraw ? {{(COUNT_W - SIZE_W) {1'b0}}, taken_size} : {COUNT_W{1'b0}}) -
          (beat_valid ? {{(COUNT_W - QN_CMDQ_PUSH_W) {1'b0}}, take_count} : {COUNT_W{1'b0}});

      // Bursts still on their way when fetching is disabled are dropped even if their beats
      // arrive after it is enabled again, because firmware may have moved the tail or the ring.
      if ((beat_valid && (!beat_accept || !beat_ok)) || (!fetch_on && !idle)) dropping <= 1'b1;
      else if (idle) dropping <= 1'b0;

      // qn_regs holds ENABLE at 0 through a soft reset, so this only guards a unit reset left with
      // ENABLE set: the plan then waits for the kept tail that qn_regs writes back after it.
      if (tail_write || !enable) restore_wait <= 1'b0;

      // the plan registers still hold the start from before a tail or ring size change
      tail_moved <= tail_write || tail_load;
      if (plan_mask != ring_mask) tail_moved <= 1'b1;

      if (beat_valid && beat_accept && !beat_ok) halted <= 1'b1;
      else if (halt_clear) halted <= 1'b0;

      // A RING_LOG2 write can shrink the ring under the tail, so we reduce it in every cycle.
      // The soft reset loads the index of a queued command, which may come from a larger ring.
      if (tail_load) tail <= tail_load_data & ring_mask;
      else if (tail_write) tail <= tail_write_data & ring_mask;
      else if (beat_valid && beat_accept && beat_ok)
        tail <= (tail + {{(INDEX_W - QN_CMDQ_PUSH_W) {1'b0}}, take_count}) & ring_mask;
      else tail <= tail & ring_mask;
    end
  end

endmodule
