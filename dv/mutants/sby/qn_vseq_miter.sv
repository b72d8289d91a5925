// The vector sequencer as it is and with one mutant row applied, sharing every input
module qn_vseq_miter (
    clk,
    rst_n,
    cmd_vseq_valid,
    cmd_vseq_cmd,
    cmd_vseq_tag,
    spad_vseq_rd_gnt,
    spad_vseq_rd_valid,
    spad_vseq_rd_data,
    vec_vseq_ready
);

  `include "qn_params.vh"
  `include "qn_isa.vh"

  localparam integer AW = QN_SPAD_AW;
  localparam integer WW = QN_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire cmd_vseq_valid;
  input wire [QN_CMD_W-1:0] cmd_vseq_cmd;
  input wire [QN_TAG_W-1:0] cmd_vseq_tag;
  input wire [1:0] spad_vseq_rd_gnt;
  input wire [1:0] spad_vseq_rd_valid;
  input wire [2*WW-1:0] spad_vseq_rd_data;
  input wire vec_vseq_ready;

  // outputs of both copies
  wire [1:0] cmd_ready;
  wire [1:0] rd_req[0:1];
  wire [2*AW-1:0] rd_addr[0:1];
  wire [1:0] vec_valid;
  wire [QN_F_OP_W-1:0] vec_op[0:1];
  wire [QN_TAG_W-1:0] vec_tag[0:1];
  wire [31:0] vec_imm[0:1];
  wire [2*WW-1:0] vec_a[0:1];
  wire [2*WW-1:0] vec_b[0:1];
  wire [QN_BF16_LANES-1:0] vec_act[0:1];
  wire [AW-1:0] vec_c_addr[0:1];
  wire [1:0] vec_c_fp32;
  wire [3:0] vec_c_lane[0:1];
  wire [1:0] vec_sum_base[0:1];
  wire [1:0] vec_group_first;
  wire [1:0] vec_group_last;
  wire [1:0] vec_cmd_last;

  qn_vseq u_rtl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_vseq_valid      (cmd_vseq_valid),
      .vseq_cmd_ready      (cmd_ready[0]),
      .cmd_vseq_cmd        (cmd_vseq_cmd),
      .cmd_vseq_tag        (cmd_vseq_tag),
      .vseq_spad_rd_req    (rd_req[0]),
      .vseq_spad_rd_addr   (rd_addr[0]),
      .spad_vseq_rd_gnt    (spad_vseq_rd_gnt),
      .spad_vseq_rd_valid  (spad_vseq_rd_valid),
      .spad_vseq_rd_data   (spad_vseq_rd_data),
      .vseq_vec_valid      (vec_valid[0]),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vec_op[0]),
      .vseq_vec_tag        (vec_tag[0]),
      .vseq_vec_imm        (vec_imm[0]),
      .vseq_vec_a          (vec_a[0]),
      .vseq_vec_b          (vec_b[0]),
      .vseq_vec_act        (vec_act[0]),
      .vseq_vec_c_addr     (vec_c_addr[0]),
      .vseq_vec_c_fp32     (vec_c_fp32[0]),
      .vseq_vec_c_lane     (vec_c_lane[0]),
      .vseq_vec_sum_base   (vec_sum_base[0]),
      .vseq_vec_group_first(vec_group_first[0]),
      .vseq_vec_group_last (vec_group_last[0]),
      .vseq_vec_cmd_last   (vec_cmd_last[0])
  );

  qn_vseq_mutant u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_vseq_valid      (cmd_vseq_valid),
      .vseq_cmd_ready      (cmd_ready[1]),
      .cmd_vseq_cmd        (cmd_vseq_cmd),
      .cmd_vseq_tag        (cmd_vseq_tag),
      .vseq_spad_rd_req    (rd_req[1]),
      .vseq_spad_rd_addr   (rd_addr[1]),
      .spad_vseq_rd_gnt    (spad_vseq_rd_gnt),
      .spad_vseq_rd_valid  (spad_vseq_rd_valid),
      .spad_vseq_rd_data   (spad_vseq_rd_data),
      .vseq_vec_valid      (vec_valid[1]),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vec_op[1]),
      .vseq_vec_tag        (vec_tag[1]),
      .vseq_vec_imm        (vec_imm[1]),
      .vseq_vec_a          (vec_a[1]),
      .vseq_vec_b          (vec_b[1]),
      .vseq_vec_act        (vec_act[1]),
      .vseq_vec_c_addr     (vec_c_addr[1]),
      .vseq_vec_c_fp32     (vec_c_fp32[1]),
      .vseq_vec_c_lane     (vec_c_lane[1]),
      .vseq_vec_sum_base   (vec_sum_base[1]),
      .vseq_vec_group_first(vec_group_first[1]),
      .vseq_vec_group_last (vec_group_last[1]),
      .vseq_vec_cmd_last   (vec_cmd_last[1])
  );

  // Every input is free, the reset included. A run that starts with a reset pulse is one of the
  // runs covered, and a reset can come again at any later cycle.
  wire outputs_same = (cmd_ready[0] == cmd_ready[1]) && (rd_req[0] == rd_req[1]) &&
      (rd_addr[0] == rd_addr[1]) && (vec_valid[0] == vec_valid[1]) && (vec_op[0] == vec_op[1]) &&
      (vec_tag[0] == vec_tag[1]) && (vec_imm[0] == vec_imm[1]) && (vec_a[0] == vec_a[1]) &&
      (vec_b[0] == vec_b[1]) && (vec_act[0] == vec_act[1]) &&
      (vec_c_addr[0] == vec_c_addr[1]) && (vec_c_fp32[0] == vec_c_fp32[1]) &&
      (vec_c_lane[0] == vec_c_lane[1]) && (vec_sum_base[0] == vec_sum_base[1]) &&
      (vec_group_first[0] == vec_group_first[1]) && (vec_group_last[0] == vec_group_last[1]) &&
      (vec_cmd_last[0] == vec_cmd_last[1]);

