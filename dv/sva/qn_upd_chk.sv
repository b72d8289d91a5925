// Bound checker for the handshakes of qn_upd
module qn_upd_chk (
    input logic         clk,
    input logic         unit_rst_n,
    input logic         upd_spad_rd_req,
    input logic [ 12:0] upd_spad_rd_addr,
    input logic         spad_upd_rd_gnt,
    input logic         upd_wb_valid,
    input logic         wb_upd_ready,
    input logic [ 12:0] upd_wb_addr,
    input logic [255:0] upd_wb_data,
    input logic [  1:0] upd_wb_fmt,
    input logic         upd_dma_rec_valid,
    input logic         dma_upd_rec_ready,
    input logic [ 39:0] upd_dma_rec_addr,
    input logic [255:0] upd_dma_rec_data,
    input logic         cmd_upd_valid,
    input logic         upd_cmd_ready
);

  // verilator lint_off SYNCASYNCNET
  a_read_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      upd_spad_rd_req && !spad_upd_rd_gnt |=> upd_spad_rd_req && $stable(upd_spad_rd_addr))
  else $error("qn_upd: scratchpad read dropped or changed before its grant");

  a_read_grant :
  assert property (@(posedge clk) disable iff (!unit_rst_n) spad_upd_rd_gnt |-> upd_spad_rd_req)
  else $error("qn_upd: scratchpad grant without a request");

  a_word_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      upd_wb_valid && !wb_upd_ready |=>
      upd_wb_valid && $stable(upd_wb_addr) && $stable(upd_wb_data) && $stable(upd_wb_fmt))
  else $error("qn_upd: writeback word dropped or changed before it was taken");

  a_word_format :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      upd_wb_valid |-> upd_wb_fmt == 2'd0 || upd_wb_fmt == 2'd1)
  else $error("qn_upd: writeback word neither BF16 nor FP32");

  a_record_held :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      upd_dma_rec_valid && !dma_upd_rec_ready |=>
      upd_dma_rec_valid && $stable(upd_dma_rec_addr) && $stable(upd_dma_rec_data))
  else $error("qn_upd: health record dropped or changed before it was taken");

  a_record_aligned :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      upd_dma_rec_valid |-> upd_dma_rec_addr[4:0] == 5'd0)
  else $error("qn_upd: health record not on a 32-byte slot");

  a_one_command :
  assert property (@(posedge clk) disable iff (!unit_rst_n)
      cmd_upd_valid && upd_cmd_ready |=> !upd_cmd_ready)
  else $error("qn_upd: second command taken before the first one finished");
  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_upd qn_upd_chk u_chk (.*);
