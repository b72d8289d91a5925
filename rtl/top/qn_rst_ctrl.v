// Reset controller: the core reset for qn_regs and kept state, and the unit reset that a soft reset
// also asserts for a few cycles once the engine has drained.
module qn_rst_ctrl (
    input  wire clk,
    input  wire rst_n,
    input  wire soft_reset_done,
    output wire core_rst_n,
    output wire unit_rst_n
);

  localparam [2:0] HOLD_CYCLES = 3'd4;

  reg  [2:0] hold_count;
  reg        hold;

  qn_rst_sync u_core_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // the unit reset request comes from a flop, so it cannot glitch
  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      hold_count <= 3'd0;
      hold       <= 1'b0;
    end else if (soft_reset_done) begin
      hold_count <= HOLD_CYCLES;
      hold       <= 1'b1;
    end else if (hold_count != 3'd0) begin
      hold_count <= hold_count - 3'd1;
      hold       <= (hold_count != 3'd1);
    end
  end

  qn_rst_sync u_unit_sync (
      .clk      (clk),
      .rst_n_in (rst_n && !hold),
      .rst_n_out(unit_rst_n)
  );

endmodule
