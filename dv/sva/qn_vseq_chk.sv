// Bound checkers for qn_vseq and its read ports
module qn_vseq_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         cmd_vseq_valid,
    input logic         vseq_cmd_ready,
    // only the shape fields are checked
    // verilator lint_off UNUSEDSIGNAL
    input logic [127:0] cmd_vseq_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input logic [  2:0] cmd_vseq_tag,
    input logic [  1:0] vseq_spad_rd_req,
    input logic [ 25:0] vseq_spad_rd_addr,
    input logic [  1:0] spad_vseq_rd_gnt,
    input logic [  1:0] spad_vseq_rd_valid,
    input logic         vseq_vec_valid,
    input logic         vec_vseq_ready,
    input logic [  7:0] vseq_vec_op,
    input logic [  2:0] vseq_vec_tag,
    input logic [ 31:0] vseq_vec_imm,
    input logic [511:0] vseq_vec_a,
    input logic [511:0] vseq_vec_b,
    input logic [ 15:0] vseq_vec_act,
    input logic [ 12:0] vseq_vec_c_addr,
    input logic         vseq_vec_c_fp32,
    input logic [  3:0] vseq_vec_c_lane,
    input logic [  1:0] vseq_vec_sum_base,
    input logic         vseq_vec_group_first,
    input logic         vseq_vec_group_last,
    input logic         vseq_vec_cmd_last
);

  logic cmd_fire;
  logic vec_fire;
  logic [1:0] rd_fire;

  assign cmd_fire = cmd_vseq_valid && vseq_cmd_ready;
  assign vec_fire = vseq_vec_valid && vec_vseq_ready;
  assign rd_fire  = vseq_spad_rd_req & spad_vseq_rd_gnt;

  // pooling forward walks the pooled rows
  logic pool_fwd;
  int   cmd_rows;
  assign pool_fwd = (cmd_vseq_cmd[7:0] == 8'h26) || (cmd_vseq_cmd[7:0] == 8'h28);
  assign cmd_rows = pool_fwd ? (int'(cmd_vseq_cmd[69:64]) + 1) / 2 : int'(cmd_vseq_cmd[69:64]) + 1;

  // groups each accepted command must hand over, oldest first
  int unsigned group_count[$];
  int unsigned group_tag[$];
  int unsigned groups_seen;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the sequencer resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_count.delete();
      group_tag.delete();
      groups_seen <= 0;
    end else begin
      if (cmd_fire) begin
        group_count.push_back(
            (int'(cmd_vseq_cmd[63:56]) + 1) * cmd_rows * (int'(cmd_vseq_cmd[75:74]) + 1));
        group_tag.push_back(int'(cmd_vseq_tag));
      end
      if (vec_fire) begin
        if (group_count.size() == 0) begin
          $error("qn_vseq: group handed over with no command");
        end else begin
          if (int'(vseq_vec_tag) != group_tag[0]) $error("qn_vseq: group tag out of order");
          if (vseq_vec_cmd_last) begin
            if (groups_seen + 1 != group_count[0])
              $error("qn_vseq: %0d groups for a command of %0d", groups_seen + 1, group_count[0]);
            void'(group_count.pop_front());
            void'(group_tag.pop_front());
            groups_seen <= 0;
          end else begin
            if (groups_seen + 1 >= group_count[0]) $error("qn_vseq: group past the last one");
            groups_seen <= groups_seen + 1;
          end
        end
      end
    end
  end

  // transfer to the vector unit
  a_vec_hold :
  assert property (@(posedge clk) disable iff (!rst_n) vseq_vec_valid && !vec_vseq_ready |=>
      vseq_vec_valid && $stable(
      {vseq_vec_op, vseq_vec_tag, vseq_vec_imm, vseq_vec_a, vseq_vec_b,
                                 vseq_vec_act, vseq_vec_c_addr, vseq_vec_c_fp32, vseq_vec_c_lane,
                                 vseq_vec_sum_base, vseq_vec_group_first, vseq_vec_group_last,
                                 vseq_vec_cmd_last}
  ))
  else $error("qn_vseq: transfer changed before it was accepted");

  a_vec_act :
  assert property (@(posedge clk) disable iff (!rst_n) vseq_vec_valid |-> vseq_vec_act[0])
  else $error("qn_vseq: group without its first element");

  // scratchpad reads
  genvar port;
  for (port = 0; port < 2; port++) begin : g_port
    a_rd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        vseq_spad_rd_req[port] && !spad_vseq_rd_gnt[port] |=>
        vseq_spad_rd_req[port] && $stable(
        vseq_spad_rd_addr[port*13+:13]
    ))
    else $error("qn_vseq: read request %0d dropped or changed before its grant", port);

    a_rd_gnt_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        spad_vseq_rd_gnt[port] |-> vseq_spad_rd_req[port]);

    a_rd_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_fire[port] |-> ##4 spad_vseq_rd_valid[port]);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_vseq qn_vseq_chk u_chk (.*);
