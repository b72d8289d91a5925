// qn_upd_pass with the read port of the scratchpad around it
// The scratchpad grants only a requesting port and returns its data exactly QN_SPAD_RD_LAT cycles
// after the grant, so we build spad_upd_rd_valid from the grants instead of leaving it free.
module qn_upd_pass_env (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         check_start,
    input  wire         pass_one_start,
    input  wire         pass_two_start,
    input  wire [ 12:0] table_addr,
    input  wire [  7:0] table_last_entry,
    input  wire [  7:0] scale_exp,
    input  wire [ 31:0] clip_factor,
    output wire         check_done,
    output wire         table_bad,
    output wire         pass_one_done,
    output wire         gradient_bad,
    output wire [ 31:0] partial_sum0,
    output wire [ 31:0] partial_sum1,
    output wire [ 31:0] partial_sum2,
    output wire [ 31:0] partial_sum3,
    output wire         pass_two_done,
    input  wire         norm_busy,
    input  wire [ 31:0] norm_add_a,
    input  wire [ 31:0] norm_add_b,
    input  wire [ 31:0] norm_mul_a,
    input  wire [ 31:0] norm_mul_b,
    output wire [ 31:0] add_sum,
    output wire [ 31:0] mul_product,
    output wire         upd_spad_rd_req,
    output wire [ 12:0] upd_spad_rd_addr,
    input  wire         spad_grant_offer,
    input  wire [255:0] spad_upd_rd_data,
    output wire         upd_wb_valid,
    input  wire         wb_upd_ready,
    output wire [ 12:0] upd_wb_addr,
    output wire [255:0] upd_wb_data,
    output wire [  1:0] upd_wb_fmt,
    input  wire         wb_upd_written
);

  `include "qn_params.vh"

  // m24_check.eqy sets QN_ENV_FREE_GRANT to drop the grant rule, so it must find the row
  // not equivalent.
`ifdef QN_ENV_FREE_GRANT
  wire spad_upd_rd_gnt = spad_grant_offer;
`else
  wire spad_upd_rd_gnt = spad_grant_offer && upd_spad_rd_req;
`endif

  reg [QN_SPAD_RD_LAT-1:0] env_return;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) env_return <= {QN_SPAD_RD_LAT{1'b0}};
    else env_return <= {env_return[QN_SPAD_RD_LAT-2:0], spad_upd_rd_gnt};
  end

  qn_upd_pass u_pass (
      .clk              (clk),
      .rst_n            (rst_n),
      .check_start      (check_start),
      .pass_one_start   (pass_one_start),
      .pass_two_start   (pass_two_start),
      .table_addr       (table_addr),
      .table_last_entry (table_last_entry),
      .scale_exp        (scale_exp),
      .clip_factor      (clip_factor),
      .check_done       (check_done),
      .table_bad        (table_bad),
      .pass_one_done    (pass_one_done),
      .gradient_bad     (gradient_bad),
      .partial_sum0     (partial_sum0),
      .partial_sum1     (partial_sum1),
      .partial_sum2     (partial_sum2),
      .partial_sum3     (partial_sum3),
      .pass_two_done    (pass_two_done),
      .norm_busy        (norm_busy),
      .norm_add_a       (norm_add_a),
      .norm_add_b       (norm_add_b),
      .norm_mul_a       (norm_mul_a),
      .norm_mul_b       (norm_mul_b),
      .add_sum          (add_sum),
      .mul_product      (mul_product),
      .upd_spad_rd_req  (upd_spad_rd_req),
      .upd_spad_rd_addr (upd_spad_rd_addr),
      .spad_upd_rd_gnt  (spad_upd_rd_gnt),
      .spad_upd_rd_valid(env_return[QN_SPAD_RD_LAT-1]),
      .spad_upd_rd_data (spad_upd_rd_data),
      .upd_wb_valid     (upd_wb_valid),
      .wb_upd_ready     (wb_upd_ready),
      .upd_wb_addr      (upd_wb_addr),
      .upd_wb_data      (upd_wb_data),
      .upd_wb_fmt       (upd_wb_fmt),
      .wb_upd_written   (wb_upd_written)
  );

endmodule
