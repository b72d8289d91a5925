// Two writebacks from one reset and one input stream. Copy B sees a free grad flag on every
// discard descriptor, and every output of the two copies must agree in every cycle.
module qn_wb_grad_miter #(
    parameter integer N = 4
) (
    input wire clk,
    input wire rst_n,
    input wire arr_wb_valid,
    input wire [N*32-1:0] arr_wb_data,
    input wire [N-1:0] arr_wb_full,
    input wire arr_wb_b_valid,
    input wire [N*32-1:0] arr_wb_b_data,
    input wire dist_wb_b_valid,
    input wire dist_wb_b_head,
    input wire [12:0] dist_wb_b_base,
    input wire [7:0] dist_wb_b_stride,
    input wire [4:0] dist_wb_b_feats,
    input wire [4:0] dist_wb_b_cols,
    input wire [1:0] dist_wb_b_groups,
    input wire dist_wb_b_fp32,
    input wire dist_wb_b_acc,
    input wire dist_wb_b_last,
    input wire [2:0] dist_wb_b_tag,
    input wire [255:0] dist_wb_b_data,
    input wire dist_wb_desc_valid,
    input wire [12:0] dist_wb_desc_base,
    input wire [12:0] dist_wb_desc_row_stride,
    input wire [12:0] dist_wb_desc_phase_stride,
    input wire dist_wb_desc_fp32,
    input wire [1:0] dist_wb_desc_words,
    input wire [4:0] dist_wb_desc_rows,
    input wire [2:0] dist_wb_desc_phases,
    input wire [4:0] dist_wb_desc_cols,
    input wire [1:0] dist_wb_desc_lane_tile,
    input wire dist_wb_desc_complete,
    input wire dist_wb_desc_combine,
    input wire dist_wb_desc_transpose,
    input wire dist_wb_desc_discard,
    input wire dist_wb_desc_grad,
    input wire dist_wb_desc_last,
    input wire [2:0] dist_wb_desc_tag,
    input wire vec_wb_valid,
    input wire [12:0] vec_wb_addr,
    input wire [255:0] vec_wb_data,
    input wire [1:0] vec_wb_fmt,
    input wire vec_wb_grad,
    input wire vec_wb_last,
    input wire [2:0] vec_wb_tag,
    input wire upd_wb_valid,
    input wire [12:0] upd_wb_addr,
    input wire [255:0] upd_wb_data,
    input wire [1:0] upd_wb_fmt,
    input wire [7:0] upd_wb_ls_exp,
    input wire [2:0] spad_wb_wr_gnt,
    input wire free_grad
);

`ifdef QN_MITER_CHECK
  // The check task frees the flag of the descriptors that are not discarded, so it must fail.
  wire grad_b = dist_wb_desc_discard ? dist_wb_desc_grad : free_grad;
`else
  wire grad_b = dist_wb_desc_discard ? free_grad : dist_wb_desc_grad;
