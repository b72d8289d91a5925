// State of qn_upd that a soft reset keeps: loss-scale exponent, clean counter, step counter and
// pending-fault flag. Everything here is on the hard reset. The fault, flag-write and clear inputs
// are registered once before use because they arrive late from their ports.
module qn_upd_persistent (
    clk,
    rst_n,
    fault,
    set_pending,
    pending_clear,
    fault_late,
    step_open,
    record_failed,
    step_begin,
    exp_held,
    exp_value,
    written_exp,
    scale_exp_min,
    scale_exp_max,
    growth_interval,
    scale_down,
    scale_up,
    scale_exp,
    clean_count,
    step_count,
    pending
);

  `include "qn_params.vh"
  `include "qn_regmap.vh"

  localparam signed [QN_LS_EXP_W-1:0] EXP_FLOOR = -8'sd126;
  localparam [QN_LS_EXP_W-1:0] EXP_ONE = 1;
  localparam [QN_LS_CLEAN_W:0] CLEAN_ONE = 1;
  localparam [QN_STEP_W-1:0] STEP_ONE = 1;

  input wire clk;
  input wire rst_n;

  // faults and flag writes
  input wire fault;
  input wire set_pending;
  input wire pending_clear;
  output reg fault_late;
  input wire step_open;
  input wire record_failed;

  // loss scale
  input wire step_begin;
  input wire exp_held;
  input wire [QN_LS_EXP_W-1:0] exp_value;
  output wire [QN_LS_EXP_W-1:0] written_exp;
  input wire [QN_LS_EXP_W-1:0] scale_exp_min;
  input wire [QN_LS_EXP_W-1:0] scale_exp_max;
  input wire [QN_LS_CLEAN_W-1:0] growth_interval;
  input wire scale_down;
  input wire scale_up;

  output reg [QN_LS_EXP_W-1:0] scale_exp;
  output reg [QN_LS_CLEAN_W-1:0] clean_count;
  output reg [QN_STEP_W-1:0] step_count;
  output reg pending;

  reg set_pending_late;
  reg pending_clear_late;

  // exponent limits
  function [QN_LS_EXP_W-1:0] clamp_exp;
    input [QN_LS_EXP_W-1:0] value;
    begin
      clamp_exp = ($signed(value) < EXP_FLOOR) ? EXP_FLOOR : value;
    end
  endfunction

  wire [QN_LS_EXP_W-1:0] scale_floor = clamp_exp(scale_exp_min);
  wire [QN_LS_EXP_W-1:0] exp_below = scale_exp - EXP_ONE;
  wire [QN_LS_EXP_W-1:0] exp_above = scale_exp + EXP_ONE;
  wire [QN_LS_EXP_W-1:0] scale_exp_down = ($signed(
      exp_below
  ) < $signed(
      scale_floor
  )) ? scale_floor : exp_below;
  wire [QN_LS_EXP_W-1:0] scale_exp_up = ($signed(
      scale_exp
  ) >= $signed(
      scale_exp_max
  )) ? scale_exp_max : exp_above;
  wire [QN_LS_CLEAN_W:0] clean_next = {1'b0, clean_count} + CLEAN_ONE;
  wire grow_scale = (clean_next >= {1'b0, growth_interval});

  assign written_exp = clamp_exp(exp_value);

  // input registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_late         <= 1'b0;
      set_pending_late   <= 1'b0;
      pending_clear_late <= 1'b0;
    end else begin
      fault_late         <= fault;
      set_pending_late   <= set_pending;
      pending_clear_late <= pending_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_exp   <= QN_LS_EXP_RESET;
      clean_count <= {QN_LS_CLEAN_W{1'b0}};
      step_count  <= {QN_STEP_W{1'b0}};
      pending     <= 1'b0;
    end else begin
      if (step_begin) begin
        step_count <= step_count + STEP_ONE;
        if (exp_held) begin
          scale_exp <= written_exp;
        end
      end

      if (scale_down) begin
        scale_exp   <= scale_exp_down;
        clean_count <= {QN_LS_CLEAN_W{1'b0}};
      end

      if (scale_up) begin
        if (grow_scale) begin
          scale_exp   <= scale_exp_up;
          clean_count <= {QN_LS_CLEAN_W{1'b0}};
        end else begin
          clean_count <= clean_next[QN_LS_CLEAN_W-1:0];
        end
      end

      // a set in the cycle of a clear wins
      if (pending_clear_late) begin
        pending <= 1'b0;
      end
      if ((fault_late && !step_open) || set_pending_late || record_failed) begin
        pending <= 1'b1;
      end
    end
  end

endmodule
