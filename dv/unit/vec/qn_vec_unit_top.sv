// Sequencer and vector unit as one block for the unit testbench
module qn_vec_unit_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cmd_vseq_valid,
    output logic         vseq_cmd_ready,
    input  logic [127:0] cmd_vseq_cmd,
    input  logic [  2:0] cmd_vseq_tag,
    output logic [  1:0] vseq_spad_rd_req,
    output logic [ 25:0] vseq_spad_rd_addr,
    input  logic [  1:0] spad_vseq_rd_gnt,
    input  logic [  1:0] spad_vseq_rd_valid,
    input  logic [511:0] spad_vseq_rd_data,
    input  logic [  7:0] upd_vec_ls_exp,
    output logic         vec_wb_valid,
    input  logic         wb_vec_ready,
    output logic [ 12:0] vec_wb_addr,
    output logic [255:0] vec_wb_data,
    output logic [  1:0] vec_wb_fmt,
    output logic         vec_wb_grad,
    output logic         vec_wb_last,
    output logic [  2:0] vec_wb_tag
);

  logic         vseq_vec_valid;
  logic         vec_vseq_ready;
  logic [  7:0] vseq_vec_op;
  logic [  2:0] vseq_vec_tag;
  logic [ 31:0] vseq_vec_imm;
  logic [511:0] vseq_vec_a;
  logic [511:0] vseq_vec_b;
  logic [ 15:0] vseq_vec_act;
  logic [ 12:0] vseq_vec_c_addr;
  logic         vseq_vec_c_fp32;
  logic [  3:0] vseq_vec_c_lane;
  logic [  1:0] vseq_vec_sum_base;
  logic         vseq_vec_group_first;
  logic         vseq_vec_group_last;
  logic         vseq_vec_cmd_last;

  qn_vseq u_vseq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_vseq_valid      (cmd_vseq_valid),
      .vseq_cmd_ready      (vseq_cmd_ready),
      .cmd_vseq_cmd        (cmd_vseq_cmd),
      .cmd_vseq_tag        (cmd_vseq_tag),
      .vseq_spad_rd_req    (vseq_spad_rd_req),
      .vseq_spad_rd_addr   (vseq_spad_rd_addr),
      .spad_vseq_rd_gnt    (spad_vseq_rd_gnt),
      .spad_vseq_rd_valid  (spad_vseq_rd_valid),
      .spad_vseq_rd_data   (spad_vseq_rd_data),
      .vseq_vec_valid      (vseq_vec_valid),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vseq_vec_op),
      .vseq_vec_tag        (vseq_vec_tag),
      .vseq_vec_imm        (vseq_vec_imm),
      .vseq_vec_a          (vseq_vec_a),
      .vseq_vec_b          (vseq_vec_b),
      .vseq_vec_act        (vseq_vec_act),
      .vseq_vec_c_addr     (vseq_vec_c_addr),
      .vseq_vec_c_fp32     (vseq_vec_c_fp32),
      .vseq_vec_c_lane     (vseq_vec_c_lane),
      .vseq_vec_sum_base   (vseq_vec_sum_base),
      .vseq_vec_group_first(vseq_vec_group_first),
      .vseq_vec_group_last (vseq_vec_group_last),
      .vseq_vec_cmd_last   (vseq_vec_cmd_last)
  );

  qn_vec u_vec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .vseq_vec_valid      (vseq_vec_valid),
      .vec_vseq_ready      (vec_vseq_ready),
      .vseq_vec_op         (vseq_vec_op),
      .vseq_vec_tag        (vseq_vec_tag),
      .vseq_vec_imm        (vseq_vec_imm),
      .vseq_vec_a          (vseq_vec_a),
      .vseq_vec_b          (vseq_vec_b),
      .vseq_vec_act        (vseq_vec_act),
      .vseq_vec_c_addr     (vseq_vec_c_addr),
      .vseq_vec_c_fp32     (vseq_vec_c_fp32),
      .vseq_vec_c_lane     (vseq_vec_c_lane),
      .vseq_vec_sum_base   (vseq_vec_sum_base),
      .vseq_vec_group_first(vseq_vec_group_first),
      .vseq_vec_group_last (vseq_vec_group_last),
      .vseq_vec_cmd_last   (vseq_vec_cmd_last),
      .upd_vec_ls_exp      (upd_vec_ls_exp),
      .vec_wb_valid        (vec_wb_valid),
      .wb_vec_ready        (wb_vec_ready),
      .vec_wb_addr         (vec_wb_addr),
      .vec_wb_data         (vec_wb_data),
      .vec_wb_fmt          (vec_wb_fmt),
      .vec_wb_grad         (vec_wb_grad),
      .vec_wb_last         (vec_wb_last),
      .vec_wb_tag          (vec_wb_tag)
  );

endmodule
