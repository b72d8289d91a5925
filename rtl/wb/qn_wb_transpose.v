// Turns the rows of a transposed swap group into column vectors, one N×N tile per phase. We keep
// a single tile store and flip its orientation with every transposed group: a group is written
// along the lines that the reads of the previous group have just freed, so the next group can
// fill the store while the previous one is read out. Groups that are not transposed pass through
// the output register, after any transposed group ahead of them.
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
  localparam integer CELLS = N * N * QN_PHASES;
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

  // tile store and the metadata of every line
  reg [VALUE_W-1:0] tile_value[0:CELLS-1];
  reg [META_W-1:0] line_meta[0:LINES-1];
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

  // store rows, empty values as +0
  reg [VECTOR_W-1:0] in_value;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      in_value[lane*VALUE_W+:VALUE_W] = in_full[lane] ? in_data[lane*VALUE_W+:VALUE_W] : PLUS_ZERO;
    end
  end

  always @(posedge clk) begin
    if (store) begin
      for (lane = 0; lane < N; lane = lane + 1) begin
        if (write_flip) begin
          tile_value[{in_phase, lane[LINE_W-1:0], in_line}] <= in_value[lane*VALUE_W+:VALUE_W];
        end else begin
          tile_value[{in_phase, in_line, lane[LINE_W-1:0]}] <= in_value[lane*VALUE_W+:VALUE_W];
        end
      end
      line_meta[in_slot] <= in_meta;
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

  // column read
  reg [VECTOR_W-1:0] column;

  always @(*) begin
    for (lane = 0; lane < N; lane = lane + 1) begin
      if (read_flip)
        column[lane*VALUE_W+:VALUE_W] = tile_value[{read_phase, read_line, lane[LINE_W-1:0]}];
      else column[lane*VALUE_W+:VALUE_W] = tile_value[{read_phase, lane[LINE_W-1:0], read_line}];
    end
  end

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (en) out_valid <= read_busy || pass;
  end

  always @(posedge clk) begin
    if (read_take) begin
      out_index <= {read_line, read_phase};
      out_data  <= column;
      out_full  <= {N{1'b1}};
      out_meta  <= line_meta[read_slot];
    end else if (pass) begin
      out_index <= in_index;
      out_data  <= in_data;
      out_full  <= in_full;
      out_meta  <= in_meta;
    end
  end

endmodule
