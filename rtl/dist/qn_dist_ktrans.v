// Kernel transposer for backward data.
// For a tile of input channels we read the forward kernel words (16 output channels each) of one
// (ky, kx) into a register tile and write its columns into the RAM, so that each RAM word holds the
// row lanes of one (co, ky, kx) with the kernel already rotated by 180 degrees. A serve engine reads
// the RAM in the reduction order (co, ky, kx) into the kernel queue, once per block. We move the
// kernel in units of 16 output channels while 16 K^2 words fit the RAM (K <= 4), else in units of
// 8, 4, 2 or 1 channels. When all units fit (K <= 2, or COUT <= 16 with K <= 4) they are loaded
// once per input channel tile. Otherwise every unit is loaded again for each block into the next
// part of the RAM, used as a ring, while the previous unit is still being served.
module qn_dist_ktrans #(
    parameter integer N = 16,
    parameter integer AW = 13,
    parameter integer WORD_W = 256,
    parameter integer TILE_W = 7
) (
    input wire clk,
    input wire rst_n,

    input wire              start,
    input wire [    AW-1:0] cst_kernel,
    input wire [       4:0] cst_k,
    input wire [       8:0] cst_k2,
    input wire [    AW-1:0] cst_kct,
    input wire [       6:0] cst_cin,
    input wire [       6:0] cst_cout,
    input wire [TILE_W-1:0] cst_ctiles,
    input wire [       8:0] cst_blocks,

    // scratchpad reads through the row fetcher
    output wire [         1:0] tr_req,
    output wire [    2*AW-1:0] tr_addr,
    output wire [         7:0] tr_row,
    input  wire [         1:0] tr_take,
    input  wire [         1:0] tr_ret_valid,
    input  wire [         7:0] tr_ret_row,
    input  wire [2*WORD_W-1:0] ret_data,

    // kernel queue
    input  wire            kern_avail,
    output wire            kern_take,
    output reg             kern_push,
    output wire [N*16-1:0] kern_data,

    output wire idle
);

  localparam integer LANES = 16;
  localparam integer RAM_AW = 8;
  localparam integer NW = $clog2(N);
  localparam [4:0] N_ROWS = N[4:0];
  localparam [6:0] N_CH = N[6:0];

  localparam [1:0] L_IDLE = 2'd0;
  localparam [1:0] L_READ = 2'd1;
  localparam [1:0] L_DRAIN = 2'd2;
  localparam [1:0] L_NEXT = 2'd3;

  localparam [1:0] S_IDLE = 2'd0;
  localparam [1:0] S_WAIT = 2'd1;
  localparam [1:0] S_SERVE = 2'd2;

  // command constants
  reg resident;
  reg [RAM_AW:0] k2;
  reg [AW-1:0] ct_step;
  reg [RAM_AW:0] tile_size;
  reg [4:0] unit_channels;
  reg [3:0] unit_mask;

  // load engine
  reg [1:0] l_state;
  reg [TILE_W-1:0] l_ct;
  reg [6:0] l_ci0;
  reg [8:0] l_blk;
  reg [6:0] l_unit_co;
  reg [AW-1:0] l_ct_base;
  reg [AW-1:0] l_tile_base;
  reg [RAM_AW-1:0] l_ring;
  reg [RAM_AW:0] l_set_off;
  reg [RAM_AW:0] l_m;
  reg [AW-1:0] l_m_base;
  reg [4:0] rd_row[0:1];
  reg [AW-1:0] rd_addr[0:1];
  reg [4:0] got;
  reg [WORD_W-1:0] tile_row[0:2*N-1];
  reg reading;
  reg rbuf;
  reg dbuf;
  reg dlast;
  reg [3:0] dcol;
  reg [RAM_AW:0] doff;
  reg loaded;
  reg [RAM_AW-1:0] loaded_ring;

  // serve engine
  reg [1:0] s_state;
  reg [TILE_W-1:0] s_ct;
  reg [8:0] s_blk;
  reg [6:0] s_unit_co;
  reg [RAM_AW-1:0] s_ring;
  reg [RAM_AW:0] s_off;
  reg [6:0] s_co;
  reg [6:0] s_co_last;
  reg [RAM_AW:0] s_m;

  // RAM port registers
  reg ram_ce;
  reg ram_we;
  reg [RAM_AW-1:0] ram_addr;
  reg [N*16-1:0] ram_wdata;
  wire [N*16-1:0] ram_rdata;
  reg rd_stage;

  // load walk
  wire [6:0] rem_ci = cst_cin - l_ci0;
  wire [4:0] rows_ci = (rem_ci >= N_CH) ? N_ROWS : rem_ci[4:0];
  wire l_m_last = (l_m == k2 - 1'b1);
  wire [6:0] l_next_co = l_unit_co + {2'b00, unit_channels};
  wire l_last_unit = (l_next_co >= cst_cout);
  wire l_tile_end = l_last_unit || (l_next_co[3:0] == 4'd0);
  wire l_last_blk = (l_blk == cst_blocks - 9'd1);
  wire l_last_ct = (l_ct == cst_ctiles - 1'b1);
  wire l_read_done = (got == rows_ci);
  wire drain_last = ((dcol & unit_mask) == unit_mask);
  wire l_last_load = resident ? l_last_ct : (l_last_unit && l_last_blk && l_last_ct);

  // serve walk
  wire [6:0] rem_co = cst_cout - s_unit_co;
  wire [6:0] unit_last_co = (rem_co >= {2'b00, unit_channels}) ? {3'd0, unit_mask} : rem_co - 7'd1;
  wire s_last_unit = (s_unit_co + {2'b00, unit_channels} >= cst_cout);
  wire s_last_blk = (s_blk == cst_blocks - 9'd1);
  wire s_last_ct = (s_ct == cst_ctiles - 1'b1);
  wire serve_read = (s_state == S_SERVE) && kern_avail;
  wire serve_last = serve_read && (s_co == s_co_last) && (s_m == k2 - 1'b1);
  wire pick = (s_state == S_WAIT) && loaded;

  // A ring write may land on a word of the tile still being served. It waits until the serve has
  // read past that word.
  wire [RAM_AW+1:0] ring_pos = {1'b0, tile_size} + {1'b0, doff};
  wire wraps = ring_pos[RAM_AW+1] || ring_pos[RAM_AW];
  wire [RAM_AW:0] wrap_off = ring_pos[RAM_AW:0] - 9'd256;
  wire write_hold = !resident && (s_state == S_SERVE) && wraps && (wrap_off >= s_off);
  wire drain_write = (l_state == L_DRAIN) && !serve_read && !write_hold;
  wire [RAM_AW-1:0] drain_addr = l_ring + doff[RAM_AW-1:0];

  assign tr_req[0] = reading && (rd_row[0] < rows_ci);
  assign tr_req[1] = reading && (rd_row[1] < rows_ci);
  assign tr_addr = {rd_addr[1], rd_addr[0]};
  assign tr_row = {rd_row[1][3:0], rd_row[0][3:0]};
  assign kern_take = serve_read;
  assign kern_data = ram_rdata;
  assign idle = (l_state == L_IDLE) && (s_state == S_IDLE);

  wire [  AW-1:0] k2_ext = {{(AW - RAM_AW - 1) {1'b0}}, cst_k2};
  wire [  AW-1:0] k2_twice = {{(AW - RAM_AW - 2) {1'b0}}, cst_k2, 1'b0};
  wire [RAM_AW:0] col0_off = l_set_off + k2 - 1'b1 - l_m;

  // reads of one (ky, kx) of the current tile
  task automatic start_reads;
    input [AW-1:0] base;
    begin
      l_m_base <= base;
      rd_row[0] <= 5'd0;
      rd_row[1] <= 5'd1;
      rd_addr[0] <= base;
      rd_addr[1] <= base + k2_ext;
      got <= 5'd0;
    end
  endtask

  // Two tile buffers let the reads of the next (ky, kx) overlap the drain of the current one.
  // The walk position always names the batch being read, which is at most one ahead of the drain.
  wire l_batch_last = l_m_last && (!resident || l_last_unit);

  task automatic read_next;
    begin
      rbuf <= !rbuf;
      if (!l_m_last) begin
        l_m <= l_m + 1'b1;
        start_reads(l_m_base + 1'b1);
      end else begin
        l_m <= {(RAM_AW + 1) {1'b0}};
        l_unit_co <= l_next_co;
        l_tile_base <= l_tile_base + cst_kct;
        l_set_off <= l_set_off + tile_size;
        start_reads(l_tile_base + cst_kct);
      end
    end
  endtask

  task automatic drain_current;
    begin
      dbuf  <= rbuf;
      dcol  <= l_unit_co[3:0];
      doff  <= col0_off;
      dlast <= l_batch_last;
    end
  endtask

  // load engine control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l_state <= L_IDLE;
      loaded  <= 1'b0;
      reading <= 1'b0;
    end else begin
      if (pick) loaded <= 1'b0;
      case (l_state)
        L_IDLE: begin
          if (start) begin
            l_state <= L_READ;
            reading <= 1'b1;
          end
        end
        L_READ: begin
          if (l_read_done) begin
            l_state <= L_DRAIN;
            reading <= !l_batch_last;
          end
        end
        L_DRAIN: begin
          if (drain_write && drain_last) begin
            if (dlast) begin
              l_state <= L_NEXT;
              loaded  <= 1'b1;
            end else if (l_read_done) begin
              reading <= !l_batch_last;
            end else begin
              l_state <= L_READ;
            end
          end
        end
        L_NEXT: begin
          if (!loaded && l_last_load) begin
            l_state <= L_IDLE;
          end else if (!loaded && (!resident || s_state == S_WAIT)) begin
            l_state <= L_READ;
            reading <= 1'b1;
          end
        end
        default: l_state <= L_IDLE;
      endcase
    end
  end

  // load engine walk
  always @(posedge clk) begin
    if (reading) begin
      if (tr_take[0]) begin
        rd_row[0]  <= rd_row[0] + 5'd2;
        rd_addr[0] <= rd_addr[0] + k2_twice;
      end
      if (tr_take[1]) begin
        rd_row[1]  <= rd_row[1] + 5'd2;
        rd_addr[1] <= rd_addr[1] + k2_twice;
      end
      got <= got + {4'd0, tr_ret_valid[0]} + {4'd0, tr_ret_valid[1]};
    end
    case (l_state)
      L_IDLE: begin
        if (start) begin
          resident <= (cst_k <= 5'd2) || (cst_cout <= 7'd16 && cst_k <= 5'd4);
          k2 <= cst_k2;
          ct_step <= {{(AW - 9) {1'b0}}, cst_k2} << NW;
          if (cst_k2 <= 9'd16) begin
            unit_channels <= 5'd16;
            unit_mask <= 4'd15;
            tile_size <= {cst_k2[4:0], 4'd0};
          end else if (cst_k2 <= 9'd32) begin
            unit_channels <= 5'd8;
            unit_mask <= 4'd7;
            tile_size <= {cst_k2[5:0], 3'd0};
          end else if (cst_k2 <= 9'd64) begin
            unit_channels <= 5'd4;
            unit_mask <= 4'd3;
            tile_size <= {cst_k2[6:0], 2'd0};
          end else if (cst_k2 <= 9'd128) begin
            unit_channels <= 5'd2;
            unit_mask <= 4'd1;
            tile_size <= {cst_k2[7:0], 1'b0};
          end else begin
            unit_channels <= 5'd1;
            unit_mask <= 4'd0;
            tile_size <= cst_k2;
          end
          l_ct <= {TILE_W{1'b0}};
          l_ci0 <= 7'd0;
          l_blk <= 9'd0;
          l_unit_co <= 7'd0;
          l_ct_base <= cst_kernel;
          l_tile_base <= cst_kernel;
          l_ring <= {RAM_AW{1'b0}};
          l_set_off <= {(RAM_AW + 1) {1'b0}};
          l_m <= {(RAM_AW + 1) {1'b0}};
          rbuf <= 1'b0;
          start_reads(cst_kernel);
        end
      end
      L_READ: begin
        if (l_read_done) begin
          drain_current;
          if (!l_batch_last) read_next;
        end
      end
      L_DRAIN: begin
        if (drain_write) begin
          dcol <= dcol + 4'd1;
          doff <= doff + k2;
          if (drain_last) begin
            if (dlast) begin
              loaded_ring <= l_ring;
            end else if (l_read_done) begin
              drain_current;
              if (!l_batch_last) read_next;
            end
          end
        end
      end
      L_NEXT: begin
        if (!loaded && (!resident || s_state == S_WAIT)) begin
          l_m <= {(RAM_AW + 1) {1'b0}};
          l_set_off <= {(RAM_AW + 1) {1'b0}};
          if (!resident) l_ring <= l_ring + tile_size[RAM_AW-1:0];
          if (!resident && !l_tile_end) begin
            l_unit_co <= l_next_co;
            start_reads(l_tile_base);
          end else if (!resident && !l_last_unit) begin
            l_unit_co   <= l_next_co;
            l_tile_base <= l_tile_base + cst_kct;
            start_reads(l_tile_base + cst_kct);
          end else if (!resident && !l_last_blk) begin
            l_unit_co <= 7'd0;
            l_blk <= l_blk + 9'd1;
            l_tile_base <= l_ct_base;
            start_reads(l_ct_base);
          end else begin
            l_unit_co <= 7'd0;
            l_blk <= 9'd0;
            l_ct <= l_ct + 1'b1;
            l_ci0 <= l_ci0 + N_CH;
            l_ct_base <= l_ct_base + ct_step;
            l_tile_base <= l_ct_base + ct_step;
            start_reads(l_ct_base + ct_step);
          end
        end
      end
      default: ;
    endcase
  end

  // serve engine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_state <= S_IDLE;
    end else begin
      case (s_state)
        S_IDLE:  if (start) s_state <= S_WAIT;
        S_WAIT:  if (pick) s_state <= S_SERVE;
        S_SERVE: begin
          if (serve_last) begin
            if (resident) begin
              if (s_last_blk) s_state <= s_last_ct ? S_IDLE : S_WAIT;
            end else begin
              s_state <= (s_last_unit && s_last_blk && s_last_ct) ? S_IDLE : S_WAIT;
            end
          end
        end
        default: s_state <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_state == S_IDLE) begin
      s_ct <= {TILE_W{1'b0}};
      s_blk <= 9'd0;
      s_unit_co <= 7'd0;
    end
    if (pick) begin
      s_ring <= loaded_ring;
      s_off <= {(RAM_AW + 1) {1'b0}};
      s_co <= 7'd0;
      s_m <= {(RAM_AW + 1) {1'b0}};
      s_co_last <= resident ? cst_cout - 7'd1 : unit_last_co;
    end
    if (serve_read) begin
      s_off <= s_off + 1'b1;
      if (s_m == k2 - 1'b1) begin
        s_m  <= {(RAM_AW + 1) {1'b0}};
        s_co <= s_co + 7'd1;
      end else begin
        s_m <= s_m + 1'b1;
      end
    end
    if (serve_last) begin
      s_off <= {(RAM_AW + 1) {1'b0}};
      s_co  <= 7'd0;
      s_m   <= {(RAM_AW + 1) {1'b0}};
      if (resident) begin
        if (!s_last_blk) begin
          s_blk <= s_blk + 9'd1;
        end else begin
          s_blk <= 9'd0;
          s_ct  <= s_ct + 1'b1;
        end
      end else if (!s_last_unit) begin
        s_unit_co <= s_unit_co + {2'b00, unit_channels};
      end else if (!s_last_blk) begin
        s_unit_co <= 7'd0;
        s_blk <= s_blk + 9'd1;
      end else begin
        s_unit_co <= 7'd0;
        s_blk <= 9'd0;
        s_ct <= s_ct + 1'b1;
      end
    end
  end

  // register tile
  genvar gr;
  generate
    for (gr = 0; gr < N; gr = gr + 1) begin : g_tile
      localparam [3:0] ROW = gr[3:0];
      always @(posedge clk) begin
        if (tr_ret_valid[0] && tr_ret_row[3:0] == ROW)
          tile_row[{rbuf, ROW[NW-1:0]}] <= ret_data[0+:WORD_W];
        else if (tr_ret_valid[1] && tr_ret_row[7:4] == ROW)
          tile_row[{rbuf, ROW[NW-1:0]}] <= ret_data[WORD_W+:WORD_W];
      end
      always @(posedge clk) begin
        if (drain_write) ram_wdata[gr*16+:16] <= tile_row[{dbuf, ROW[NW-1:0]}][dcol*LANES+:16];
      end
    end
  endgenerate

  // RAM port, serve reads first
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ce <= 1'b0;
      ram_we <= 1'b0;
      rd_stage <= 1'b0;
      kern_push <= 1'b0;
    end else begin
      ram_ce <= drain_write || serve_read;
      ram_we <= drain_write;
      rd_stage <= serve_read;
      kern_push <= rd_stage;
    end
  end

  always @(posedge clk) begin
    ram_addr <= drain_write ? drain_addr : s_ring + s_off[RAM_AW-1:0];
  end

  qn_ram_sp #(
      .AW(RAM_AW),
      .DW(N * 16)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

endmodule
