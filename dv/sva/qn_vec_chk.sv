// Bound checker for qn_vec
module qn_vec_chk #(
    parameter int OUT_DEPTH = 16
) (
    input logic         clk,
    input logic         rst_n,
    input logic         vseq_vec_valid,
    input logic         vec_vseq_ready,
    input logic [  7:0] vseq_vec_op,
    input logic [  2:0] vseq_vec_tag,
    // only lane 8 tells whether a group has a second FP32 word
    // verilator lint_off UNUSEDSIGNAL
    input logic [ 15:0] vseq_vec_act,
    // verilator lint_on UNUSEDSIGNAL
    input logic         vseq_vec_c_fp32,
    input logic [  3:0] vseq_vec_c_lane,
    input logic         vseq_vec_group_last,
    input logic         vseq_vec_cmd_last,
    input logic         vec_wb_valid,
    input logic         wb_vec_ready,
    input logic [ 12:0] vec_wb_addr,
    input logic [255:0] vec_wb_data,
    input logic [  1:0] vec_wb_fmt,
    input logic         vec_wb_grad,
    input logic         vec_wb_last,
    input logic [  2:0] vec_wb_tag,
    input logic         half,
    input logic [  4:0] out_reserved,
    input logic         direct_pass,
    input logic         pool_pass,
    input logic         sig_pass,
    input logic         loop_enter,
    input logic         loop_busy
);

  localparam logic [7:0] OP_BIAS_GRAD = 8'h21;
  localparam logic [7:0] OP_MAXPOOL = 8'h26;
  localparam logic [7:0] OP_AVGPOOL = 8'h28;

  logic vec_fire;
  logic wb_fire;
  logic lane_full;
  int unsigned group_words;

  assign vec_fire  = vseq_vec_valid && vec_vseq_ready;
  assign wb_fire   = vec_wb_valid && wb_vec_ready;
  assign lane_full = vseq_vec_c_fp32 ? (vseq_vec_c_lane[2:0] == 3'd7) : (vseq_vec_c_lane == 4'd15);

  // output words each command must write, from the groups it was handed
  always_comb begin
    if (vseq_vec_op == OP_BIAS_GRAD)
      group_words = (vseq_vec_group_last && (lane_full || vseq_vec_cmd_last)) ? 1 : 0;
    else if (vseq_vec_op == OP_MAXPOOL || vseq_vec_op == OP_AVGPOOL)
      // a pooled group completes its word at group_last, and MAXPOOL adds the mask word
      group_words = ((vseq_vec_c_fp32 || vseq_vec_group_last) ? 1 : 0) +
          ((vseq_vec_op == OP_MAXPOOL && vseq_vec_group_last) ? 1 : 0);
    else group_words = (vseq_vec_c_fp32 && vseq_vec_act[8]) ? 2 : 1;
  end

  int unsigned words_due;
  int unsigned cmd_words[$];
  int unsigned cmd_tag[$];
  int unsigned words_seen;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the unit resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_due  <= 0;
      words_seen <= 0;
      cmd_words.delete();
      cmd_tag.delete();
    end else begin
      if (vec_fire) begin
        if (vseq_vec_cmd_last) begin
          cmd_words.push_back(words_due + group_words);
          cmd_tag.push_back(int'(vseq_vec_tag));
          words_due <= 0;
        end else begin
          words_due <= words_due + group_words;
        end
      end
      if (wb_fire) begin
        if (cmd_words.size() == 0) begin
          // a command's last word can only leave after its last group came in
          if (vec_wb_last) $error("qn_vec: last word before the last group");
          words_seen <= words_seen + 1;
        end else begin
          if (int'(vec_wb_tag) != cmd_tag[0]) $error("qn_vec: word tag out of order");
          if (vec_wb_last) begin
            if (words_seen + 1 != cmd_words[0])
              $error("qn_vec: %0d words for a command of %0d", words_seen + 1, cmd_words[0]);
            void'(cmd_words.pop_front());
            void'(cmd_tag.pop_front());
            words_seen <= 0;
          end else begin
            if (words_seen + 1 >= cmd_words[0]) $error("qn_vec: word past the last one");
            words_seen <= words_seen + 1;
          end
        end
      end
    end
  end

  // handshakes
  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) vec_wb_valid && !wb_vec_ready |=>
      vec_wb_valid && $stable(
      {vec_wb_addr, vec_wb_data, vec_wb_fmt, vec_wb_grad, vec_wb_last, vec_wb_tag}
  ))
  else $error("qn_vec: output word changed before it was accepted");

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) half |-> vseq_vec_valid)
  else $error("qn_vec: second half issued without a group");

  a_wb_fmt :
  assert property (@(posedge clk) disable iff (!rst_n) vec_wb_valid |-> vec_wb_fmt != 2'd3);

  // lane chain and sigmoid loop
  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({direct_pass, pool_pass, sig_pass}))
  else $error("qn_vec: two chain passes in one cycle");

  a_loop_enter :
  assert property (@(posedge clk) disable iff (!rst_n) !(loop_enter && loop_busy))
  else $error("qn_vec: sigmoid element entered a busy loop slot");

  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(out_reserved) <= OUT_DEPTH);
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_vec qn_vec_chk #(.OUT_DEPTH(OUT_DEPTH)) u_chk (.*);