`define QN_SAME(name) (u_rtl.name == u_mutant.name)

  // walk registers
  wire walk_same = `QN_SAME(walk_busy) && `QN_SAME(walk_op) && `QN_SAME(walk_tag) &&
      `QN_SAME(walk_imm) && `QN_SAME(walk_a_fp32) && `QN_SAME(walk_b_fp32) &&
      `QN_SAME(walk_c_fp32) && `QN_SAME(walk_uses_b) && `QN_SAME(walk_bias) &&
      `QN_SAME(walk_bias_grad) && `QN_SAME(walk_pool_fwd) && `QN_SAME(walk_pool_bwd) &&
      `QN_SAME(walk_row_words) && `QN_SAME(walk_b_base) && `QN_SAME(walk_c_base) &&
      `QN_SAME(walk_ch_last) && `QN_SAME(walk_col_last) && `QN_SAME(a_ptr) && `QN_SAME(b_ptr) &&
      `QN_SAME(c_ptr) && `QN_SAME(a_row_ptr) && `QN_SAME(channel) && `QN_SAME(row) &&
      `QN_SAME(group) && `QN_SAME(chunk) && `QN_SAME(channel_words) && `QN_SAME(port_parity);

  // The two registers of m27 and m28 are loaded by every command, so they may differ only while
  // the walk is idle.
  wire loaded_same = !u_rtl.walk_busy || (`QN_SAME(walk_row_last) && `QN_SAME(b_row_ptr));

  // descriptor queue and collection
  wire collect_same = `QN_SAME(u_desc_fifo.u_ptr.wr_ptr) && `QN_SAME(u_desc_fifo.u_ptr.rd_ptr) &&
      `QN_SAME(u_desc_fifo.u_ptr.count) && `QN_SAME(collect_chunk) && `QN_SAME(staged_full) &&
      `QN_SAME(staged_desc) && `QN_SAME(staged_word[0]) && `QN_SAME(staged_word[1]) &&
      `QN_SAME(staged_word[2]) && `QN_SAME(staged_word[3]);

  reg [7:0] desc_same;
  reg [1:0] port_same;
  integer entry;
  always @(*) begin
    for (entry = 0; entry < 8; entry = entry + 1)
      desc_same[entry] = `QN_SAME(u_desc_fifo.storage[entry]);
  end

  // read ports
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port_same
      wire [3:0] addr_same;
      wire [7:0] ret_same;
      genvar slot;
      for (slot = 0; slot < 4; slot = slot + 1) begin : g_addr
        assign addr_same[slot] = `QN_SAME(g_port[port].u_port.u_addr_fifo.storage[slot]);
      end
      for (slot = 0; slot < 8; slot = slot + 1) begin : g_ret
        assign ret_same[slot] = `QN_SAME(g_port[port].u_port.u_ret_fifo.storage[slot]);
      end
      always @(*) begin
        port_same[port] = (&addr_same) && (&ret_same) && `QN_SAME(g_port[port].u_port.used) &&
            `QN_SAME(g_port[port].u_port.u_addr_fifo.u_ptr.wr_ptr) &&
            `QN_SAME(g_port[port].u_port.u_addr_fifo.u_ptr.rd_ptr) &&
            `QN_SAME(g_port[port].u_port.u_addr_fifo.u_ptr.count) &&
            `QN_SAME(g_port[port].u_port.u_ret_fifo.u_ptr.wr_ptr) &&
            `QN_SAME(g_port[port].u_port.u_ret_fifo.u_ptr.rd_ptr) &&
            `QN_SAME(g_port[port].u_port.u_ret_fifo.u_ptr.count);
      end
    end
  endgenerate

`undef QN_SAME

  // The outputs alone are not inductive, because an idle walk can keep the two values for ever. So
  // the prove task asserts them together with every register of both copies, and k-induction
  // closes that in one step. The check task asserts only the outputs.
  always @(*) begin
`ifdef QN_MITER_CHECK
    assert (outputs_same);
`else
    assert (outputs_same && walk_same && loaded_same && collect_same && (&desc_same) &&
            (&port_same));
`endif
  end

endmodule
