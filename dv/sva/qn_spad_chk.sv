// Bound checker for qn_spad
module qn_spad_chk (
    input logic             clk,
    input logic             rst_n,
    input logic [    6-1:0] rd_req,
    input logic [ 6*13-1:0] rd_addr,
    input logic [    6-1:0] rd_gnt,
    input logic [    6-1:0] rd_valid,
    input logic [    4-1:0] wr_req,
    input logic [ 4*13-1:0] wr_addr,
    input logic [4*256-1:0] wr_data,
    input logic [    4-1:0] wr_gnt,
    input logic [16*10-1:0] bank_req,
    input logic [16*10-1:0] bank_gnt
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PORTS = QN_SPRD_PORTS + QN_SPWR_PORTS;

  // cycles since reset, saturating
  int age;

  // verilator lint_off SYNCASYNCNET
  // The checker samples rst_n synchronously while the scratchpad resets asynchronously.
  always_ff @(posedge clk) begin
    if (!rst_n) age <= 0;
    else if (age < 1000) age <= age + 1;
  end

  genvar g;
  genvar p;

  // one grant per bank, only with a request
  for (g = 0; g < QN_BANKS; g++) begin : g_bank
    a_bank_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_gnt[g*PORTS+:PORTS]))
    else $error("qn_spad: bank %0d grants twice", g);

    a_bank_gnt_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bank_gnt[g*PORTS+:PORTS] & ~bank_req[g*PORTS+:PORTS]) == '0)
    else $error("qn_spad: bank %0d grants without request", g);
  end

  for (p = 0; p < QN_SPRD_PORTS; p++) begin : g_rd
    int wait_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !rd_req[p] || rd_gnt[p]) wait_cycles <= 0;
      else wait_cycles <= wait_cycles + 1;
    end

    a_gnt_req :
    assert property (@(posedge clk) disable iff (!rst_n) rd_gnt[p] |-> rd_req[p])
    else $error("qn_spad: read port %0d granted without request", p);

    a_rd_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        age > QN_SPAD_RD_LAT |-> rd_valid[p] == $past(
        rd_gnt[p], QN_SPAD_RD_LAT
    ))
    else $error("qn_spad: read port %0d data not %0d cycles after grant", p, QN_SPAD_RD_LAT);

    a_rd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req[p] && !rd_gnt[p] |=> rd_req[p] && $stable(
        rd_addr[p*QN_SPAD_AW+:QN_SPAD_AW]
    ))
    else $error("qn_spad: read port %0d dropped or changed a request before its grant", p);

    a_rd_served :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < PORTS)
    else $error("qn_spad: read port %0d waited %0d cycles", p, wait_cycles);
  end

  for (p = 0; p < QN_SPWR_PORTS; p++) begin : g_wr
    int wait_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !wr_req[p] || wr_gnt[p]) wait_cycles <= 0;
      else wait_cycles <= wait_cycles + 1;
    end

    a_gnt_req :
    assert property (@(posedge clk) disable iff (!rst_n) wr_gnt[p] |-> wr_req[p])
    else $error("qn_spad: write port %0d granted without request", p);

    a_wr_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req[p] && !wr_gnt[p] |=> wr_req[p] && $stable(
        wr_addr[p*QN_SPAD_AW+:QN_SPAD_AW]
    ) && $stable(
        wr_data[p*QN_WORD_W+:QN_WORD_W]
    ))
    else $error("qn_spad: write port %0d dropped or changed a request before its grant", p);

    a_wr_served :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles < PORTS)
    else $error("qn_spad: write port %0d waited %0d cycles", p, wait_cycles);
  end
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_spad qn_spad_chk u_chk (.*);
