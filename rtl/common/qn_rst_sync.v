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

`ifdef VERILATOR
  // Simulation only: start released, so the first assertion of rst_n_in reaches every flop behind
  // this synchronizer as an edge. A random start at 0 would leave them unreset until the first
  // clock, which silicon with a level-sensitive reset never sees. Note that this needs rst_n_in
  // to be high before its first assertion. An input gated by a flop (the unit reset of qn_rst_ctrl)
  // can start low and then never falls, so the testbench pulses rst_n once at time 0.
  initial sync = 2'b11;
`endif

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) sync <= 2'b00;
    else sync <= {sync[0], 1'b1};
  end

  assign rst_n_out = sync[1];

endmodule
