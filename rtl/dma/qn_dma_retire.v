// In-order completion queue of the DMA engines.
// Each accepted command takes the entry at the tail with its tag. An entry keeps the first error
// reported against it and is marked issued once its last burst has left the address generator.
// The head entry completes when it is issued and the engine reports no work left on it.
module qn_dma_retire #(
    parameter integer ENTRIES = 8,
    parameter integer TAG_W   = 3
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // commands in
    input  wire                         push_valid,
    input  wire [            TAG_W-1:0] push_tag,
    output reg  [  $clog2(ENTRIES)-1:0] tail,
    output reg  [$clog2(ENTRIES+1)-1:0] count,
    output wire                         full,
    // entry events
    input  wire                         issued_valid,
    input  wire [  $clog2(ENTRIES)-1:0] issued_entry,
    input  wire                         error_valid,
    input  wire [  $clog2(ENTRIES)-1:0] error_entry,
    input  wire [                  1:0] error_resp,
    output reg  [          ENTRIES-1:0] entry_failed,
    input  wire [          ENTRIES-1:0] entry_drained,
    // completions out
    output reg                          done,
    output reg  [            TAG_W-1:0] done_tag,
    output reg  [                  1:0] done_err
);

  localparam integer ENTRY_W = $clog2(ENTRIES);
  localparam integer COUNT_W = $clog2(ENTRIES + 1);
  localparam [31:0] ENTRIES_U = ENTRIES;
  localparam [COUNT_W-1:0] COUNT_FULL = ENTRIES_U[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [1:0] RESP_OKAY = 2'b00;

  reg [TAG_W-1:0] entry_tag[0:ENTRIES-1];
  reg [1:0] entry_err[0:ENTRIES-1];
  reg entry_issued[0:ENTRIES-1];
  reg [ENTRY_W-1:0] head;

  wire retire = (count != {COUNT_W{1'b0}}) && entry_issued[head] && entry_drained[head];

  assign full = (count == COUNT_FULL);

  always @(posedge clk) begin
    if (push_valid) entry_tag[tail] <= push_tag;
  end

  // Entry flags
  integer e;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_err[e]    <= RESP_OKAY;
        entry_issued[e] <= 1'b0;
      end
    end else begin
      if (error_valid && (entry_err[error_entry] == RESP_OKAY))
        entry_err[error_entry] <= error_resp;
      if (issued_valid) entry_issued[issued_entry] <= 1'b1;
      if (push_valid) begin
        entry_err[tail]    <= RESP_OKAY;
        entry_issued[tail] <= 1'b0;
      end
    end
  end

  integer f;
  always @(*) begin
    for (f = 0; f < ENTRIES; f = f + 1) entry_failed[f] = (entry_err[f] != RESP_OKAY);
  end

  // Completion in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head     <= {ENTRY_W{1'b0}};
      tail     <= {ENTRY_W{1'b0}};
      count    <= {COUNT_W{1'b0}};
      done     <= 1'b0;
      done_tag <= {TAG_W{1'b0}};
      done_err <= RESP_OKAY;
    end else begin
      done <= retire;
      if (retire) begin
        done_tag <= entry_tag[head];
        done_err <= entry_err[head];
        head     <= head + 1'b1;
      end
      if (push_valid) tail <= tail + 1'b1;
      if (push_valid && !retire) count <= count + COUNT_ONE;
      else if (retire && !push_valid) count <= count - COUNT_ONE;
    end
  end

endmodule
