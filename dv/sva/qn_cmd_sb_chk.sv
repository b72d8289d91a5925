// Bound checker for qn_cmd_sb
module qn_cmd_sb_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        candidate_valid,
    input logic        candidate_alloc,
    input logic        candidate_retire,
    input logic        candidate_step,
    input logic        candidate_commit,
    input logic [ 3:0] candidate_hull_valid,
    input logic [51:0] candidate_hull_lo,
    input logic [51:0] candidate_hull_hi,
    input logic [ 7:0] entry_valid,
    input logic [ 7:0] entry_barrier,
    input logic [ 1:0] entry_unit          [8],
    input logic [ 3:0] entry_hull_valid    [8],
    input logic [51:0] entry_hull_lo       [8],
    input logic [51:0] entry_hull_hi       [8],
    input logic [ 2:0] alloc_entry,
    input logic        rd_done_q,
    input logic [ 2:0] rd_tag_q,
    input logic        wr_done_q,
    input logic [ 2:0] wr_tag_q,
    input logic        arr_done_q,
    input logic [ 2:0] arr_tag_q,
    input logic        vec_done_q,
    input logic [ 2:0] vec_tag_q,
    input logic        upd_done_q,
    input logic [ 2:0] upd_tag_q
);

  localparam logic [1:0] UNIT_DMA = 2'd0;
  localparam logic [1:0] UNIT_ARR = 2'd1;
  localparam logic [1:0] UNIT_VEC = 2'd2;
  localparam logic [1:0] UNIT_UPD = 2'd3;

  // hulls 0 and 1 are read, 2 and 3 written; a pair conflicts when either side writes
  function automatic logic conflict(logic [3:0] yv, logic [51:0] ylo, logic [51:0] yhi,
                                    logic [3:0] ov, logic [51:0] olo, logic [51:0] ohi);
    for (int a = 0; a < 4; a++)
    for (int b = 0; b < 4; b++)
    if (yv[a] && ov[b] && (a >= 2 || b >= 2) && (ylo[a*13+:13] <= ohi[b*13+:13]) &&
            (olo[b*13+:13] <= yhi[a*13+:13]))
      return 1'b1;
    return 1'b0;
  endfunction

  logic       overlap_any;
  logic [7:0] done_count  [8];
  logic       done_twice;
  logic       done_bad;

  always_comb begin
    overlap_any = 1'b0;
    for (int e = 0; e < 8; e++)
    if (entry_valid[e] && conflict(
            candidate_hull_valid,
            candidate_hull_lo,
            candidate_hull_hi,
            entry_hull_valid[e],
            entry_hull_lo[e],
            entry_hull_hi[e]
        ))
      overlap_any = 1'b1;
  end

  // one completion per entry, from the unit it was sent to
  always_comb begin
    done_twice = 1'b0;
    done_bad   = 1'b0;
    for (int e = 0; e < 8; e++) begin
      done_count[e] = 8'(rd_done_q && rd_tag_q == 3'(e)) + 8'(wr_done_q && wr_tag_q == 3'(e)) +
          8'(arr_done_q && arr_tag_q == 3'(e)) + 8'(vec_done_q && vec_tag_q == 3'(e)) +
          8'(upd_done_q && upd_tag_q == 3'(e));
      if (done_count[e] > 1) done_twice = 1'b1;
    end
    if (rd_done_q && !(entry_valid[rd_tag_q] && entry_unit[rd_tag_q] == UNIT_DMA)) done_bad = 1;
    if (wr_done_q && !(entry_valid[wr_tag_q] && entry_unit[wr_tag_q] == UNIT_DMA)) done_bad = 1;
    if (arr_done_q && !(entry_valid[arr_tag_q] && entry_unit[arr_tag_q] == UNIT_ARR)) done_bad = 1;
    if (vec_done_q && !(entry_valid[vec_tag_q] && entry_unit[vec_tag_q] == UNIT_VEC)) done_bad = 1;
    if (upd_done_q && !(entry_valid[upd_tag_q] && entry_unit[upd_tag_q] == UNIT_UPD)) done_bad = 1;
  end

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the scoreboard resets asynchronously.
  a_no_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) candidate_alloc |-> !overlap_any)
  else $error("qn_cmd_sb: dispatch overlaps an older in-flight command");

  a_barrier_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc && (candidate_step || candidate_commit) |-> entry_valid == 8'd0)
  else $error("qn_cmd_sb: barrier dispatched into a busy scoreboard");

  a_behind_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc |-> !(|(entry_valid & entry_barrier)))
  else $error("qn_cmd_sb: dispatch while a barrier is in flight");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc |-> !entry_valid[alloc_entry]);

  a_alloc_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
      candidate_alloc |-> candidate_retire && candidate_valid);

  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !done_twice)
  else $error("qn_cmd_sb: two completions for one entry");

  a_completion_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !done_bad)
  else $error("qn_cmd_sb: completion for a free entry or from the wrong unit");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_cmd_sb qn_cmd_sb_chk u_chk (.*);
