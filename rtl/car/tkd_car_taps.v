module tkd_car_taps (
    clk,
    scale_lane,
    scale_gain,
    write_valid,
    write_lane,
    write_first,
    write_decide,
    write_apply,
    write_delta,
    out_coef,
    noise_lane,
    noise_coef
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam TAPS_W = CAR_TAPS * 2 * CAR_TAP_W;
  localparam COEF_W = CAR_TAPS * 2 * CAR_COEF_W;

  input wire clk;
  input wire [TKD_LANE_W-1:0] scale_lane;
  input wire [CAR_GAIN_W-1:0] scale_gain;
  input wire write_valid;
  input wire [TKD_LANE_W-1:0] write_lane;
  input wire write_first;
  input wire write_decide;
  input wire write_apply;
  input wire [CAR_TAPS*2*CAR_PROD_W-1:0] write_delta;
  output reg [COEF_W-1:0] out_coef;
  input wire [TKD_LANE_W-1:0] noise_lane;
  output reg [COEF_W-1:0] noise_coef;

  integer n;

  // F(n) in Q4.28 per part
  reg [TAPS_W-1:0] tap_value[0:TKD_LANES-1];

  // c4: tap gain products at a class decision
  reg signed [CAR_COEF_W+CAR_GAIN_W:0] c5_scaled[0:2*CAR_TAPS-1];

  // The taps are read one stage before the tap write. The only write that can
  // land in between is the start state of an epoch, so that one is forwarded.
  reg [TAPS_W-1:0] c4_taps;

  always @(*) begin
    c4_taps = tap_value[scale_lane];
    if (write_valid && write_first && write_lane == scale_lane) begin
      c4_taps = {TAPS_W{1'b0}};
      c4_taps[2*CAR_TAP_W*CAR_TAP_CENTER+:CAR_TAP_W] = CAR_TAP_START;
    end
  end

  always @(posedge clk) begin
    for (n = 0; n < 2 * CAR_TAPS; n = n + 1) begin
      c5_scaled[n] <= $signed(c4_taps[CAR_TAP_W*n+CAR_TAP_W-CAR_COEF_W+:CAR_COEF_W])
                    * $signed({1'b0, scale_gain});
    end
  end

  // c5: start taps, gain scaling or update
  reg tap_write;
  reg [TAPS_W-1:0] c5_taps;
  reg [COEF_W-1:0] c5_coef;
  reg signed [CAR_TAP_W+1:0] tap_sum;
  reg signed [CAR_COEF_W+CAR_GAIN_W-13:0] scaled_shift;
  reg signed [CAR_COEF_W-1:0] scaled_coef;

  always @(*) begin
    c5_taps = tap_value[write_lane];
    tap_write = 1'b0;
    c5_coef = {COEF_W{1'b0}};
    tap_sum = {CAR_TAP_W + 2{1'b0}};
    scaled_shift = {CAR_COEF_W + CAR_GAIN_W - 12{1'b0}};
    scaled_coef = {CAR_COEF_W{1'b0}};
    if (write_first) begin
      c5_taps = {TAPS_W{1'b0}};
      c5_taps[2*CAR_TAP_W*CAR_TAP_CENTER+:CAR_TAP_W] = CAR_TAP_START;
      tap_write = 1'b1;
    end else if (write_decide) begin
      for (n = 0; n < 2 * CAR_TAPS; n = n + 1) begin
        scaled_shift = $signed({c5_scaled[n][CAR_COEF_W+CAR_GAIN_W], c5_scaled[n][CAR_COEF_W+CAR_GAIN_W:14]})
                     + $signed({{CAR_COEF_W + CAR_GAIN_W - 13{1'b0}}, c5_scaled[n][13]});
        if (scaled_shift > 32767) begin
          scaled_coef = 16'sh7fff;
        end else if (scaled_shift < -32768) begin
          scaled_coef = 16'sh8000;
        end else begin
          scaled_coef = scaled_shift[CAR_COEF_W-1:0];
        end
        c5_taps[CAR_TAP_W*n+:CAR_TAP_W] = {scaled_coef, {CAR_TAP_W - CAR_COEF_W{1'b0}}};
      end
      tap_write = 1'b1;
    end else if (write_apply) begin
      for (n = 0; n < 2 * CAR_TAPS; n = n + 1) begin
        tap_sum = $signed({{2{c5_taps[CAR_TAP_W*n+CAR_TAP_W-1]}}, c5_taps[CAR_TAP_W*n+:CAR_TAP_W]})
                + $signed({write_delta[CAR_PROD_W*n+CAR_PROD_W-1], write_delta[CAR_PROD_W*n+:CAR_PROD_W]});
        if (tap_sum > $signed({3'b000, {CAR_TAP_W - 1{1'b1}}})) begin
          c5_taps[CAR_TAP_W*n+:CAR_TAP_W] = {1'b0, {CAR_TAP_W - 1{1'b1}}};
        end else if (tap_sum < -$signed({3'b001, {CAR_TAP_W - 1{1'b0}}})) begin
          c5_taps[CAR_TAP_W*n+:CAR_TAP_W] = {1'b1, {CAR_TAP_W - 1{1'b0}}};
        end else begin
          c5_taps[CAR_TAP_W*n+:CAR_TAP_W] = tap_sum[CAR_TAP_W-1:0];
        end
      end
      tap_write = 1'b1;
    end
    for (n = 0; n < 2 * CAR_TAPS; n = n + 1) begin
      c5_coef[CAR_COEF_W*n+:CAR_COEF_W] = c5_taps[CAR_TAP_W*n+CAR_TAP_W-CAR_COEF_W+:CAR_COEF_W];
    end
  end

  always @(posedge clk) begin
    if (write_valid && tap_write) begin
      tap_value[write_lane] <= c5_taps;
    end
    out_coef <= c5_coef;
  end

  // held taps for the noise gain engine
  always @(*) begin
    for (n = 0; n < 2 * CAR_TAPS; n = n + 1) begin
      noise_coef[CAR_COEF_W*n+:CAR_COEF_W] =
          tap_value[noise_lane][CAR_TAP_W*n+CAR_TAP_W-CAR_COEF_W+:CAR_COEF_W];
    end
  end

endmodule
