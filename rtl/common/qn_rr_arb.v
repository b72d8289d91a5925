// Round-robin arbiter with combinational grant
module qn_rr_arb #(
    parameter integer N = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [N-1:0] req,
    input  wire         advance,
    output wire [N-1:0] grant
);

  // ports at or above the priority pointer, as a thermometer mask
  reg  [N-1:0] upper_mask;

  wire [N-1:0] req_upper;
  wire [N-1:0] grant_upper;
  wire [N-1:0] grant_any;
  wire [N-1:0] above_grant;

  assign req_upper   = req & upper_mask;
  assign grant_upper = req_upper & (~req_upper + 1'b1);
  assign grant_any   = req & (~req + 1'b1);
  assign grant       = (|req_upper) ? grant_upper : grant_any;
  assign above_grant = ~(grant | (grant - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) upper_mask <= {N{1'b1}};
    else if (advance && (|grant)) upper_mask <= above_grant;
  end

endmodule
