// Preload feed of the shadow chains.
// Each swap owes the chains 4N preload vectors, one per shift. They are empty unless the command
// accumulates, in which case its preload stream is armed at the swap that starts it and supplies
// them until the stream has nothing left.
module qn_dist_preload #(
    parameter integer N = 16
) (
    input wire clk,
    input wire rst_n,

    // swap groups
    input wire swap,
    input wire arm,

    // preload stream
    input  wire            pre_vec_valid,
    input  wire [N*32-1:0] pre_vec_data,
    input  wire [   N-1:0] pre_vec_full,
    output wire            pre_vec_pop,
    input  wire            pre_stream_left,

    // array
    output reg             dist_arr_pre_valid,
    output reg  [N*32-1:0] dist_arr_pre_data,
    output reg  [   N-1:0] dist_arr_pre_full,
    input  wire            arr_dist_pre_ready,

    // every preload owed so far has been sent
    output wire chain_fed
);

  `include "qn_params.vh"

  localparam integer OWED_W = $clog2(QN_PHASES * N + 1);
  localparam integer CHAIN_ENTRIES = QN_PHASES * N;
  localparam [OWED_W-1:0] CHAIN_LEN = CHAIN_ENTRIES[OWED_W-1:0];

  reg  [OWED_W-1:0] owed;
  reg               armed;
  wire              pre_take = dist_arr_pre_valid && arr_dist_pre_ready;
  wire              pre_load = (!dist_arr_pre_valid || pre_take) && (owed != {OWED_W{1'b0}}) &&
      (!armed || pre_vec_valid);

  assign pre_vec_pop = pre_load && armed;
  assign chain_fed = (owed == {OWED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed <= {OWED_W{1'b0}};
      armed <= 1'b0;
      dist_arr_pre_valid <= 1'b0;
    end else begin
      owed <= owed + (swap ? CHAIN_LEN : {OWED_W{1'b0}}) - {{(OWED_W - 1) {1'b0}}, pre_load};
      if (swap && arm) armed <= 1'b1;
      else if (armed && !pre_stream_left) armed <= 1'b0;
      if (pre_load) dist_arr_pre_valid <= 1'b1;
      else if (pre_take) dist_arr_pre_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pre_load) begin
      dist_arr_pre_data <= armed ? pre_vec_data : {(N * 32) {1'b0}};
      dist_arr_pre_full <= armed ? pre_vec_full : {N{1'b0}};
    end
  end

endmodule