`endif

  // outputs of both copies
  wire [1:0] wb_arr_ready;
  wire [1:0] wb_dist_b_credit;
  wire [1:0] wb_dist_b_word_credit;
  wire [1:0] wb_dist_desc_ready;
  wire [1:0] wb_vec_ready;
  wire [1:0] wb_upd_ready;
  wire [1:0] wb_upd_written;
  wire [1:0] wb_cmd_arr_done;
  wire [2:0] wb_cmd_arr_tag[0:1];
  wire [1:0] wb_cmd_vec_done;
  wire [2:0] wb_cmd_vec_tag[0:1];
  wire [1:0] wb_upd_scr_words[0:1];
  wire [5:0] wb_upd_scr_nonfinite[0:1];
  wire [1:0] wb_upd_scr_overflow;
  wire [2:0] wb_spad_wr_req[0:1];
  wire [3*13-1:0] wb_spad_wr_addr[0:1];
  wire [3*256-1:0] wb_spad_wr_data[0:1];

  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      qn_wb #(
          .N(N)
      ) u_wb (
          .clk                      (clk),
          .rst_n                    (rst_n),
          .arr_wb_valid             (arr_wb_valid),
          .arr_wb_data              (arr_wb_data),
          .arr_wb_full              (arr_wb_full),
          .wb_arr_ready             (wb_arr_ready[copy]),
          .arr_wb_b_valid           (arr_wb_b_valid),
          .arr_wb_b_data            (arr_wb_b_data),
          .dist_wb_b_valid          (dist_wb_b_valid),
          .dist_wb_b_head           (dist_wb_b_head),
          .dist_wb_b_base           (dist_wb_b_base),
          .dist_wb_b_stride         (dist_wb_b_stride),
          .dist_wb_b_feats          (dist_wb_b_feats),
          .dist_wb_b_cols           (dist_wb_b_cols),
          .dist_wb_b_groups         (dist_wb_b_groups),
          .dist_wb_b_fp32           (dist_wb_b_fp32),
          .dist_wb_b_acc            (dist_wb_b_acc),
          .dist_wb_b_last           (dist_wb_b_last),
          .dist_wb_b_tag            (dist_wb_b_tag),
          .dist_wb_b_data           (dist_wb_b_data),
          .wb_dist_b_credit         (wb_dist_b_credit[copy]),
          .wb_dist_b_word_credit    (wb_dist_b_word_credit[copy]),
          .dist_wb_desc_valid       (dist_wb_desc_valid),
          .wb_dist_desc_ready       (wb_dist_desc_ready[copy]),
          .dist_wb_desc_base        (dist_wb_desc_base),
          .dist_wb_desc_row_stride  (dist_wb_desc_row_stride),
          .dist_wb_desc_phase_stride(dist_wb_desc_phase_stride),
          .dist_wb_desc_fp32        (dist_wb_desc_fp32),
          .dist_wb_desc_words       (dist_wb_desc_words),
          .dist_wb_desc_rows        (dist_wb_desc_rows),
          .dist_wb_desc_phases      (dist_wb_desc_phases),
          .dist_wb_desc_cols        (dist_wb_desc_cols),
          .dist_wb_desc_lane_tile   (dist_wb_desc_lane_tile),
          .dist_wb_desc_complete    (dist_wb_desc_complete),
          .dist_wb_desc_combine     (dist_wb_desc_combine),
          .dist_wb_desc_transpose   (dist_wb_desc_transpose),
          .dist_wb_desc_discard     (dist_wb_desc_discard),
          .dist_wb_desc_grad        (copy == 0 ? dist_wb_desc_grad : grad_b),
          .dist_wb_desc_last        (dist_wb_desc_last),
          .dist_wb_desc_tag         (dist_wb_desc_tag),
          .vec_wb_valid             (vec_wb_valid),
          .wb_vec_ready             (wb_vec_ready[copy]),
          .vec_wb_addr              (vec_wb_addr),
          .vec_wb_data              (vec_wb_data),
          .vec_wb_fmt               (vec_wb_fmt),
          .vec_wb_grad              (vec_wb_grad),
          .vec_wb_last              (vec_wb_last),
          .vec_wb_tag               (vec_wb_tag),
          .upd_wb_valid             (upd_wb_valid),
          .wb_upd_ready             (wb_upd_ready[copy]),
          .upd_wb_addr              (upd_wb_addr),
          .upd_wb_data              (upd_wb_data),
          .upd_wb_fmt               (upd_wb_fmt),
          .wb_upd_written           (wb_upd_written[copy]),
          .wb_cmd_arr_done          (wb_cmd_arr_done[copy]),
          .wb_cmd_arr_tag           (wb_cmd_arr_tag[copy]),
          .wb_cmd_vec_done          (wb_cmd_vec_done[copy]),
          .wb_cmd_vec_tag           (wb_cmd_vec_tag[copy]),
          .wb_upd_scr_words         (wb_upd_scr_words[copy]),
          .wb_upd_scr_nonfinite     (wb_upd_scr_nonfinite[copy]),
          .wb_upd_scr_overflow      (wb_upd_scr_overflow[copy]),
          .upd_wb_ls_exp            (upd_wb_ls_exp),
          .wb_spad_wr_req           (wb_spad_wr_req[copy]),
          .wb_spad_wr_addr          (wb_spad_wr_addr[copy]),
          .wb_spad_wr_data          (wb_spad_wr_data[copy]),
          .spad_wb_wr_gnt           (spad_wb_wr_gnt)
      );
    end
  endgenerate

  // both copies start in reset
  reg started = 1'b0;

  always @(posedge clk) started <= 1'b1;

  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // every output but the overflow report
  always @(*) begin
    assert (wb_arr_ready[0] == wb_arr_ready[1]);
    assert (wb_dist_b_credit[0] == wb_dist_b_credit[1]);
    assert (wb_dist_b_word_credit[0] == wb_dist_b_word_credit[1]);
    assert (wb_dist_desc_ready[0] == wb_dist_desc_ready[1]);
    assert (wb_vec_ready[0] == wb_vec_ready[1]);
    assert (wb_upd_ready[0] == wb_upd_ready[1]);
    assert (wb_upd_written[0] == wb_upd_written[1]);
    assert (wb_cmd_arr_done[0] == wb_cmd_arr_done[1]);
    assert (wb_cmd_arr_tag[0] == wb_cmd_arr_tag[1]);
    assert (wb_cmd_vec_done[0] == wb_cmd_vec_done[1]);
    assert (wb_cmd_vec_tag[0] == wb_cmd_vec_tag[1]);
    assert (wb_upd_scr_words[0] == wb_upd_scr_words[1]);
    assert (wb_upd_scr_nonfinite[0] == wb_upd_scr_nonfinite[1]);
    assert (wb_spad_wr_req[0] == wb_spad_wr_req[1]);
    assert (wb_spad_wr_addr[0] == wb_spad_wr_addr[1]);
    assert (wb_spad_wr_data[0] == wb_spad_wr_data[1]);
  end

  // Flag positions in the descriptor queue, the stage metadata and the port entries
  localparam integer TAG_W = 3;
  localparam integer LANE_TILE_W = 2;
  localparam integer LANE_COUNT_W = 5;
  localparam integer INDEX_W = $clog2(N) + 2;
  localparam integer DESC_GRAD = TAG_W + 1;
  localparam integer DESC_DISCARD = TAG_W + 2;
  localparam integer META_GRAD = TAG_W + 1;
  localparam integer META_WRITE = TAG_W + 5 + LANE_TILE_W + LANE_COUNT_W;
  localparam integer WORD_META_W = META_WRITE + 1 + 13;
  localparam integer META_W = WORD_META_W + INDEX_W + 3;
  localparam integer META_TRANSPOSE = META_W - 1;
  localparam integer ENTRY_WORD = 280;
  localparam integer LINES = 4 * N;

  // The overflow report is asserted together with the places the flag passes on its way there.
  // In every place the two copies may hold different flags only for a vector or word that
  // neither writes nor is transposed, and the proof engine needs these as one property.
  wire [1:0] seq_queue_agree;
  wire [3:0] first_track_agree;
  wire [3:0] second_track_agree;
  wire [LINES-1:0] line_agree;
  wire [7:0] port_queue_agree;
  wire [1:0] request_agree;
  wire pack_agree;

  genvar i;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_seq_queue
      assign seq_queue_agree[i] =
          g_copy[0].u_wb.u_seq.u_desc_fifo.storage[i][DESC_DISCARD] ||
          (g_copy[0].u_wb.u_seq.u_desc_fifo.storage[i][DESC_GRAD] ==
           g_copy[1].u_wb.u_seq.u_desc_fifo.storage[i][DESC_GRAD]);
    end
    for (i = 0; i < 4; i = i + 1) begin : g_track
      assign first_track_agree[i] =
          !(g_copy[0].u_wb.u_combine.first_track[i][META_WRITE] ||
            g_copy[0].u_wb.u_combine.first_track[i][META_TRANSPOSE]) ||
          (g_copy[0].u_wb.u_combine.first_track[i][META_GRAD] ==
           g_copy[1].u_wb.u_combine.first_track[i][META_GRAD]);
      assign second_track_agree[i] =
          !(g_copy[0].u_wb.u_combine.second_track[i][META_WRITE] ||
            g_copy[0].u_wb.u_combine.second_track[i][META_TRANSPOSE]) ||
          (g_copy[0].u_wb.u_combine.second_track[i][META_GRAD] ==
           g_copy[1].u_wb.u_combine.second_track[i][META_GRAD]);
    end
    for (i = 0; i < LINES; i = i + 1) begin : g_line
      assign line_agree[i] = g_copy[0].u_wb.u_transpose.line_meta[i*WORD_META_W+META_GRAD] ==
          g_copy[1].u_wb.u_transpose.line_meta[i*WORD_META_W+META_GRAD];
    end
    for (i = 0; i < 4; i = i + 1) begin : g_port_queue
      assign port_queue_agree[i] =
          !g_copy[0].u_wb.g_array_port[0].u_port.u_entry_fifo.storage[i][ENTRY_WORD] ||
          (g_copy[0].u_wb.g_array_port[0].u_port.u_entry_fifo.storage[i][0] ==
           g_copy[1].u_wb.g_array_port[0].u_port.u_entry_fifo.storage[i][0]);
      assign port_queue_agree[4+i] =
          !g_copy[0].u_wb.g_array_port[1].u_port.u_entry_fifo.storage[i][ENTRY_WORD] ||
          (g_copy[0].u_wb.g_array_port[1].u_port.u_entry_fifo.storage[i][0] ==
           g_copy[1].u_wb.g_array_port[1].u_port.u_entry_fifo.storage[i][0]);
    end
    for (i = 0; i < 2; i = i + 1) begin : g_request
      assign request_agree[i] = g_copy[0].u_wb.g_array_port[i].u_port.request_overflow ==
          g_copy[1].u_wb.g_array_port[i].u_port.request_overflow;
    end

    // word stage, and the assembly stage below 16 lanes
    if (N == 16) begin : g_whole
      assign pack_agree = !g_copy[0].u_wb.u_pack.write_lo_s12 ||
          (g_copy[0].u_wb.u_pack.grad_s12 == g_copy[1].u_wb.u_pack.grad_s12);
    end else begin : g_assemble
      assign pack_agree = (!g_copy[0].u_wb.u_pack.write_lo_s12 ||
          (g_copy[0].u_wb.u_pack.grad_s12 == g_copy[1].u_wb.u_pack.grad_s12)) &&
          (!(g_copy[0].u_wb.u_pack.g_assemble.write_lo_s13 ||
             g_copy[0].u_wb.u_pack.g_assemble.write_hi_s13) ||
           (g_copy[0].u_wb.u_pack.g_assemble.grad_s13 ==
            g_copy[1].u_wb.u_pack.g_assemble.grad_s13));
    end
  endgenerate

  wire seq_agree =
      (g_copy[0].u_wb.u_seq.next_desc[DESC_DISCARD] ||
       (g_copy[0].u_wb.u_seq.next_desc[DESC_GRAD] == g_copy[1].u_wb.u_seq.next_desc[DESC_GRAD])) &&
      (g_copy[0].u_wb.u_seq.current_discard ||
       (g_copy[0].u_wb.u_seq.current_grad == g_copy[1].u_wb.u_seq.current_grad)) &&
      (!(g_copy[0].u_wb.u_seq.seq_write_s0 || g_copy[0].u_wb.u_seq.seq_transpose_s0) ||
       (g_copy[0].u_wb.u_seq.seq_grad_s0 == g_copy[1].u_wb.u_seq.seq_grad_s0));

  wire combine_agree =
      (!(g_copy[0].u_wb.u_combine.first_meta_s1[META_WRITE] ||
         g_copy[0].u_wb.u_combine.first_meta_s1[META_TRANSPOSE]) ||
       (g_copy[0].u_wb.u_combine.first_meta_s1[META_GRAD] ==
        g_copy[1].u_wb.u_combine.first_meta_s1[META_GRAD])) &&
      (!(g_copy[0].u_wb.u_combine.second_meta_s6[META_WRITE] ||
         g_copy[0].u_wb.u_combine.second_meta_s6[META_TRANSPOSE]) ||
       (g_copy[0].u_wb.u_combine.second_meta_s6[META_GRAD] ==
        g_copy[1].u_wb.u_combine.second_meta_s6[META_GRAD]));

  wire transpose_agree =
      (g_copy[0].u_wb.u_transpose.read_meta_s1[META_GRAD] ==
       g_copy[1].u_wb.u_transpose.read_meta_s1[META_GRAD]) &&
      (!g_copy[0].u_wb.u_transpose.pass_meta_s1[META_WRITE] ||
       (g_copy[0].u_wb.u_transpose.pass_meta_s1[META_GRAD] ==
        g_copy[1].u_wb.u_transpose.pass_meta_s1[META_GRAD])) &&
      (!g_copy[0].u_wb.u_transpose.out_meta[META_WRITE] ||
       (g_copy[0].u_wb.u_transpose.out_meta[META_GRAD] ==
        g_copy[1].u_wb.u_transpose.out_meta[META_GRAD]));

  wire entry_agree =
      (!g_copy[0].u_wb.u_pack.entry_word[0] ||
       (g_copy[0].u_wb.u_pack.entry_overflow[0] == g_copy[1].u_wb.u_pack.entry_overflow[0])) &&
      (!g_copy[0].u_wb.u_pack.entry_word[1] ||
       (g_copy[0].u_wb.u_pack.entry_overflow[1] == g_copy[1].u_wb.u_pack.entry_overflow[1]));

`ifdef QN_MITER_CHECK
  always @(*) begin
    assert (wb_upd_scr_overflow[0] == wb_upd_scr_overflow[1]);
  end
`else
  always @(*) begin
    assert ((wb_upd_scr_overflow[0] == wb_upd_scr_overflow[1]) && (&seq_queue_agree) && seq_agree &&
            combine_agree && (&first_track_agree) && (&second_track_agree) && (&line_agree) &&
            transpose_agree && pack_agree && entry_agree && (&port_queue_agree) &&
            (&request_agree));
  end
`endif

endmodule
