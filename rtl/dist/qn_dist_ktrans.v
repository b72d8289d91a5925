// Kernel transposer for backward data. For each (ky, kx) of an input-channel tile we read the
// forward kernel words into a register tile and write its columns into a RAM bank, so that a word
// holds the row lanes of one (co, ky, kx) with the kernel rotated by 180 degrees. A serve engine
// reads the bank into the kernel queue in reduction order (co, ky, kx), while the other bank is
// loaded with the next unit of 16, 8, 4, 2 or 1 output channels, the largest that fits 256 words.
module qn_dist_ktrans #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TILE_W = 7
) (
    clk,
    rst_n,
    start,
    cst_kernel,
    cst_k,
    cst_taps,
    cst_kernel_tile_words,
    cst_cin,
    cst_cout,
    cst_channel_tiles,
    cst_blocks,
    tr_req,
    tr_addr,
    tr_row,
    tr_take,
    tr_ret_valid,
    tr_ret_row,
    ret_data,
    kern_avail,
    kern_take,
    kern_push,
    kern_data,
    idle
);

  /* verilator lint_off UNUSEDPARAM */
  // Shared constants, most of them unused here
  `include "qn_params.vh"
  `include "qn_isa.vh"
  /* verilator lint_on UNUSEDPARAM */

  // command fields
  localparam integer K_W = QN_F_CONV_K_W + 1;
  localparam integer TAPS_W = 2 * K_W - 1;
  localparam integer CH_W = QN_F_CONV_CIN_W + 1;
  localparam integer BLOCKS_W = 9;

  // A tile has up to 16 rows, and a unit up to 16 output channels.
  localparam integer LANES = 16;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer COUNT_W = LANE_W + 1;
  localparam integer RAM_AW = 8;
  localparam integer NW = $clog2(N);
  localparam [COUNT_W-1:0] N_ROWS = N[COUNT_W-1:0];
  localparam [CH_W-1:0] N_CHANNELS = N[CH_W-1:0];
  localparam [CH_W-1:0] UNIT_CHANNELS_MAX = LANES[CH_W-1:0];

  // The whole COUT range fits one bank at K <= 2, and 16 channels fit it up to K = 4.
  localparam [K_W-1:0] RESIDENT_K = 2;
  localparam [K_W-1:0] RESIDENT_UNIT_K = 4;

  // most taps a unit of 16, 8, 4 or 2 channels can have in a bank of 256 words
  localparam [TAPS_W-1:0] UNIT_16_TAPS = 16;
  localparam [TAPS_W-1:0] UNIT_8_TAPS = 32;
  localparam [TAPS_W-1:0] UNIT_4_TAPS = 64;
  localparam [TAPS_W-1:0] UNIT_2_TAPS = 128;

  input wire clk;
  input wire rst_n;

  input wire start;
  input wire [AW-1:0] cst_kernel;
  input wire [K_W-1:0] cst_k;
  input wire [TAPS_W-1:0] cst_taps;
  input wire [AW-1:0] cst_kernel_tile_words;
  input wire [CH_W-1:0] cst_cin;
  input wire [CH_W-1:0] cst_cout;
  input wire [TILE_W-1:0] cst_channel_tiles;
  input wire [BLOCKS_W-1:0] cst_blocks;

  // scratchpad reads through the row fetcher
  output wire [1:0] tr_req;
  output wire [2*AW-1:0] tr_addr;
  output wire [2*LANE_W-1:0] tr_row;
  input wire [1:0] tr_take;
  input wire [1:0] tr_ret_valid;
  input wire [2*LANE_W-1:0] tr_ret_row;
  input wire [2*WORD_W-1:0] ret_data;

  // kernel queue
  input wire kern_avail;
  output wire kern_take;
  output reg kern_push;
  output wire [N*16-1:0] kern_data;

  output wire idle;

  localparam [1:0] LOAD_IDLE = 2'd0;
  localparam [1:0] LOAD_READ = 2'd1;
  localparam [1:0] LOAD_FLUSH = 2'd2;
  localparam [1:0] LOAD_NEXT = 2'd3;

  localparam [1:0] SERVE_IDLE = 2'd0;
  localparam [1:0] SERVE_WAIT = 2'd1;
  localparam [1:0] SERVE_BUSY = 2'd2;

  // command constants
  reg resident;
  reg [RAM_AW:0] taps;
  reg [AW-1:0] channel_tile_step;
  reg [RAM_AW:0] tile_size;
  reg [COUNT_W-1:0] unit_channels;
  reg [LANE_W-1:0] unit_mask;

  // load engine
  reg [1:0] load_state;
  reg [TILE_W-1:0] load_channel_tile;
  reg [CH_W-1:0] load_first_channel;
  reg [BLOCKS_W-1:0] load_block;
  reg [CH_W-1:0] load_unit_channel;
  reg [AW-1:0] load_channel_base;
  reg [AW-1:0] load_tile_base;
  reg load_bank;
  reg [RAM_AW:0] load_set_offset;
  reg [RAM_AW:0] load_tap;
  reg [AW-1:0] load_tap_addr;
  reg [COUNT_W-1:0] read_row[0:1];
  reg [AW-1:0] read_addr[0:1];
  reg read_buffer;
  reg [1:0] buffer_busy;
  reg [COUNT_W-1:0] buffer_fill[0:1];
  reg [RAM_AW:0] buffer_offset[0:1];
  reg [LANE_W-1:0] buffer_column[0:1];
  reg [1:0] buffer_batch_last;
  reg [1:0] return_buffer;
  reg [COUNT_W-1:0] return_count[0:1];
  reg draining;
  reg drain_buffer;
  reg drain_next;
  reg drain_batch_last;
  reg [LANE_W-1:0] drain_column;
  reg [RAM_AW:0] drain_offset;
  reg loaded;
  reg loaded_bank;

  // serve engine
  reg [1:0] serve_state;
  reg [TILE_W-1:0] serve_channel_tile;
  reg [BLOCKS_W-1:0] serve_block;
  reg [CH_W-1:0] serve_unit_channel;
  reg serve_bank;
  reg [RAM_AW:0] serve_offset;
  reg [CH_W-1:0] serve_channel;
  reg [CH_W-1:0] serve_channel_last;
  reg [RAM_AW:0] serve_tap;

  // RAM bank registers
  reg [1:0] bank_ce;
  reg [1:0] bank_we;
  reg [RAM_AW-1:0] bank_addr[0:1];
  reg [N*16-1:0] ram_wdata;
  wire [N*16-1:0] bank_rdata[0:1];
  reg rd_stage;
  reg rd_bank;
  reg push_bank;

  // load walk
  wire [CH_W-1:0] unit_channels_wide = {{(CH_W - COUNT_W) {1'b0}}, unit_channels};
  wire [CH_W-1:0] channels_left = cst_cin - load_first_channel;
  wire [COUNT_W-1:0] tile_rows = (channels_left >= N_CHANNELS) ? N_ROWS :
      channels_left[COUNT_W-1:0];
  wire load_last_tap = (load_tap == taps - 1'b1);
  wire [CH_W-1:0] load_next_channel = load_unit_channel + unit_channels_wide;
  wire load_last_unit = (load_next_channel >= cst_cout);
  wire load_tile_end = load_last_unit || (load_next_channel[LANE_W-1:0] == {LANE_W{1'b0}});
  wire load_last_block = (load_block == cst_blocks - 1'b1);
  wire load_last_channel_tile = (load_channel_tile == cst_channel_tiles - 1'b1);
  wire drain_last = ((drain_column & unit_mask) == unit_mask);
  wire load_last = load_last_channel_tile && (resident || (load_last_unit && load_last_block));
  wire load_batch_last = load_last_tap && (!resident || load_last_unit);

  // serve walk
  wire [CH_W-1:0] unit_channels_left = cst_cout - serve_unit_channel;
  wire [CH_W-1:0] unit_last_channel = (unit_channels_left >= unit_channels_wide) ?
      {{(CH_W - LANE_W) {1'b0}}, unit_mask} : unit_channels_left - 1'b1;
  wire serve_last_unit = (serve_unit_channel + unit_channels_wide >= cst_cout);
  wire serve_last_block = (serve_block == cst_blocks - 1'b1);
  wire serve_last_channel_tile = (serve_channel_tile == cst_channel_tiles - 1'b1);
  wire serve_read = (serve_state == SERVE_BUSY) && kern_avail;
  wire serve_last = serve_read && (serve_channel == serve_channel_last) &&
      (serve_tap == taps - 1'b1);
  wire pick = (serve_state == SERVE_WAIT) && loaded;

  // tap pipeline
  wire reading = (load_state == LOAD_READ);
  wire [COUNT_W-1:0] port_rows[0:1];
  assign port_rows[0] = (tile_rows + 1'b1) >> 1;
  assign port_rows[1] = tile_rows >> 1;
  wire issue_done = (read_row[0] >= tile_rows) && (read_row[1] >= tile_rows);
  wire issue_next = reading && issue_done && !load_batch_last && !buffer_busy[!read_buffer];
  wire drain_end = draining && drain_last;
  wire drain_start = (reading || load_state == LOAD_FLUSH) && (!draining || drain_end) &&
      (buffer_fill[drain_next] == tile_rows);

  // A load of eight or more channels a unit needs at most half a read a cycle. While the serve is
  // busy it uses one port a cycle, in turn, so that it does not hold back the row fetch.
  reg port_turn;
  wire both_ports = (serve_state != SERVE_BUSY) || (unit_mask[3:2] == 2'b00);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_turn <= 1'b0;
    else port_turn <= !port_turn;
  end

  assign tr_req[0] = reading && (read_row[0] < tile_rows) && (both_ports || !port_turn);
  assign tr_req[1] = reading && (read_row[1] < tile_rows) && (both_ports || port_turn);
  assign tr_addr = {read_addr[1], read_addr[0]};
  assign tr_row = {read_row[1][LANE_W-1:0], read_row[0][LANE_W-1:0]};
  assign kern_take = serve_read;
  assign kern_data = bank_rdata[push_bank];
  assign idle = (load_state == LOAD_IDLE) && (serve_state == SERVE_IDLE);

  wire [  AW-1:0] taps_ext = {{(AW - TAPS_W) {1'b0}}, cst_taps};
  wire [  AW-1:0] taps_twice = {{(AW - TAPS_W - 1) {1'b0}}, cst_taps, 1'b0};
  wire [RAM_AW:0] first_column_offset = load_set_offset + taps - 1'b1 - load_tap;

  // reads of one (ky, kx) of the current tile
  task automatic start_reads;
    input [AW-1:0] base;
    begin
      load_tap_addr <= base;
      read_row[0]   <= 0;
      read_row[1]   <= 1;
      read_addr[0]  <= base;
      read_addr[1]  <= base + taps_ext;
    end
  endtask

  // Two tile buffers let the reads of the next (ky, kx) start as soon as those of the current one
  // are issued, once the other buffer is drained. The walk position names the tap being read.
  task automatic read_next;
    begin
      read_buffer <= !read_buffer;
      if (!load_last_tap) begin
        load_tap <= load_tap + 1'b1;
        start_reads(load_tap_addr + 1'b1);
      end else begin
        load_tap <= {(RAM_AW + 1) {1'b0}};
        load_unit_channel <= load_next_channel;
        load_tile_base <= load_tile_base + cst_kernel_tile_words;
        load_set_offset <= load_set_offset + tile_size;
        start_reads(load_tile_base + cst_kernel_tile_words);
      end
    end
  endtask

  // load engine control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state <= LOAD_IDLE;
      loaded <= 1'b0;
      draining <= 1'b0;
      buffer_busy <= 2'b00;
    end else begin
      if (pick) loaded <= 1'b0;
      if (drain_start) draining <= 1'b1;
      else if (drain_end) draining <= 1'b0;
      if (drain_end) buffer_busy[drain_buffer] <= 1'b0;
      if (issue_next) buffer_busy[!read_buffer] <= 1'b1;
      case (load_state)
        LOAD_IDLE: begin
          if (start) begin
            load_state  <= LOAD_READ;
            buffer_busy <= 2'b01;
          end
        end
        LOAD_READ: begin
          if (issue_done && load_batch_last) load_state <= LOAD_FLUSH;
        end
        LOAD_FLUSH: begin
          if (drain_end && drain_batch_last) begin
            load_state <= LOAD_NEXT;
            loaded <= 1'b1;
          end
        end
        LOAD_NEXT: begin
          if (!loaded && load_last) begin
            load_state <= LOAD_IDLE;
          end else if (!loaded) begin
            load_state  <= LOAD_READ;
            buffer_busy <= 2'b01;
          end
        end
      endcase
    end
  end

  // We record the drain position of a tap once all its reads are issued. Its drain cannot start
  // earlier, because the last word returns at least the read latency after the last read.
  always @(posedge clk) begin
    if (reading && issue_done) begin
      buffer_offset[read_buffer] <= first_column_offset;
      buffer_column[read_buffer] <= load_unit_channel[3:0];
      buffer_batch_last[read_buffer] <= load_batch_last;
    end
  end

  // returns, in order on each port, fill the buffers in turn
  wire batch_start = (load_state == LOAD_IDLE && start) || (load_state == LOAD_NEXT && !loaded);
  integer port;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_buffer   <= 2'b00;
      return_count[0] <= {COUNT_W{1'b0}};
      return_count[1] <= {COUNT_W{1'b0}};
    end else if (batch_start) begin
      return_buffer   <= 2'b00;
      return_count[0] <= {COUNT_W{1'b0}};
      return_count[1] <= {COUNT_W{1'b0}};
    end else begin
      for (port = 0; port < 2; port = port + 1) begin
        if (tr_ret_valid[port]) begin
          if (return_count[port] == port_rows[port] - 1'b1) begin
            return_count[port]  <= {COUNT_W{1'b0}};
            return_buffer[port] <= !return_buffer[port];
          end else begin
            return_count[port] <= return_count[port] + 1'b1;
          end
        end
      end
    end
  end

  wire [1:0] fill_first = {1'b0, tr_ret_valid[0] && !return_buffer[0]} +
      {1'b0, tr_ret_valid[1] && !return_buffer[1]};
  wire [1:0] fill_second = {1'b0, tr_ret_valid[0] && return_buffer[0]} +
      {1'b0, tr_ret_valid[1] && return_buffer[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_fill[0] <= {COUNT_W{1'b0}};
      buffer_fill[1] <= {COUNT_W{1'b0}};
    end else begin
      buffer_fill[0] <= ((drain_start && !drain_next) ? {COUNT_W{1'b0}} : buffer_fill[0]) +
          {{(COUNT_W - 2) {1'b0}}, fill_first};
      buffer_fill[1] <= ((drain_start && drain_next) ? {COUNT_W{1'b0}} : buffer_fill[1]) +
          {{(COUNT_W - 2) {1'b0}}, fill_second};
    end
  end

  // drain walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_next <= 1'b0;
    else if (batch_start) drain_next <= 1'b0;
    else if (drain_start) drain_next <= !drain_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_buffer <= 1'b0;
      drain_column <= {LANE_W{1'b0}};
      drain_offset <= {(RAM_AW + 1) {1'b0}};
      drain_batch_last <= 1'b0;
      loaded_bank <= 1'b0;
    end else begin
      if (drain_start) begin
        drain_buffer <= drain_next;
        drain_column <= buffer_column[drain_next];
        drain_offset <= buffer_offset[drain_next];
        drain_batch_last <= buffer_batch_last[drain_next];
      end else if (draining) begin
        drain_column <= drain_column + 1'b1;
        drain_offset <= drain_offset + taps;
      end
      if (drain_end && drain_batch_last) loaded_bank <= load_bank;
    end
  end

  // load engine walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident <= 1'b0;
      taps <= {(RAM_AW + 1) {1'b0}};
      channel_tile_step <= {AW{1'b0}};
      tile_size <= {(RAM_AW + 1) {1'b0}};
      unit_channels <= {COUNT_W{1'b0}};
      unit_mask <= {LANE_W{1'b0}};
      load_channel_tile <= {TILE_W{1'b0}};
      load_first_channel <= {CH_W{1'b0}};
      load_block <= {BLOCKS_W{1'b0}};
      load_unit_channel <= {CH_W{1'b0}};
      load_channel_base <= {AW{1'b0}};
      load_tile_base <= {AW{1'b0}};
      load_bank <= 1'b0;
      load_set_offset <= {(RAM_AW + 1) {1'b0}};
      load_tap <= {(RAM_AW + 1) {1'b0}};
      load_tap_addr <= {AW{1'b0}};
      read_buffer <= 1'b0;
      read_row[0] <= {COUNT_W{1'b0}};
      read_row[1] <= {COUNT_W{1'b0}};
      read_addr[0] <= {AW{1'b0}};
      read_addr[1] <= {AW{1'b0}};
    end else begin
      if (reading) begin
        if (tr_take[0]) begin
          read_row[0]  <= read_row[0] + 2;
          read_addr[0] <= read_addr[0] + taps_twice;
        end
        if (tr_take[1]) begin
          read_row[1]  <= read_row[1] + 2;
          read_addr[1] <= read_addr[1] + taps_twice;
        end
      end
      case (load_state)
        LOAD_IDLE: begin
          if (start) begin
            resident <= (cst_k <= RESIDENT_K) ||
              (cst_cout <= UNIT_CHANNELS_MAX && cst_k <= RESIDENT_UNIT_K);
            taps <= cst_taps;
            channel_tile_step <= {{(AW - TAPS_W) {1'b0}}, cst_taps} << NW;
            if (cst_taps <= UNIT_16_TAPS) begin
              unit_channels <= 16;
              unit_mask <= 15;
              tile_size <= cst_taps << 4;
            end else if (cst_taps <= UNIT_8_TAPS) begin
              unit_channels <= 8;
              unit_mask <= 7;
              tile_size <= cst_taps << 3;
            end else if (cst_taps <= UNIT_4_TAPS) begin
              unit_channels <= 4;
              unit_mask <= 3;
              tile_size <= cst_taps << 2;
            end else if (cst_taps <= UNIT_2_TAPS) begin
              unit_channels <= 2;
              unit_mask <= 1;
              tile_size <= cst_taps << 1;
            end else begin
              unit_channels <= 1;
              unit_mask <= 0;
              tile_size <= cst_taps;
            end
            load_channel_tile <= {TILE_W{1'b0}};
            load_first_channel <= {CH_W{1'b0}};
            load_block <= {BLOCKS_W{1'b0}};
            load_unit_channel <= {CH_W{1'b0}};
            load_channel_base <= cst_kernel;
            load_tile_base <= cst_kernel;
            load_bank <= 1'b0;
            load_set_offset <= {(RAM_AW + 1) {1'b0}};
            load_tap <= {(RAM_AW + 1) {1'b0}};
            read_buffer <= 1'b0;
            start_reads(cst_kernel);
          end
        end
        LOAD_READ: begin
          if (issue_next) read_next;
        end
        LOAD_NEXT: begin
          if (!loaded) begin
            load_tap <= {(RAM_AW + 1) {1'b0}};
            load_set_offset <= {(RAM_AW + 1) {1'b0}};
            load_bank <= !load_bank;
            read_buffer <= 1'b0;
            if (!resident && !load_tile_end) begin
              load_unit_channel <= load_next_channel;
              start_reads(load_tile_base);
            end else if (!resident && !load_last_unit) begin
              load_unit_channel <= load_next_channel;
              load_tile_base <= load_tile_base + cst_kernel_tile_words;
              start_reads(load_tile_base + cst_kernel_tile_words);
            end else if (!resident && !load_last_block) begin
              load_unit_channel <= {CH_W{1'b0}};
              load_block <= load_block + 1'b1;
              load_tile_base <= load_channel_base;
              start_reads(load_channel_base);
            end else begin
              load_unit_channel <= {CH_W{1'b0}};
              load_block <= {BLOCKS_W{1'b0}};
              load_channel_tile <= load_channel_tile + 1'b1;
              load_first_channel <= load_first_channel + N_CHANNELS;
              load_channel_base <= load_channel_base + channel_tile_step;
              load_tile_base <= load_channel_base + channel_tile_step;
              start_reads(load_channel_base + channel_tile_step);
            end
          end
        end
        default: ;
      endcase
    end
  end

  // serve engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_state <= SERVE_IDLE;
    end else begin
      case (serve_state)
        SERVE_IDLE: if (start) serve_state <= SERVE_WAIT;
        SERVE_WAIT: if (pick) serve_state <= SERVE_BUSY;
        SERVE_BUSY: begin
          if (serve_last) begin
            if (resident) begin
              if (serve_last_block)
                serve_state <= serve_last_channel_tile ? SERVE_IDLE : SERVE_WAIT;
            end else begin
              serve_state <= (serve_last_unit && serve_last_block && serve_last_channel_tile) ?
                  SERVE_IDLE : SERVE_WAIT;
            end
          end
        end
        default: serve_state <= SERVE_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_channel_tile <= {TILE_W{1'b0}};
      serve_block <= {BLOCKS_W{1'b0}};
      serve_unit_channel <= {CH_W{1'b0}};
      serve_bank <= 1'b0;
      serve_offset <= {(RAM_AW + 1) {1'b0}};
      serve_channel <= {CH_W{1'b0}};
      serve_channel_last <= {CH_W{1'b0}};
      serve_tap <= {(RAM_AW + 1) {1'b0}};
    end else begin
      if (serve_state == SERVE_IDLE) begin
        serve_channel_tile <= {TILE_W{1'b0}};
        serve_block <= {BLOCKS_W{1'b0}};
        serve_unit_channel <= {CH_W{1'b0}};
      end
      if (pick) begin
        serve_bank <= loaded_bank;
        serve_offset <= {(RAM_AW + 1) {1'b0}};
        serve_channel <= {CH_W{1'b0}};
        serve_tap <= {(RAM_AW + 1) {1'b0}};
        serve_channel_last <= resident ? cst_cout - 1'b1 : unit_last_channel;
      end
      if (serve_read) begin
        serve_offset <= serve_offset + 1'b1;
        if (serve_tap == taps - 1'b1) begin
          serve_tap <= {(RAM_AW + 1) {1'b0}};
          serve_channel <= serve_channel + 1'b1;
        end else begin
          serve_tap <= serve_tap + 1'b1;
        end
      end
      if (serve_last) begin
        serve_offset <= {(RAM_AW + 1) {1'b0}};
        serve_channel <= {CH_W{1'b0}};
        serve_tap <= {(RAM_AW + 1) {1'b0}};
        if (resident) begin
          if (!serve_last_block) begin
            serve_block <= serve_block + 1'b1;
          end else begin
            serve_block <= {BLOCKS_W{1'b0}};
            serve_channel_tile <= serve_channel_tile + 1'b1;
          end
        end else if (!serve_last_unit) begin
          serve_unit_channel <= serve_unit_channel + unit_channels_wide;
        end else if (!serve_last_block) begin
          serve_unit_channel <= {CH_W{1'b0}};
          serve_block <= serve_block + 1'b1;
        end else begin
          serve_unit_channel <= {CH_W{1'b0}};
          serve_block <= {BLOCKS_W{1'b0}};
          serve_channel_tile <= serve_channel_tile + 1'b1;
        end
      end
    end
  end

  // register tile, two buffers of N words
  genvar gr;
  generate
    for (gr = 0; gr < N; gr = gr + 1) begin : g_tile
      localparam [LANE_W-1:0] ROW = gr[LANE_W-1:0];
      reg [WORD_W-1:0] first_buffer;
      reg [WORD_W-1:0] second_buffer;
      wire return_first = tr_ret_valid[0] && tr_ret_row[0+:LANE_W] == ROW;
      wire return_second = tr_ret_valid[1] && tr_ret_row[LANE_W+:LANE_W] == ROW;
      wire [WORD_W-1:0] return_word = return_first ? ret_data[0+:WORD_W] : ret_data[WORD_W+:WORD_W];
      wire return_to_second = return_first ? return_buffer[0] : return_buffer[1];
      wire [WORD_W-1:0] drain_word = drain_buffer ? second_buffer : first_buffer;

      always @(posedge clk) begin
        if ((return_first || return_second) && !return_to_second) first_buffer <= return_word;
        if ((return_first || return_second) && return_to_second) second_buffer <= return_word;
      end

      always @(posedge clk) begin
        if (draining) ram_wdata[gr*16+:16] <= drain_word[drain_column*LANES+:16];
      end
    end
  endgenerate

  // The load fills one bank only after the serve has picked the set in the other one, so a drain
  // write and a serve read never meet in the same bank.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_ce   <= 2'b00;
      bank_we   <= 2'b00;
      rd_stage  <= 1'b0;
      kern_push <= 1'b0;
    end else begin
      bank_ce[0] <= (draining && !load_bank) || (serve_read && !serve_bank);
      bank_ce[1] <= (draining && load_bank) || (serve_read && serve_bank);
      bank_we[0] <= draining && !load_bank;
      bank_we[1] <= draining && load_bank;
      rd_stage   <= serve_read;
      kern_push  <= rd_stage;
    end
  end

  always @(posedge clk) begin
    bank_addr[0] <= (draining && !load_bank) ? drain_offset[RAM_AW-1:0] : serve_offset[RAM_AW-1:0];
    bank_addr[1] <= (draining && load_bank) ? drain_offset[RAM_AW-1:0] : serve_offset[RAM_AW-1:0];
    rd_bank <= serve_bank;
    push_bank <= rd_bank;
  end

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      qn_ram_sp #(
          .AW(RAM_AW),
          .DW(N * 16)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_ce[gb]),
          .we   (bank_we[gb]),
          .addr (bank_addr[gb]),
          .wdata(ram_wdata),
          .rdata(bank_rdata[gb])
      );
    end
  endgenerate

endmodule
