// Turns the rows of a transposed swap group into column vectors, one N×N tile per phase. The tile
// store is N banks of one value each, and value (row r, column c) of a phase is placed in bank
// (r + c) mod N at address {phase, r}, so a row and a column each touch every bank once. We flip
// the orientation with every transposed group, so the next group is written along the lines that
// the reads of the previous group have just freed. Groups that are not transposed pass through the
// write register and the output register, after any transposed group ahead of them.
module qn_wb_transpose #(
    parameter integer N      = 16,
    parameter integer META_W = 8
) (
    clk,
    rst_n,
    en,
    in_ready,
    in_valid,
    in_transpose,
    in_combine,
    in_group_end,
    in_index,
    in_data,
    in_full,
    in_meta,
    out_valid,
    out_index,
    out_data,
    out_full,
    out_meta
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 32;
  localparam integer VECTOR_W = N * VALUE_W;
  localparam integer LINE_W = $clog2(N);
  localparam integer PHASE_W = $clog2(QN_PHASES);
  localparam integer INDEX_W = LINE_W + PHASE_W;
  localparam integer LINES = N * QN_PHASES;
  localparam [31:0] LINE_LAST_U = N - 1;
  localparam [31:0] PHASE_LAST_U = QN_PHASES - 1;
  localparam [LINE_W-1:0] LINE_LAST = LINE_LAST_U[LINE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAST = PHASE_LAST_U[PHASE_W-1:0];
  localparam [VALUE_W-1:0] PLUS_ZERO = {VALUE_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire en;
  output wire in_ready;
  input wire in_valid;
  input wire in_transpose;
  input wire in_combine;
  input wire in_group_end;
  input wire [INDEX_W-1:0] in_index;
  input wire [VECTOR_W-1:0] in_data;
  input wire [N-1:0] in_full;
  input wire [META_W-1:0] in_meta;
  output reg out_valid;
  output reg [INDEX_W-1:0] out_index;
  output reg [VECTOR_W-1:0] out_data;
  output reg [N-1:0] out_full;
  output reg [META_W-1:0] out_meta;

  integer lane;
  integer line;
  integer meta_line;
  integer bank;

  // bank i takes lane (i - amount) mod N
  function [VECTOR_W-1:0] rotate_up;
    input [VECTOR_W-1:0] value;
    input [LINE_W-1:0] amount;
    integer stage;
    integer step;
    begin
      rotate_up = value;
      for (stage = 0; stage < LINE_W; stage = stage + 1) begin
        step = VALUE_W << stage;
        if (amount[stage]) rotate_up = (rotate_up << step) | (rotate_up >> (VECTOR_W - step));
      end
    end
  endfunction

  // lane i takes bank (i + amount) mod N
  function [VECTOR_W-1:0] rotate_down;
    input [VECTOR_W-1:0] value;
    input [LINE_W-1:0] amount;
    integer stage;
    integer step;
    begin
      rotate_down = value;
      for (stage = 0; stage < LINE_W; stage = stage + 1) begin
        step = VALUE_W << stage;
        if (amount[stage]) rotate_down = (rotate_down >> step) | (rotate_down << (VECTOR_W - step));
      end
    end
  endfunction

  // line state and metadata
  reg [LINES*META_W-1:0] line_meta;
  reg [LINES-1:0] occupied;
  reg write_flip;

  // reader
  reg read_busy;
  reg read_flip;
  reg read_combine;
  reg [LINE_W-1:0] read_line;
  reg [PHASE_W-1:0] read_phase;

  // Lines are numbered phase major, and line x of a phase is row x in one orientation and
  // column x in the other.
  wire [LINE_W-1:0] in_line = in_index[PHASE_W+:LINE_W];
  wire [PHASE_W-1:0] in_phase = in_index[0+:PHASE_W];
  wire [INDEX_W-1:0] in_slot = {in_phase, in_line};
  wire [INDEX_W-1:0] read_slot = {read_phase, read_line};

  // A row may only land on a line whose previous column has been read, or is read in the same
  // cycle. Vectors that pass through wait for the reader, so they stay behind the transposed
  // group ahead of them.
  wire line_freed = read_busy && (read_slot == in_slot);
  wire in_blocked = in_transpose ? occupied[in_slot] && !line_freed : read_busy;

  assign in_ready = !in_valid || !in_blocked;

  wire in_take = en && in_valid && !in_blocked;
  wire store = in_take && in_transpose;
  wire pass = in_take && !in_transpose;
  wire group_stored = store && in_group_end;

  wire read_line_done = read_combine || (read_phase == {PHASE_W{1'b0}});
  wire read_last = read_line_done && (read_line == {LINE_W{1'b0}});
  wire read_take = en && read_busy;

  // empty values of a stored row become +0
  reg [VECTOR_W-1:0] in_value;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      in_value[lane*VALUE_W+:VALUE_W] = (in_full[lane] || !in_transpose) ?
          in_data[lane*VALUE_W+:VALUE_W] : PLUS_ZERO;
    end
  end

  wire [  LINE_W-1:0] in_shift = in_transpose ? in_line : {LINE_W{1'b0}};
  wire [VECTOR_W-1:0] in_banked = rotate_up(in_value, in_shift);

  always @(posedge clk) begin
    for (meta_line = 0; meta_line < LINES; meta_line = meta_line + 1) begin
      if (store && in_slot == meta_line[INDEX_W-1:0])
        line_meta[meta_line*META_W+:META_W] <= in_meta;
    end
  end

  // A finished group holds every line of the phases it used until the reader frees them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied     <= {LINES{1'b0}};
      write_flip   <= 1'b0;
      read_busy    <= 1'b0;
      read_flip    <= 1'b0;
      read_combine <= 1'b0;
      read_line    <= {LINE_W{1'b0}};
      read_phase   <= {PHASE_W{1'b0}};
    end else begin
      for (line = 0; line < LINES; line = line + 1) begin
        if (group_stored && (!in_combine || line < N)) occupied[line] <= 1'b1;
        else if (read_take && read_slot == line[INDEX_W-1:0]) occupied[line] <= 1'b0;
      end

      if (group_stored) begin
        write_flip   <= !write_flip;
        read_busy    <= 1'b1;
        read_flip    <= write_flip;
        read_combine <= in_combine;
        read_line    <= LINE_LAST;
        read_phase   <= in_combine ? {PHASE_W{1'b0}} : PHASE_LAST;
      end else if (read_take) begin
        if (read_last) read_busy <= 1'b0;
        if (read_line_done) begin
          read_line  <= read_line - 1'b1;
          read_phase <= read_combine ? {PHASE_W{1'b0}} : PHASE_LAST;
        end else begin
          read_phase <= read_phase - 1'b1;
        end
      end
    end
  end

  // Write stage. A stored row reaches the banks one cycle after it was taken, so it never lands
  // on a line in the cycle the previous group reads it. A passed vector waits here as well.
  reg write_store_s1;
  reg write_pass_s1;
  reg write_flip_s1;
  reg [LINE_W-1:0] write_line_s1;
  reg [PHASE_W-1:0] write_phase_s1;
  reg [VECTOR_W-1:0] write_value_s1;
  reg [INDEX_W-1:0] pass_index_s1;
  reg [N-1:0] pass_full_s1;
  reg [META_W-1:0] pass_meta_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_store_s1 <= 1'b0;
      write_pass_s1  <= 1'b0;
    end else if (en) begin
      write_store_s1 <= store;
      write_pass_s1  <= pass;
    end
  end

  always @(posedge clk) begin
    if (in_take) write_value_s1 <= in_banked;

    if (store) begin
      write_flip_s1  <= write_flip;
      write_line_s1  <= in_line;
      write_phase_s1 <= in_phase;
    end

    if (pass) begin
      pass_index_s1 <= in_index;
      pass_full_s1  <= in_full;
      pass_meta_s1  <= in_meta;
    end
  end

  // tile store banks
  wire bank_write = en && write_store_s1;
  wire [N*INDEX_W-1:0] bank_waddr;
  wire [N*INDEX_W-1:0] bank_raddr;
  wire [N-1:0] bank_collide;
  wire [N-1:0] bank_read;
  wire [VECTOR_W-1:0] bank_rdata;
  reg [VALUE_W-1:0] collide_value;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_bank
      localparam [31:0] BANK_U = g;
      localparam [LINE_W-1:0] BANK = BANK_U[LINE_W-1:0];

      // row x sits at row address x in every bank, column x at row (bank - x)
      wire [LINE_W-1:0] write_row = write_flip_s1 ? BANK - write_line_s1 : write_line_s1;
      wire [LINE_W-1:0] read_row = read_flip ? read_line : BANK - read_line;

      assign bank_waddr[g*INDEX_W+:INDEX_W] = {write_phase_s1, write_row};
      assign bank_raddr[g*INDEX_W+:INDEX_W] = {read_phase, read_row};

      assign bank_collide[g] = bank_write && read_take &&
          (bank_waddr[g*INDEX_W+:INDEX_W] == bank_raddr[g*INDEX_W+:INDEX_W]);
      assign bank_read[g] = read_take && !bank_collide[g];

      qn_ram_rf #(
          .AW(INDEX_W),
          .DW(VALUE_W)
      ) u_bank (
          .clk  (clk),
          .we   (bank_write),
          .waddr(bank_waddr[g*INDEX_W+:INDEX_W]),
          .wdata(write_value_s1[g*VALUE_W+:VALUE_W]),
          .re   (bank_read[g]),
          .raddr(bank_raddr[g*INDEX_W+:INDEX_W]),
          .rdata(bank_rdata[g*VALUE_W+:VALUE_W])
      );
    end
  endgenerate

  // The first read of a combine group finds, in one bank, the word that the last row of the same
  // group is writing. We skip that bank read and forward the written value, because the macro
  // does not define a read during a write to the same word.
  always @(*) begin
    collide_value = PLUS_ZERO;
    for (bank = 0; bank < N; bank = bank + 1) begin
      if (bank_collide[bank]) collide_value = write_value_s1[bank*VALUE_W+:VALUE_W];
    end
  end

  // read stage
  reg read_valid_s1;
  reg [LINE_W-1:0] read_line_s1;
  reg [INDEX_W-1:0] read_index_s1;
  reg [META_W-1:0] read_meta_s1;
  reg [N-1:0] read_forward_s1;
  reg [VALUE_W-1:0] forward_value_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_s1 <= 1'b0;
    else if (en) read_valid_s1 <= read_busy;
  end

  always @(posedge clk) begin
    if (read_take) begin
      read_line_s1     <= read_line;
      read_index_s1    <= {read_line, read_phase};
      read_meta_s1     <= line_meta[read_slot*META_W+:META_W];
      read_forward_s1  <= bank_collide;
      forward_value_s1 <= collide_value;
    end
  end

  // column in lane order
  reg [VECTOR_W-1:0] bank_value;

  always @(*) begin
    for (bank = 0; bank < N; bank = bank + 1) begin
      bank_value[bank*VALUE_W+:VALUE_W] = read_forward_s1[bank] ?
          forward_value_s1 : bank_rdata[bank*VALUE_W+:VALUE_W];
    end
  end

  wire [VECTOR_W-1:0] column = rotate_down(bank_value, read_line_s1);

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (en) out_valid <= read_valid_s1 || write_pass_s1;
  end

  always @(posedge clk) begin
    if (en && read_valid_s1) begin
      out_index <= read_index_s1;
      out_data  <= column;
      out_full  <= {N{1'b1}};
      out_meta  <= read_meta_s1;
    end else if (en && write_pass_s1) begin
      out_index <= pass_index_s1;
      out_data  <= write_value_s1;
      out_full  <= pass_full_s1;
      out_meta  <= pass_meta_s1;
    end
  end

endmodule
