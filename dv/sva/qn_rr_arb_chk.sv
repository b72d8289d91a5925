// Bound checker for qn_rr_arb
module qn_rr_arb_chk #(
    parameter integer N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the arbiter resets asynchronously.
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));

  a_grant_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (|req) |-> (|grant));

  // a request held through N advancing grants is served
  genvar i;
  for (i = 0; i < N; i++) begin : g_port
    int waited;
    always_ff @(posedge clk) begin
      if (!rst_n || !req[i] || grant[i]) waited <= 0;
      else if (advance && (|grant)) waited <= waited + 1;
    end
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) waited < N)
    else $error("qn_rr_arb: port %0d passed over %0d times", i, waited);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_rr_arb qn_rr_arb_chk #(.N(N)) u_chk (.*);
