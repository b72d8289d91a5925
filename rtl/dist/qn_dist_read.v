// Read ports DIST_A0 and DIST_A1, shared by the three sequencers of the distributor.
// Only one sequencer requests a port at a time, so the requests are merged by OR. At each grant we
// record the owner of the port and carry the record through the read latency of the scratchpad,
// and the returning valid goes to the sequencer the record names. The record also carries the read
// tags of all three sequencers, which get them back beside the returned words. The weight-gradient
// sequencer records its empty-word markers here as well.
module qn_dist_read #(
    parameter integer AW = 13,
    parameter integer WG_TAG_W = 11,
    parameter integer FC_TAG_W = 7,
    parameter integer CONV_TAG_W = 13
) (
    input wire clk,
    input wire rst_n,

    // sequencer requests
    input wire [             1:0] conv_rd_req,
    input wire [        2*AW-1:0] conv_rd_addr,
    input wire [2*CONV_TAG_W-1:0] conv_rd_tag,
    input wire [             1:0] wgrad_rd_req,
    input wire [        2*AW-1:0] wgrad_rd_addr,
    input wire [             1:0] fc_rd_req,
    input wire [        2*AW-1:0] fc_rd_addr,
    input wire [  2*FC_TAG_W-1:0] fc_rd_tag,

    // weight-gradient items leaving the port registers, reads at their grant and markers
    input wire [           1:0] wgrad_issue,
    input wire [2*WG_TAG_W-1:0] wgrad_rd_tag,

    // scratchpad
    output wire [     1:0] dist_spad_rd_req,
    output wire [2*AW-1:0] dist_spad_rd_addr,
    input  wire [     1:0] spad_dist_rd_gnt,
    input  wire [     1:0] spad_dist_rd_valid,

    // grants and returns per sequencer
    output wire [1:0] conv_rd_gnt,
    output wire [1:0] wgrad_rd_gnt,
    output wire [1:0] fc_rd_gnt,
    output wire [1:0] conv_ret_valid,
    output wire [2*CONV_TAG_W-1:0] conv_ret_tag,
    output wire [1:0] wgrad_ret_valid,
    output wire [1:0] fc_ret_valid,
    output wire [2*FC_TAG_W-1:0] fc_ret_tag,
    output wire [1:0] wgrad_ret_item,
    output wire [2*WG_TAG_W-1:0] wgrad_ret_tag,

    // reads granted and not yet returned
    output reg conv_in_flight,
    output reg fc_in_flight
);

  `include "qn_params.vh"

  localparam integer OWNER_W = 2;
  localparam [OWNER_W-1:0] OWNER_NONE = 0;
  localparam [OWNER_W-1:0] OWNER_CONV = 1;
  localparam [OWNER_W-1:0] OWNER_WGRAD = 2;
  localparam [OWNER_W-1:0] OWNER_FC = 3;

  // Request merge. Only one sequencer uses a port at a time, but the address mux and the owner
  // record both rank weight-gradient over fully connected over convolution so they cannot disagree.
  assign dist_spad_rd_req = conv_rd_req | wgrad_rd_req | fc_rd_req;

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_port
      assign dist_spad_rd_addr[p*AW+:AW] = wgrad_rd_req[p] ? wgrad_rd_addr[p*AW+:AW] :
          fc_rd_req[p] ? fc_rd_addr[p*AW+:AW] : conv_rd_addr[p*AW+:AW];
    end
  endgenerate

  assign conv_rd_gnt  = spad_dist_rd_gnt & conv_rd_req;
  assign wgrad_rd_gnt = spad_dist_rd_gnt & wgrad_rd_req;
  assign fc_rd_gnt    = spad_dist_rd_gnt & fc_rd_req;

  // grant record
  reg [2*OWNER_W-1:0] grant_record[0:QN_SPAD_RD_LAT-1];
  reg [2*OWNER_W-1:0] grant_owner;
  integer q;
  integer stage;
  integer tag_stage;
  integer flight_stage;
  integer flight_port;

  always @(*) begin
    for (q = 0; q < 2; q = q + 1) begin
      if (wgrad_issue[q]) grant_owner[q*OWNER_W+:OWNER_W] = OWNER_WGRAD;
      else if (fc_rd_gnt[q]) grant_owner[q*OWNER_W+:OWNER_W] = OWNER_FC;
      else if (conv_rd_gnt[q]) grant_owner[q*OWNER_W+:OWNER_W] = OWNER_CONV;
      else grant_owner[q*OWNER_W+:OWNER_W] = OWNER_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < QN_SPAD_RD_LAT; stage = stage + 1)
      grant_record[stage] <= {(2 * OWNER_W) {1'b0}};
    end else begin
      grant_record[0] <= grant_owner;
      for (stage = 1; stage < QN_SPAD_RD_LAT; stage = stage + 1)
      grant_record[stage] <= grant_record[stage-1];
    end
  end

  // Tags are taken every cycle without looking at the grant, to keep the grant off their path. Each
  // sequencer has its own field and reads it only on a return the owner record gives it.
  localparam integer TAG_RECORD_W = 2 * CONV_TAG_W + 2 * WG_TAG_W + 2 * FC_TAG_W;

  reg [TAG_RECORD_W-1:0] tag_record[0:QN_SPAD_RD_LAT-1];

  always @(posedge clk) begin
    tag_record[0] <= {conv_rd_tag, wgrad_rd_tag, fc_rd_tag};
    for (tag_stage = 1; tag_stage < QN_SPAD_RD_LAT; tag_stage = tag_stage + 1)
    tag_record[tag_stage] <= tag_record[tag_stage-1];
  end

  assign fc_ret_tag = tag_record[QN_SPAD_RD_LAT-1][0+:2*FC_TAG_W];
  assign wgrad_ret_tag = tag_record[QN_SPAD_RD_LAT-1][2*FC_TAG_W+:2*WG_TAG_W];
  assign conv_ret_tag = tag_record[QN_SPAD_RD_LAT-1][2*FC_TAG_W+2*WG_TAG_W+:2*CONV_TAG_W];

  // return steering
  wire [2*OWNER_W-1:0] return_owner = grant_record[QN_SPAD_RD_LAT-1];

  generate
    for (p = 0; p < 2; p = p + 1) begin : g_return
      assign conv_ret_valid[p] = spad_dist_rd_valid[p] &&
          (return_owner[p*OWNER_W+:OWNER_W] == OWNER_CONV);
      assign wgrad_ret_item[p] = (return_owner[p*OWNER_W+:OWNER_W] == OWNER_WGRAD);
      assign wgrad_ret_valid[p] = spad_dist_rd_valid[p] && wgrad_ret_item[p];
      assign fc_ret_valid[p] = spad_dist_rd_valid[p] &&
          (return_owner[p*OWNER_W+:OWNER_W] == OWNER_FC);
    end
  endgenerate

  // The last stage counts too, so a sequencer stays in flight through the cycle of its last return.
  always @(*) begin
    conv_in_flight = 1'b0;
    fc_in_flight   = 1'b0;
    for (flight_stage = 0; flight_stage < QN_SPAD_RD_LAT; flight_stage = flight_stage + 1) begin
      for (flight_port = 0; flight_port < 2; flight_port = flight_port + 1) begin
        case (grant_record[flight_stage][flight_port*OWNER_W+:OWNER_W])
          OWNER_CONV: conv_in_flight = 1'b1;
          OWNER_FC: fc_in_flight = 1'b1;
          default: ;
        endcase
      end
    end
  end

endmodule
