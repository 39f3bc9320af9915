module tkd_llr_cover_chk #(
    parameter int LANES = 8,
    parameter int SYMBOL_W = 85,
    parameter int BEAT_W = 138,
    parameter int REQUEST_W = 41
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 car_sym_valid,
    input logic [ SYMBOL_W-1:0] car_sym_token,
    input logic                 llr_dma_valid,
    input logic [   BEAT_W-1:0] llr_dma_beat,
    input logic                 llr_sch_req_valid,
    input logic [REQUEST_W-1:0] llr_sch_req
);

  localparam int LANE_W = $clog2(LANES);
  localparam int SYMBOL_CLS_LSB = 38;
  localparam int SYMBOL_FLAG_LSB = 78 + LANE_W;
  localparam int FLAG_ACQ = 0;
  localparam int BEAT_KIND_LSB = 130;
  localparam int RECORD_SHORT = 106 + 3;
  localparam int REASON_LSB = 36 + LANE_W;
  localparam logic [1:0] REASON_ERROR = 2'd1;
  localparam logic [1:0] REASON_POINTS = 2'd2;

  logic       demodulated;
  logic [3:0] symbol_cls;
  logic [1:0] reason;

  assign symbol_cls = car_sym_token[SYMBOL_CLS_LSB+:4];
  assign reason = llr_sch_req[REASON_LSB+:2];

  // class of a demodulated symbol
  assign demodulated = car_sym_valid && !car_sym_token[SYMBOL_FLAG_LSB+FLAG_ACQ];

  c_llr_class_1 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd1);
  c_llr_class_2 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd2);
  c_llr_class_3 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd3);
  c_llr_class_4 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd4);
  c_llr_class_5 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd5);
  c_llr_class_6 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd6);
  c_llr_class_7 :
  cover property (@(posedge clk) disable iff (!rst_n) demodulated && symbol_cls == 4'd7);

  c_llr_short_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_dma_valid && llr_dma_beat[BEAT_KIND_LSB] && llr_dma_beat[RECORD_SHORT]);

  // reclassification requests
  c_llr_request_error :
  cover property (@(posedge clk) disable iff (!rst_n) llr_sch_req_valid && reason == REASON_ERROR);

  c_llr_request_points :
  cover property (@(posedge clk) disable iff (!rst_n) llr_sch_req_valid && reason == REASON_POINTS);

endmodule

// a symbol whose llrs complete one group and start the next
module tkd_llr_pack_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_discard,
    input logic in_flush,
    input logic pack_complete,
    input logic carry
);

  c_llr_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_discard && !in_flush && pack_complete && carry);

endmodule

bind tkd_llr tkd_llr_cover_chk #(
    .LANES(TKD_LANES),
    .SYMBOL_W(TKD_SY_W),
    .BEAT_W(TKD_LB_W),
    .REQUEST_W(TKD_RQ_W)
) u_tkd_llr_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .car_sym_valid(car_sym_valid),
    .car_sym_token(car_sym_token),
    .llr_dma_valid(llr_dma_valid),
    .llr_dma_beat(llr_dma_beat),
    .llr_sch_req_valid(llr_sch_req_valid),
    .llr_sch_req(llr_sch_req)
);

bind tkd_llr_pack tkd_llr_pack_cover_chk u_tkd_llr_pack_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_discard(in_discard),
    .in_flush(in_flush),
    .pack_complete(pack_complete),
    .carry(|pack_next_fill)
);
