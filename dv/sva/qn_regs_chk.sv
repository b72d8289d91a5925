// Bound checker for qn_regs
module qn_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] apb_paddr,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [31:0] apb_pwdata,
    input logic [31:0] apb_prdata,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic        irq,
    input logic [ 5:0] irq_status,
    input logic [ 5:0] irq_enable
);

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the register file resets asynchronously.

  // requester side
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("qn_regs: APB setup phase not followed by an access phase");

  a_enable_selected :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("qn_regs: PENABLE without PSEL");

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !(apb_penable && apb_pready) |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ))
  else $error("qn_regs: APB request changed before its transfer ended");

  // completer side, no wait states once the first cycle out of reset has passed
  a_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && $past(
      rst_n
  ) |-> apb_pready)
  else $error("qn_regs: PREADY low in the access phase");

  a_error_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("qn_regs: PSLVERR outside an access phase");

  // read data and PSLVERR are registered at the end of the setup phase
  a_unaligned_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_psel && !apb_penable && apb_paddr[1:0] != 2'd0 |=> apb_pslverr)
  else $error("qn_regs: unaligned access without PSLVERR");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_prdata == 32'd0)
  else $error("qn_regs: unmapped read returned data");

  a_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(apb_psel && apb_penable && !apb_pwrite) |-> apb_prdata == 32'd0)
  else $error("qn_regs: PRDATA not zero outside a read access phase");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else $error("qn_regs: PREADY high during reset");

  // irq follows the enabled causes one cycle later
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status & irq_enable)))
  else $error("qn_regs: irq does not follow the enabled causes");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_regs qn_regs_chk u_chk (.*);
