module tkd_car_cover_chk #(
    parameter int LANES = 8,
    parameter int HALF_W = 75,
    parameter int SYMBOL_W = 85
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tim_car_valid,
    input logic [   HALF_W-1:0] tim_car_token,
    input logic [ LANES*4-1:0]  sch_car_cls,
    input logic                 car_sym_valid,
    input logic [ SYMBOL_W-1:0] car_sym_token
);

  localparam int LANE_W = $clog2(LANES);
  localparam int HALF_EPOCH_LSB = 64;
  localparam int HALF_LANE_LSB = 68;
  localparam int HALF_FLAG_LSB = HALF_LANE_LSB + LANE_W;
  localparam int SYMBOL_CLS_LSB = 38;
  localparam int SYMBOL_FLAG_LSB = 78 + LANE_W;
  localparam int FLAG_ACQ = 0;
  localparam int FLAG_BOUNDARY = 1;
  localparam int FLAG_BLOCK = 2;
  localparam logic [3:0] CLS_NONE = 4'd0;
  localparam logic [3:0] CLS_BPSK = 4'd1;
  localparam logic [3:0] CLS_64QAM = 4'd7;
  localparam logic [3:0] CLS_REJECT = 4'd15;

  logic [LANE_W-1:0] lane;
  logic [       3:0] epoch;
  logic [       3:0] cls;
  logic              fresh;
  logic              decide;
  logic [       3:0] symbol_cls;

  // HOLD runs from a BLOCK token to the token after the next boundary, where the class is applied
  logic [ LANES-1:0] live;
  logic [ LANES-1:0] hold;
  logic [ LANES-1:0] boundary;
  logic [       3:0] lane_epoch[LANES];

  assign lane = tim_car_token[HALF_LANE_LSB+:LANE_W];
  assign epoch = tim_car_token[HALF_EPOCH_LSB+:4];
  assign cls = sch_car_cls[lane*4+:4];
  assign fresh = !live[lane] || lane_epoch[lane] != epoch;
  assign decide = tim_car_valid && !fresh && hold[lane] && boundary[lane];
  assign symbol_cls = car_sym_token[SYMBOL_CLS_LSB+:4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      hold <= '0;
      boundary <= '0;
    end else if (tim_car_valid) begin
      live[lane] <= 1'b1;
      lane_epoch[lane] <= epoch;
      if (fresh || decide) begin
        hold[lane] <= 1'b0;
        boundary[lane] <= 1'b0;
      end
      if (tim_car_token[HALF_FLAG_LSB+FLAG_BLOCK]) hold[lane] <= 1'b1;
      if ((hold[lane] && !fresh && !decide) || tim_car_token[HALF_FLAG_LSB+FLAG_BLOCK])
        boundary[lane] <= tim_car_token[HALF_FLAG_LSB+FLAG_BOUNDARY];
    end
  end

  // modes
  c_car_mode_acq :
  cover property (@(posedge clk) disable iff (!rst_n) car_sym_valid && car_sym_token[SYMBOL_FLAG_LSB+FLAG_ACQ]);

  c_car_mode_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      car_sym_valid && !car_sym_token[SYMBOL_FLAG_LSB+FLAG_ACQ] && symbol_cls >= CLS_BPSK && symbol_cls <= CLS_64QAM);

  c_car_mode_hold :
  cover property (@(posedge clk) disable iff (!rst_n) tim_car_valid && !fresh && hold[lane] && !decide);

  // class applied at the boundary
  c_car_boundary_none :
  cover property (@(posedge clk) disable iff (!rst_n) decide && cls == CLS_NONE);

  c_car_boundary_reject :
  cover property (@(posedge clk) disable iff (!rst_n) decide && cls == CLS_REJECT);

endmodule

module tkd_car_apsk_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       issue,
    input logic [4:0] shift
);

  c_car_apsk_shift :
  cover property (@(posedge clk) disable iff (!rst_n) issue && shift != 5'd0);

endmodule

bind tkd_car tkd_car_cover_chk #(
    .LANES(TKD_LANES),
    .HALF_W(TKD_HS_W),
    .SYMBOL_W(TKD_SY_W)
) u_tkd_car_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tim_car_valid(tim_car_valid),
    .tim_car_token(tim_car_token),
    .sch_car_cls(sch_car_cls),
    .car_sym_valid(car_sym_valid),
    .car_sym_token(car_sym_token)
);

bind tkd_car_apsk_est tkd_car_apsk_cover_chk u_tkd_car_apsk_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .issue(est_state == ST_ISSUE),
    .shift(norm_shift)
);
