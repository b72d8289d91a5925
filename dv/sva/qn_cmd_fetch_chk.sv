// Bound checker for qn_cmd_fetch
module qn_cmd_fetch_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        stop,
    input logic        fetch_on,
    input logic        fetch_withdraw,
    input logic        plan_valid,
    input logic        request_valid,
    input logic [39:8] ring_base,
    input logic [ 4:0] ring_log2,
    input logic [ 5:0] queue_count,
    input logic [ 5:0] reserved,
    input logic [ 5:0] room,
    input logic [ 1:0] push_count,
    input logic        plan_fire,
    input logic [ 4:0] next_size,
    input logic        fetch_valid,
    input logic        fetch_ready,
    input logic        fetch_take,
    input logic [39:0] fetch_addr,
    input logic [ 3:0] fetch_beats,
    input logic        beat_valid,
    input logic        beat_accept,
    input logic        beat_ok,
    input logic [ 1:0] take_count,
    input logic [15:0] tail,
    input logic [15:0] head_masked,
    input logic [15:0] ring_mask,
    input logic        halted,
    input logic [ 2:0] burst_count,
    input logic [15:0] start_q,
    input logic [15:0] next_start,
    input logic [ 4:0] available_q,
    input logic [ 4:0] available_clamped
);

  logic [15:0] unfetched;
  assign unfetched = (head_masked - tail) & ring_mask;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the fetcher resets asynchronously.
  a_room_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(queue_count) + 7'(reserved) <= 7'd32)
  else $error("qn_cmd_fetch: queue and reservations exceed 32 entries");

  a_plan_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_fire |-> next_size != 5'd0 && 6'(next_size) <= room && !halted)
  else $error("qn_cmd_fetch: burst planned without reserved queue room");

  a_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 6'(push_count) <= reserved)
  else $error("qn_cmd_fetch: push into an entry that was not reserved");

  a_beat_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> burst_count != 3'd0 && take_count != 2'd0);

  a_tail_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_accept && beat_ok |-> 16'(take_count) <= unfetched)
  else $error("qn_cmd_fetch: tail passes the head");

  a_plan_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_fire |-> start_q == next_start && available_q <= available_clamped)
  else $error("qn_cmd_fetch: burst planned from stale pointers");

  a_burst_shape :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |->
      fetch_beats >= 4'd1 && fetch_beats <= 4'd8 && fetch_addr[4:0] == 5'd0 &&
      9'(fetch_addr[7:0]) + 9'(fetch_beats) * 9'd32 <= 9'd256)
  else $error("qn_cmd_fetch: burst shape");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && fetch_on && !fetch_ready |=>
      !fetch_on || (fetch_valid && $stable(
      fetch_addr
  ) && $stable(
      fetch_beats
  )));

  a_request_on :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |-> enable && !stop && !halted)
  else $error("qn_cmd_fetch: ring fetch taken with fetching off");

  a_request_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid && !fetch_on |=> !fetch_valid)
  else $error("qn_cmd_fetch: ring fetch still offered after fetching stopped");

  // The tail is reduced at the edge after a RING_LOG2 write, and a plan waits until it is.
  a_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      $stable(ring_log2) |-> (tail >> ring_log2) == 16'd0)
  else $error("qn_cmd_fetch: tail outside the ring");

  a_plan_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_fire |-> (start_q >> ring_log2) == 16'd0)
  else $error("qn_cmd_fetch: burst planned from outside the ring");

  // Firmware moves RING_BASE and RING_LOG2 only while ENABLE is 0. The ring is at least one
  // 256-byte block and a burst never crosses one, so its last beat lies in the ring too.
  a_request_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_take |->
      41'(fetch_addr - {ring_base, 8'd0}) + 41'(fetch_beats) * 41'd32 <= (41'd16 << ring_log2))
  else $error("qn_cmd_fetch: ring fetch outside the ring at the current base and size");

  // a request the DMA drops is the only burst left, so its record comes off the write side
  a_withdraw_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_withdraw |->
      burst_count == 3'd1 && !plan_valid && !request_valid && !plan_fire)
  else $error("qn_cmd_fetch: DMA withdrew a request that is not the only burst");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_fetch qn_cmd_fetch_chk u_chk (.*);
