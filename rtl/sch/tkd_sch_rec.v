module tkd_sch_rec (
    clk,
    rst_n,
    lane_rec_req,
    lane_rec_fields,
    lane_rec_ack,
    sch_dma_rec_valid,
    sch_dma_rec
);

  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"

  localparam L = TKD_LANES;
  localparam S = TKD_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire [L-1:0] lane_rec_req;
  input wire [L*TKD_DR_W-1:0] lane_rec_fields;
  output reg [L-1:0] lane_rec_ack;
  output reg sch_dma_rec_valid;
  output reg [TKD_DR_W-1:0] sch_dma_rec;

  // lowest lane first, one record a cycle
  reg [TKD_LANE_W-1:0] rec_pick;
  integer y;

  always @(*) begin
    rec_pick = {TKD_LANE_W{1'b0}};
    for (y = L - 1; y >= 0; y = y - 1) begin
      if (lane_rec_req[y]) rec_pick = y[TKD_LANE_W-1:0];
    end
    lane_rec_ack = {L{1'b0}};
    if (|lane_rec_req) lane_rec_ack[rec_pick] = 1'b1;
  end

  // the lane puts T0 in the time field, D x FIRST_SEQ is added in two halves
  wire [TKD_DR_W-1:0] rec_picked;
  // log2 D is 8 at dcode 6, one bit wider than dcode
  wire [TKD_DCODE_W:0] rec_dlog;
  wire [39:0] rec_span;
  reg rec_valid_s1;
  reg [TKD_DR_W-1:0] rec_fields_s1;
  reg [32:0] rec_low_s1;
  reg [7:0] rec_high_add_s1;

  assign rec_picked = lane_rec_fields[rec_pick*TKD_DR_W+:TKD_DR_W];
  assign rec_dlog = {1'b0, rec_picked[TKD_DR_DCODE_LSB+:TKD_DCODE_W]} + 4'd2;
  assign rec_span = {8'd0, rec_picked[TKD_DR_FIRST_SEQ_LSB+:S]} << rec_dlog;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_s1 <= 1'b0;
      rec_fields_s1 <= {TKD_DR_W{1'b0}};
      rec_low_s1 <= 33'd0;
      rec_high_add_s1 <= 8'd0;
      sch_dma_rec_valid <= 1'b0;
      sch_dma_rec <= {TKD_DR_W{1'b0}};
    end else begin
      rec_valid_s1 <= |lane_rec_req;
      rec_fields_s1 <= rec_picked;
      rec_low_s1 <= {1'b0, rec_picked[TKD_DR_TIME_LSB+:32]} + {1'b0, rec_span[31:0]};
      rec_high_add_s1 <= rec_span[39:32];
      sch_dma_rec_valid <= rec_valid_s1;
      sch_dma_rec <= rec_fields_s1;
      sch_dma_rec[TKD_DR_TIME_LSB+:32] <= rec_low_s1[31:0];
      sch_dma_rec[TKD_DR_TIME_LSB+32+:32] <= rec_fields_s1[TKD_DR_TIME_LSB+32+:32] + {24'd0, rec_high_add_s1}
                                              + {31'd0, rec_low_s1[32]};
    end
  end

endmodule
