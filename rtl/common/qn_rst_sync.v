// Reset synchronizer, asynchronous assert and two-flop release
module qn_rst_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // the synchronizer output drives asynchronous resets by design
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  assign rst_n_out = sync[1];

endmodule
