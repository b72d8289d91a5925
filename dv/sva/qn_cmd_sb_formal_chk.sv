// Simulation copy of the scoreboard ordering proof
module qn_cmd_sb_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        decode_take,
    input logic        decode_step,
    input logic        decode_commit,
    input logic [ 3:0] decode_hull_valid,
    input logic [51:0] decode_hull_lo,
    input logic [51:0] decode_hull_hi,
    input logic        candidate_valid,
    input logic        candidate_retire,
    input logic        candidate_alloc,
    input logic [ 2:0] alloc_tag,
    input logic [ 7:0] entry_valid,
    input logic        dma_cmd_rd_done,
    input logic [ 2:0] dma_cmd_rd_tag,
    input logic        dma_cmd_wr_done,
    input logic [ 2:0] dma_cmd_wr_tag,
    input logic        wb_cmd_arr_done,
    input logic [ 2:0] wb_cmd_arr_tag,
    input logic        wb_cmd_vec_done,
    input logic [ 2:0] wb_cmd_vec_tag,
    input logic        upd_cmd_done,
    input logic [ 2:0] upd_cmd_tag
);

  localparam int ENTRIES = 8;
  localparam int AW = 13;

  // hulls 0 and 1 are read, 2 and 3 written
  function automatic logic hulls_conflict(logic [3:0] yv, logic [51:0] ylo, logic [51:0] yhi,
                                          logic [3:0] ov, logic [51:0] olo, logic [51:0] ohi);
    for (int y = 0; y < 4; y++)
      for (int o = 0; o < 4; o++)
        if (yv[y] && ov[o] && (y >= 2 || o >= 2) && !(yhi[y*AW+:AW] < olo[o*AW+:AW]) &&
            !(ohi[o*AW+:AW] < ylo[y*AW+:AW]))
          return 1'b1;
    return 1'b0;
  endfunction

  // shadow of the candidate
  logic        shadow_valid;
  logic [ 5:0] shadow_seq;
  logic [ 5:0] take_seq;
  logic [ 5:0] next_retire;
  logic        shadow_barrier;
  logic [ 3:0] shadow_hull_valid;
  logic [51:0] shadow_hull_lo;
  logic [51:0] shadow_hull_hi;

  // commands dispatched and not yet completed
  logic [ 7:0] live;
  logic [ 7:0] held;
  logic [ 7:0] live_barrier;
  logic [ 3:0] live_hull_valid[ENTRIES];
  logic [51:0] live_hull_lo   [ENTRIES];
  logic [51:0] live_hull_hi   [ENTRIES];
  logic [ 7:0] done_mask;
  logic        overlap_live;

  always_comb begin
    done_mask = 8'd0;
    if (dma_cmd_rd_done) done_mask[dma_cmd_rd_tag] = 1'b1;
    if (dma_cmd_wr_done) done_mask[dma_cmd_wr_tag] = 1'b1;
    if (wb_cmd_arr_done) done_mask[wb_cmd_arr_tag] = 1'b1;
    if (wb_cmd_vec_done) done_mask[wb_cmd_vec_tag] = 1'b1;
    if (upd_cmd_done) done_mask[upd_cmd_tag] = 1'b1;
    overlap_live = 1'b0;
    for (int e = 0; e < ENTRIES; e++)
      if (live[e] && hulls_conflict(shadow_hull_valid, shadow_hull_lo, shadow_hull_hi,
                                    live_hull_valid[e], live_hull_lo[e], live_hull_hi[e]))
        overlap_live = 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the scoreboard resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
      take_seq     <= 6'd0;
      next_retire  <= 6'd0;
      live         <= 8'd0;
      held         <= 8'd0;
      live_barrier <= 8'd0;
    end else begin
      if ((flush && shadow_valid) || candidate_retire) next_retire <= shadow_seq + 6'd1;
      if (flush) shadow_valid <= 1'b0;
      else if (decode_take) shadow_valid <= 1'b1;
      else if (candidate_retire) shadow_valid <= 1'b0;
      if (decode_take) take_seq <= take_seq + 6'd1;

      live <= (live & ~done_mask) | (candidate_alloc ? 8'(1) << alloc_tag : 8'd0);
      held <= live | (candidate_alloc ? 8'(1) << alloc_tag : 8'd0);
      if (candidate_alloc) live_barrier[alloc_tag] <= shadow_barrier;
    end
    if (decode_take) begin
      shadow_seq        <= take_seq;
      shadow_barrier    <= decode_step || decode_commit;
      shadow_hull_valid <= decode_hull_valid;
      shadow_hull_lo    <= decode_hull_lo;
      shadow_hull_hi    <= decode_hull_hi;
    end
    if (candidate_alloc) begin
      live_hull_valid[alloc_tag] <= shadow_hull_valid;
      live_hull_lo[alloc_tag]    <= shadow_hull_lo;
      live_hull_hi[alloc_tag]    <= shadow_hull_hi;
    end
  end

  // program order, each command once
  a_take_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_take && shadow_valid |-> candidate_retire);

  a_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_retire |-> shadow_valid && candidate_valid && shadow_seq == next_retire)
  else $error("qn_cmd_sb: candidate retired out of program order");

  // hazards, barriers and free tags
  a_no_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_alloc |-> !overlap_live)
  else $error("qn_cmd_sb: dispatch overlaps an unfinished older command");

  a_no_pass_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc |-> !(|(live & live_barrier)));

  a_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_alloc |-> !held[alloc_tag]);

  a_barrier_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc && shadow_barrier |-> held == 8'd0);

  // an entry lives from dispatch until the cycle after its completion
  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid == held)
  else $error("qn_cmd_sb: entry valid bits differ from dispatches and completions");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_sb qn_cmd_sb_formal_chk u_formal_chk (.*);
