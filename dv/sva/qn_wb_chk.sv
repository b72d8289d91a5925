// Bound checker for qn_wb
module qn_wb_chk #(
    parameter integer N = 16
) (
    input logic             clk,
    input logic             rst_n,
    input logic             dist_wb_desc_valid,
    input logic             wb_dist_desc_ready,
    input logic             dist_wb_desc_transpose,
    input logic [      1:0] dist_wb_desc_lane_tile,
    input logic             dist_wb_desc_complete,
    input logic             vec_wb_valid,
    input logic             wb_vec_ready,
    input logic [     12:0] vec_wb_addr,
    input logic             upd_wb_valid,
    input logic             wb_upd_ready,
    input logic [     12:0] upd_wb_addr,
    input logic [      2:0] wb_spad_wr_req,
    input logic [ 3*13-1:0] wb_spad_wr_addr,
    input logic [3*256-1:0] wb_spad_wr_data,
    input logic [      2:0] spad_wb_wr_gnt,
    input logic [      5:0] token_tag,
    input logic             token_pop,
    input logic             arr_wb_b_valid,
    input logic             dist_wb_b_valid,
    input logic             dist_wb_b_head,
    input logic             wb_dist_b_credit,
    input logic             wb_dist_b_word_credit,
    input logic [      1:0] b_push,
    input logic             b_fence,
    input logic [      1:0] a_push,
    input logic [      3:0] a_fences_owed
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the writeback resets asynchronously.

  // a later tile only continues an open word in the same orientation, and a full-width array has
  // no tiles
  logic desc_take;
  logic word_open;
  logic open_transpose;
  assign desc_take = dist_wb_desc_valid && wb_dist_desc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_open <= 1'b0;
      open_transpose <= 1'b0;
    end else if (desc_take) begin
      word_open <= !dist_wb_desc_complete;
      open_transpose <= dist_wb_desc_transpose;
    end
  end

  a_tile_orientation :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_take && word_open |-> dist_wb_desc_transpose == open_transpose)
  else $error("qn_wb: tiles of one word mix row and column order");

  a_tile_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_take |-> (dist_wb_desc_lane_tile != 2'd0) == word_open)
  else $error("qn_wb: column tile does not continue an open word");

  a_tile_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_take && N == 16 |-> dist_wb_desc_lane_tile == 2'd0 && dist_wb_desc_complete)
  else $error("qn_wb: column tile on a full-width array");

  // both array ports agree on the command they complete
  a_token_match :
  assert property (@(posedge clk) disable iff (!rst_n) token_pop |-> token_tag[2:0] == token_tag[5:3])
  else $error("qn_wb: array ports completed different commands");

  // inputs wait for ready
  a_vec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_wb_valid && !wb_vec_ready |=> vec_wb_valid && $stable(
      vec_wb_addr
  ));

  a_upd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      upd_wb_valid && !wb_upd_ready |=> upd_wb_valid && $stable(
      upd_wb_addr
  ));

  // write requests wait for their grant
  genvar p;
  for (p = 0; p < 3; p++) begin : g_port
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wb_spad_wr_req[p] && !spad_wb_wr_gnt[p] |=> wb_spad_wr_req[p]
            && $stable(
        wb_spad_wr_addr[p*13+:13]
    ) && $stable(
        wb_spad_wr_data[p*256+:256]
    ))
    else $error("qn_wb: write port %0d changed before its grant", p);
  end

  // Mode B. Word column headers and partial-sum words stay within the credits the distributor
  // holds, a vector arrives only for an announced column, and mode B entries never collide with
  // mode A entries on a port.
  int b_columns;
  int b_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_columns <= 0;
      b_words   <= 0;
    end else begin
      b_columns <= b_columns + int'(dist_wb_b_valid && dist_wb_b_head) - int'(wb_dist_b_credit);
      b_words   <= b_words + int'(dist_wb_b_valid && !dist_wb_b_head) - int'(wb_dist_b_word_credit);
    end
  end

  a_b_credits :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_columns >= 0 && b_columns <= 2 && b_words >= 0 && b_words <= 16)
  else $error("qn_wb: mode B header or word past its credits");

  a_b_vector_column :
  assert property (@(posedge clk) disable iff (!rst_n) arr_wb_b_valid |-> b_columns > 0)
  else $error("qn_wb: mode B vector without a word column");

  a_b_port :
  assert property (@(posedge clk) disable iff (!rst_n) (b_push & a_push) == 2'b00)
  else $error("qn_wb: mode A and mode B entries on one port in one cycle");

  a_b_fence :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_push != 2'b00 && b_fence |-> b_push == 2'b11 && a_fences_owed == 4'd0)
  else $error("qn_wb: mode B fence ahead of a mode A fence or on one port only");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_wb qn_wb_chk #(.N(N)) u_chk (.*);
