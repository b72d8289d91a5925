// N x N PE array with its operand fan-out, the shadow chain control and the mode B output. Slots
// reach every PE through two registered fan-out levels, so all PEs see a slot in the same cycle,
// and the control that acts at the adder output (swap, phase, restart) is delayed centrally so
// that it lands at the PEs in the cycle its slot leaves the adder. The shadow chains drain into a
// small output FIFO, which lets the chain shift enable come from registers and never from the
// writeback ready.
module qn_array #(
    parameter integer N = 16
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire                 dist_arr_valid,
    input  wire                 dist_arr_mode,
    input  wire                 dist_arr_last,
    input  wire [     N*16-1:0] dist_arr_row_data,
    input  wire [        N-1:0] dist_arr_row_act,
    input  wire [     N*16-1:0] dist_arr_col_data,
    input  wire [        N-1:0] dist_arr_col_act,
    input  wire                 dist_arr_stat_load,
    input  wire [$clog2(N)-1:0] dist_arr_stat_row,
    input  wire                 dist_arr_pre_valid,
    input  wire [     N*32-1:0] dist_arr_pre_data,
    input  wire [        N-1:0] dist_arr_pre_full,
    output wire                 arr_dist_pre_ready,
    output reg                  arr_dist_chain_credit,
    output wire                 arr_wb_valid,
    output wire [     N*32-1:0] arr_wb_data,
    output wire [        N-1:0] arr_wb_full,
    input  wire                 wb_arr_ready,
    output reg                  arr_wb_b_valid,
    output reg  [     N*32-1:0] arr_wb_b_data
);

  // Shared constants, most of them unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qn_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ROW_W = $clog2(N);
  localparam integer PHASE_W = 2;
  localparam integer GROUP = 4;
  localparam integer GROUPS = (N + GROUP - 1) / GROUP;
  localparam integer TREE_LEVELS = ROW_W;
  localparam integer CHAIN_LEN = QN_PHASES * N;
  localparam integer CHAIN_CNT_W = $clog2(CHAIN_LEN + 1);
  localparam integer OUT_ENTRIES = 4;
  localparam integer OUT_CNT_W = 3;
  localparam [OUT_CNT_W-1:0] OUT_DEPTH = OUT_ENTRIES[OUT_CNT_W-1:0];
  localparam integer ENTRY_W = N * 33;

  // Cycles from a slot at the array inputs to its adder input and adder output at the PEs
  localparam integer ADD_IN_LAT = QN_FANOUT_LAT + QN_BMUL_LAT;
  localparam integer ADD_OUT_LAT = ADD_IN_LAT + QN_FADD_LAT;
  // Mode B results leave the final adder after the tree levels and one more add. With the output
  // register, arr_wb_b_valid follows its slot by B_OUT_LAT + 1 cycles (25 for N = 16, 17 for N = 4).
  localparam integer B_OUT_LAT = ADD_OUT_LAT + TREE_LEVELS * QN_FADD_LAT;

  // Central delays, chosen so that the signal reaches level two in the cycle it acts
  localparam integer SWAP_DELAY = ADD_OUT_LAT - QN_FANOUT_LAT;
  localparam integer TREE_DELAY = ADD_IN_LAT - QN_FANOUT_LAT;
  localparam integer RESTART_DELAY = B_OUT_LAT - QN_FANOUT_LAT;

  localparam [1:0] CHAIN_IDLE = 2'd0;
  localparam [1:0] CHAIN_DRAIN = 2'd1;
  localparam [1:0] CHAIN_FLUSH = 2'd2;
  localparam integer LAST_SWAP = QN_PHASES - 1;
  localparam integer LAST_SHIFT = CHAIN_LEN - 1;

  // Mode B tree node of each row. Row r sits at level ctz(r + 1) + 1 with children
  // 2^(level - 2) rows above and below, so for N = 16 rows 0, 2, ... 14 add product pairs, rows
  // 1, 5, 9, 13 and then 3, 11 combine them, row 7 is the root and row 15 adds the partial sum.
  function integer tree_level;
    input integer row;
    integer level;
    integer rest;
    begin
      level = 1;
      rest  = row + 1;
      while (rest % 2 == 0) begin
        level = level + 1;
        rest  = rest / 2;
      end
      tree_level = level;
    end
  endfunction

  // Slot phase, counted from reset
  reg [PHASE_W-1:0] phase_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_count <= {PHASE_W{1'b0}};
    else phase_count <= phase_count + 1'b1;
  end

  // Central delay lines
  reg [SWAP_DELAY-1:0] swap_delay;
  reg [TREE_DELAY-1:0] tree_delay;
  reg [ B_OUT_LAT-1:0] b_out_delay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_delay  <= {SWAP_DELAY{1'b0}};
      tree_delay  <= {TREE_DELAY{1'b0}};
      b_out_delay <= {B_OUT_LAT{1'b0}};
    end else begin
      swap_delay  <= {swap_delay[SWAP_DELAY-2:0], dist_arr_last & !dist_arr_mode};
      tree_delay  <= {tree_delay[TREE_DELAY-2:0], dist_arr_mode};
      b_out_delay <= {b_out_delay[B_OUT_LAT-2:0], dist_arr_last & dist_arr_mode};
    end
  end

  wire swap_now = swap_delay[SWAP_DELAY-1];
  wire tree_now = tree_delay[TREE_DELAY-1];
  wire restart_now = b_out_delay[RESTART_DELAY-1];
  wire b_capture = b_out_delay[B_OUT_LAT-1];
  // A slot leaves the adder eight cycles after issue, so its phase is the phase being issued now.
  // We send it two ahead because the fan-out registers it twice.
  wire [PHASE_W-1:0] phase_now = phase_count + QN_FANOUT_LAT[PHASE_W-1:0];

  // Chain control
  reg [1:0] chain_state;
  reg [1:0] swap_count;
  reg [CHAIN_CNT_W-1:0] shift_count;
  reg [QN_FANOUT_LAT-1:0] shift_pipe;
  reg [OUT_CNT_W-1:0] out_count;

  wire [OUT_CNT_W-1:0] out_pending = out_count + shift_pipe[0] + shift_pipe[1];
  assign arr_dist_pre_ready = (chain_state == CHAIN_DRAIN) && (out_pending < OUT_DEPTH);
  wire shift_go = dist_arr_pre_valid & arr_dist_pre_ready;
  wire out_push = shift_pipe[QN_FANOUT_LAT-1];
  wire out_pop = arr_wb_valid & wb_arr_ready;
  wire chain_done = (shift_pipe == 0) && (out_count == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_state <= CHAIN_IDLE;
      swap_count <= 2'd0;
      shift_count <= {CHAIN_CNT_W{1'b0}};
      shift_pipe <= {QN_FANOUT_LAT{1'b0}};
      out_count <= {OUT_CNT_W{1'b0}};
      arr_dist_chain_credit <= 1'b0;
    end else begin
      shift_pipe <= {shift_pipe[QN_FANOUT_LAT-2:0], shift_go};
      out_count <= out_count + out_push - out_pop;
      arr_dist_chain_credit <= 1'b0;

      if (swap_now) swap_count <= swap_count + 1'b1;

      case (chain_state)
        CHAIN_IDLE: begin
          if (swap_now && swap_count == LAST_SWAP[1:0]) begin
            chain_state <= CHAIN_DRAIN;
            shift_count <= {CHAIN_CNT_W{1'b0}};
          end
        end
        CHAIN_DRAIN: begin
          if (shift_go) shift_count <= shift_count + 1'b1;
          if (shift_go && shift_count == LAST_SHIFT[CHAIN_CNT_W-1:0]) chain_state <= CHAIN_FLUSH;
        end
        default: begin
          if (chain_done) begin
            chain_state <= CHAIN_IDLE;
            arr_dist_chain_credit <= 1'b1;
          end
        end
      endcase
    end
  end

  // Preload path to the top of the chains, with a copy of the shift enable per lane
  reg [ENTRY_W-1:0] pre_l1;
  reg [ENTRY_W-1:0] pre_l2;

  always @(posedge clk) begin
    if (shift_go) pre_l1 <= {dist_arr_pre_full, dist_arr_pre_data};
  end

  // Fan-out level one
  // Yosys merges flops that share their inputs, which left one flop of each kind driving every
  // PE. We put every copy in its own process with the keep attribute, so each one keeps its own
  // PEs. The mode bit selects all 16 operand bits inside a PE, so it gets a copy per row of a
  // group where the other controls get one per block.
  wire [N*16-1:0] row_data_l1[0:GROUPS-1];
  wire [N-1:0] row_act_l1[0:GROUPS-1];
  wire [N-1:0] stat_load_l1[0:GROUPS-1];
  wire [N-1:0] mode_l1[0:GROUPS-1];
  wire [N*16-1:0] col_data_l1[0:GROUPS-1];
  wire [N-1:0] col_act_l1[0:GROUPS-1];
  wire [GROUPS*GROUPS-1:0] valid_l1;
  wire [GROUPS*GROUPS-1:0] tree_l1;
  wire [GROUPS*GROUPS-1:0] swap_l1;
  wire [GROUPS*GROUPS-1:0] shift_l1;
  wire [PHASE_W-1:0] phase_l1[0:GROUPS*GROUPS-1];
  wire [GROUPS-1:0] restart_l1;

  wire [N-1:0] stat_row_onehot = {{(N - 1) {1'b0}}, dist_arr_stat_load} << dist_arr_stat_row;

  genvar copy, row, col;

  generate
    for (copy = 0; copy < GROUPS; copy = copy + 1) begin : g_group_l1
      reg [N*16-1:0] row_data;
      reg [N*16-1:0] col_data;
      reg [N-1:0] row_act;
      reg [N-1:0] col_act;
      reg [N-1:0] stat_load;
      reg restart;

      (* keep *)
      always @(posedge clk) begin
        row_data <= dist_arr_row_data;
        col_data <= dist_arr_col_data;
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_act   <= {N{1'b0}};
          col_act   <= {N{1'b0}};
          stat_load <= {N{1'b0}};
          restart   <= 1'b0;
        end else begin
          row_act   <= dist_arr_row_act;
          col_act   <= dist_arr_col_act;
          stat_load <= stat_row_onehot;
          restart   <= restart_now;
        end
      end

      assign row_data_l1[copy]  = row_data;
      assign col_data_l1[copy]  = col_data;
      assign row_act_l1[copy]   = row_act;
      assign col_act_l1[copy]   = col_act;
      assign stat_load_l1[copy] = stat_load;
      assign restart_l1[copy]   = restart;

      for (row = 0; row < N; row = row + 1) begin : g_row_mode
        reg mode;

        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) mode <= 1'b0;
          else mode <= dist_arr_mode;
        end

        assign mode_l1[copy][row] = mode;
      end
    end

    for (copy = 0; copy < GROUPS * GROUPS; copy = copy + 1) begin : g_block_l1
      reg valid;
      reg tree;
      reg swap;
      reg shift;
      reg [PHASE_W-1:0] phase;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid <= 1'b0;
          tree  <= 1'b0;
          swap  <= 1'b0;
          shift <= 1'b0;
          phase <= {PHASE_W{1'b0}};
        end else begin
          valid <= dist_arr_valid;
          tree  <= tree_now;
          swap  <= swap_now;
          shift <= shift_go;
          phase <= phase_now;
        end
      end

      assign valid_l1[copy] = valid;
      assign tree_l1[copy]  = tree;
      assign swap_l1[copy]  = swap;
      assign shift_l1[copy] = shift;
      assign phase_l1[copy] = phase;
    end

    for (copy = 0; copy < N; copy = copy + 1) begin : g_pre_lane
      reg shift;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) shift <= 1'b0;
        else shift <= shift_go;
      end

      always @(posedge clk) begin
        if (shift) begin
          pre_l2[copy*32+:32] <= pre_l1[copy*32+:32];
          pre_l2[N*32+copy]   <= pre_l1[N*32+copy];
        end
      end
    end
  endgenerate

  // PE grid
  wire [31:0] product[0:N-1][0:N-1];
  wire product_empty[0:N-1][0:N-1];
  wire [31:0] sum[0:N-1][0:N-1];
  wire sum_empty[0:N-1][0:N-1];
  wire [31:0] chain_value[0:N][0:N-1];
  wire chain_full[0:N][0:N-1];

  generate
    for (col = 0; col < N; col = col + 1) begin : g_col
      assign chain_value[0][col] = pre_l2[col*32+:32];
      assign chain_full[0][col]  = pre_l2[N*32+col];

      for (row = 0; row < N; row = row + 1) begin : g_row
        localparam integer LEVEL = tree_level(row);
        localparam integer BLOCK = (row / GROUP) * GROUPS + col / GROUP;
        wire [31:0] left_value;
        wire left_empty;
        wire [31:0] right_value;
        wire right_empty;
        wire restart;

        // Tree wiring
        if (row == N - 1) begin : g_final
          assign left_value  = sum[row-N/2][col];
          assign left_empty  = sum_empty[row-N/2][col];
          assign right_value = sum[row][col];
          assign right_empty = sum_empty[row][col];
          assign restart     = restart_l1[col/GROUP];
        end else if (LEVEL == 1) begin : g_leaf
          assign left_value  = product[row][col];
          assign left_empty  = product_empty[row][col];
          assign right_value = product[row+1][col];
          assign right_empty = product_empty[row+1][col];
          assign restart     = 1'b0;
        end else begin : g_node
          assign left_value  = sum[row-(1<<(LEVEL-2))][col];
          assign left_empty  = sum_empty[row-(1<<(LEVEL-2))][col];
          assign right_value = sum[row+(1<<(LEVEL-2))][col];
          assign right_empty = sum_empty[row+(1<<(LEVEL-2))][col];
          assign restart     = 1'b0;
        end

        qn_pe u_pe (
            .clk            (clk),
            .rst_n          (rst_n),
            .row_data_l1    (row_data_l1[col/GROUP][row*16+:16]),
            .row_act_l1     (row_act_l1[col/GROUP][row]),
            .col_data_l1    (col_data_l1[row/GROUP][col*16+:16]),
            .col_act_l1     (col_act_l1[row/GROUP][col]),
            .valid_l1       (valid_l1[BLOCK]),
            .mode_l1        (mode_l1[col/GROUP][row]),
            .stat_load_l1   (stat_load_l1[col/GROUP][row]),
            .tree_l1        (tree_l1[BLOCK]),
            .swap_l1        (swap_l1[BLOCK]),
            .phase_l1       (phase_l1[BLOCK]),
            .restart_l1     (restart),
            .shift_l1       (shift_l1[BLOCK]),
            .left_value     (left_value),
            .left_empty     (left_empty),
            .right_value    (right_value),
            .right_empty    (right_empty),
            .product        (product[row][col]),
            .product_empty  (product_empty[row][col]),
            .sum            (sum[row][col]),
            .sum_empty      (sum_empty[row][col]),
            .chain_in_value (chain_value[row][col]),
            .chain_in_full  (chain_full[row][col]),
            .chain_out_value(chain_value[row+1][col]),
            .chain_out_full (chain_full[row+1][col])
        );
      end
    end
  endgenerate

  // Output FIFO, head in entry 0, lanes without a value leave as +0
  wire [ENTRY_W-1:0] out_in;
  reg  [ENTRY_W-1:0] out_entry[0:OUT_ENTRIES-1];

  generate
    for (col = 0; col < N; col = col + 1) begin : g_out_lane
      assign out_in[col*32+:32] = chain_full[N][col] ? chain_value[N][col] : 32'd0;
      assign out_in[N*32+col]   = chain_full[N][col];
    end
  endgenerate

  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < OUT_ENTRIES; slot = slot + 1) begin
      if (out_pop) begin
        if (out_push && slot[OUT_CNT_W-1:0] == out_count - 1'b1) out_entry[slot] <= out_in;
        else if (slot < OUT_ENTRIES - 1) out_entry[slot] <= out_entry[slot+1];
      end else if (out_push && slot[OUT_CNT_W-1:0] == out_count) begin
        out_entry[slot] <= out_in;
      end
    end
  end

  assign arr_wb_valid = (out_count != 0);
  assign arr_wb_data  = out_entry[0][N*32-1:0];
  assign arr_wb_full  = out_entry[0][ENTRY_W-1:N*32];

  // Mode B output, with a copy of the capture strobe per lane
  generate
    for (col = 0; col < N; col = col + 1) begin : g_b_lane
      reg capture;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) capture <= 1'b0;
        else capture <= b_out_delay[B_OUT_LAT-2];
      end

      always @(posedge clk) begin
        if (capture) arr_wb_b_data[col*32+:32] <= sum_empty[N-1][col] ? 32'd0 : sum[N-1][col];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arr_wb_b_valid <= 1'b0;
    else arr_wb_b_valid <= b_capture;
  end

endmodule
