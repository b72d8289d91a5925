// Bound checker for the tile store of qn_wb
module qn_wb_transpose_chk #(
    parameter integer N = 16
) (
    input logic clk,
    input logic rst_n,
    input logic group_stored,
    input logic read_busy,
    input logic read_last,
    input logic read_take,
    input logic read_flip,
    input logic read_combine,
    input logic [$clog2(N)-1:0] read_line,
    input logic [1:0] read_phase,
    input logic store,
    input logic pass,
    input logic [N*4-1:0] occupied,
    input logic [$clog2(N)+1:0] read_slot,
    input logic [$clog2(N)+1:0] in_slot,
    input logic write_flip_s1,
    input logic [$clog2(N)-1:0] write_line_s1,
    input logic [1:0] write_phase_s1,
    input logic bank_write,
    input logic [N-1:0] bank_read,
    input logic [N-1:0] bank_collide,
    input logic [N*($clog2(N)+2)-1:0] bank_waddr,
    input logic [N*($clog2(N)+2)-1:0] bank_raddr
);

  localparam int LINE_W = $clog2(N);
  localparam int ADDR_W = LINE_W + 2;

  // Lane i of line x is (row x, column i), or (row i, column x) in the other orientation. The
  // value (r, c) lives in bank (r + c) mod N at address {phase, r}, and every bank must see
  // exactly one lane.
  function automatic logic banks_match(input logic [N*ADDR_W-1:0] addr, input logic [1:0] phase,
                                       input logic [LINE_W-1:0] line, input logic along_row);
    logic [N-1:0] seen;
    seen = '0;
    for (int i = 0; i < N; i++) begin
      int row = along_row ? int'(line) : i;
      int col = along_row ? i : int'(line);
      int bank = (row + col) % N;
      logic [ADDR_W-1:0] expected = {phase, row[LINE_W-1:0]};
      if (addr[bank*ADDR_W+:ADDR_W] != expected) return 1'b0;
      seen[bank] = 1'b1;
    end
    return &seen;
  endfunction

  logic write_banks_ok;
  logic read_banks_ok;
  logic forward_expected;

  assign write_banks_ok = banks_match(bank_waddr, write_phase_s1, write_line_s1, !write_flip_s1);
  assign read_banks_ok = banks_match(bank_raddr, read_phase, read_line, read_flip);
  assign forward_expected = $onehot(bank_collide) && read_combine && &read_line;

  // verilator lint_off SYNCASYNCNET

  // a group is complete at the earliest while the reader frees the line of its last row
  a_group_reader_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_stored |-> !read_busy || read_last && read_slot == in_slot)
  else $error("qn_wb_transpose: group complete while the previous one is read");

  a_read_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) read_busy |-> occupied[read_slot])
  else $error("qn_wb_transpose: reader on a free line");

  a_store_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      store |-> !occupied[in_slot] || read_busy && read_slot == in_slot)
  else $error("qn_wb_transpose: row stored over an unread column");

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> !read_busy)
  else $error("qn_wb_transpose: vector passed a transposed group");

  // bank access: a row write and a column read each take one word of every bank
  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> write_banks_ok)
  else $error("qn_wb_transpose: row write does not take one word of every bank");

  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> read_banks_ok)
  else $error("qn_wb_transpose: column read does not take one word of every bank");

  a_read_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_read == ({N{read_take}} & ~bank_collide))
  else $error("qn_wb_transpose: bank read outside a column read");

  // no line, and no bank word, is read in the cycle it is written
  a_line_read_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_write && read_take |-> {write_phase_s1, write_line_s1} != read_slot)
  else $error("qn_wb_transpose: line read in the cycle it is written");

  for (genvar b = 0; b < N; b++) begin : g_bank
    a_word_read_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_write && bank_read[b] |->
            bank_waddr[b*ADDR_W+:ADDR_W] != bank_raddr[b*ADDR_W+:ADDR_W])
    else $error("qn_wb_transpose: bank %0d word read in the cycle it is written", b);
  end

  // Only the first read of a combine group meets the last row of that group, in one bank.
  a_forward_first_read :
  assert property (@(posedge clk) disable iff (!rst_n) |bank_collide |-> forward_expected)
  else $error("qn_wb_transpose: unexpected bank read and write of one word");

  // the forwarded word is the last row of the group being read, never a row of the next group
  a_forward_own_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      |bank_collide |-> write_flip_s1 == read_flip && write_line_s1 == '0 && write_phase_s1 == '0)
  else $error("qn_wb_transpose: bank word of an unread column overwritten");

  // verilator lint_on SYNCASYNCNET

endmodule

bind qn_wb_transpose qn_wb_transpose_chk #(.N(N)) u_chk (.*);
