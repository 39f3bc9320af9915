module tkd_car_lag_phase (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_take,
    in_first,
    in_last,
    in_power,
    in_r2,
    in_r4,
    est_angle
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"
  `include "tkd_car_freq_defs.vh"

  localparam POW2_W = 2 * CAR_FREQ_POW_W;
  localparam EXACT_W = POW2_W + 1;
  localparam SUM_W = CAR_OPEN_SUM_W;
  localparam FIRST = 19;
  localparam LAST = 46;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_take;
  input wire in_first;
  input wire in_last;
  input wire [1:0] in_power;
  input wire [POW2_W-1:0] in_r2;
  input wire [POW2_W-1:0] in_r4;
  output wire [TKD_LANES*CAR_ANGLE_W-1:0] est_angle;

  integer i;
  integer s;
  genvar g;

  function [CAR_FREQ_POW_W-1:0] power_round;
    input signed [EXACT_W-1:0] value;
    input integer shift;
    reg signed [EXACT_W:0] sum;
    begin
      sum = ($signed({value[EXACT_W-1], value}) + $signed({{EXACT_W{1'b0}}, 1'b1} << (shift - 1))) >>> shift;
      if (sum > $signed({{EXACT_W - CAR_FREQ_POW_W + 2{1'b0}}, {CAR_FREQ_POW_W - 1{1'b1}}})) begin
        power_round = {1'b0, {CAR_FREQ_POW_W - 1{1'b1}}};
      end else if (sum < $signed({{EXACT_W - CAR_FREQ_POW_W + 2{1'b1}}, {CAR_FREQ_POW_W - 1{1'b0}}})) begin
        power_round = {1'b1, {CAR_FREQ_POW_W - 1{1'b0}}};
      end else begin
        power_round = sum[CAR_FREQ_POW_W-1:0];
      end
    end
  endfunction

  // side data
  reg [28:FIRST] pipe_take;
  reg [LAST:FIRST] pipe_last;
  reg [28:FIRST] pipe_first;
  reg [TKD_LANE_W-1:0] pipe_lane[FIRST:LAST];
  reg [1:0] pipe_power[FIRST:LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_take <= {28 - FIRST + 1{1'b0}};
      pipe_last <= {LAST - FIRST + 1{1'b0}};
    end else begin
      pipe_take <= {pipe_take[27:FIRST], in_valid && in_take};
      pipe_last <= {pipe_last[LAST-1:FIRST], in_valid && in_take && in_last};
    end
  end

  always @(posedge clk) begin
    pipe_first[FIRST] <= in_first;
    pipe_lane[FIRST]  <= in_lane;
    pipe_power[FIRST] <= in_power;
    for (i = FIRST + 1; i <= 28; i = i + 1) begin
      pipe_first[i] <= pipe_first[i-1];
    end
    for (i = FIRST + 1; i <= LAST; i = i + 1) begin
      pipe_lane[i]  <= pipe_lane[i-1];
      pipe_power[i] <= pipe_power[i-1];
    end
  end

  // eighth power as the square of r4
  wire signed [CAR_FREQ_POW_W-1:0] r4_re = in_r4[0+:CAR_FREQ_POW_W];
  wire signed [CAR_FREQ_POW_W-1:0] r4_im = in_r4[CAR_FREQ_POW_W+:CAR_FREQ_POW_W];
  reg signed [POW2_W-1:0] sq_re_s25;
  reg signed [POW2_W-1:0] sq_im_s25;
  reg signed [POW2_W-1:0] sq_cross_s25;
  reg signed [EXACT_W-1:0] r8_re_s26;
  reg signed [EXACT_W-1:0] r8_im_s26;
  reg [POW2_W-1:0] r8_s27;
  reg [POW2_W-1:0] r2_pipe[22:27];
  reg [POW2_W-1:0] r4_pipe[25:27];

  always @(posedge clk) begin
    sq_re_s25 <= r4_re * r4_re;
    sq_im_s25 <= r4_im * r4_im;
    sq_cross_s25 <= r4_re * r4_im;
    r8_re_s26 <= {sq_re_s25[POW2_W-1], sq_re_s25} - {sq_im_s25[POW2_W-1], sq_im_s25};
    r8_im_s26 <= {sq_cross_s25, 1'b0};
    r8_s27 <= {power_round(r8_im_s26, 10), power_round(r8_re_s26, 10)};
    r2_pipe[22] <= in_r2;
    r4_pipe[25] <= in_r4;
    for (i = 23; i <= 27; i = i + 1) begin
      r2_pipe[i] <= r2_pipe[i-1];
    end
    for (i = 26; i <= 27; i = i + 1) begin
      r4_pipe[i] <= r4_pipe[i-1];
    end
  end

  // power of the class
  reg [POW2_W-1:0] term_s28;

  always @(posedge clk) begin
    case (pipe_power[27])
      CAR_OPEN_POWER2: term_s28 <= r2_pipe[27];
      CAR_OPEN_POWER8: term_s28 <= r8_s27;
      default: term_s28 <= r4_pipe[27];
    endcase
  end

  // window sums in flip-flops, restarted by the first symbol of the window
  reg [2*SUM_W-1:0] open_sum[0:TKD_LANES-1];
  wire [2*SUM_W-1:0] sum_base = pipe_first[28] ? {2 * SUM_W{1'b0}} : open_sum[pipe_lane[28]];
  wire [SUM_W-1:0] sum_re = sum_base[0+:SUM_W]
                          + {{SUM_W - CAR_FREQ_POW_W{term_s28[CAR_FREQ_POW_W-1]}}, term_s28[0+:CAR_FREQ_POW_W]};
  wire [SUM_W-1:0] sum_im = sum_base[SUM_W+:SUM_W]
                          + {{SUM_W - CAR_FREQ_POW_W{term_s28[POW2_W-1]}}, term_s28[CAR_FREQ_POW_W+:CAR_FREQ_POW_W]};
  reg [2*SUM_W-1:0] sum_s29;

  always @(posedge clk) begin
    if (pipe_take[28]) begin
      open_sum[pipe_lane[28]] <= {sum_im, sum_re};
    end
    sum_s29 <= {sum_im, sum_re};
  end

  // least shift that puts both parts in 16 bits
  wire [SUM_W-1:0] part_re = sum_s29[0+:SUM_W];
  wire [SUM_W-1:0] part_im = sum_s29[SUM_W+:SUM_W];
  localparam SHIFTS = SUM_W - CAR_FREQ_POW_W;
  wire [SHIFTS-1:0] fits;
  reg [CAR_OPEN_SHIFT_W-1:0] shift_s29;
  reg [CAR_OPEN_SHIFT_W-1:0] shift_s30;
  reg [2*SUM_W-1:0] sum_s30;

  generate
    for (g = 0; g < SHIFTS; g = g + 1) begin : g_fit
      assign fits[g] = (part_re[SUM_W-1:CAR_FREQ_POW_W-1+g] == {SHIFTS + 1 - g{part_re[SUM_W-1]}})
                     && (part_im[SUM_W-1:CAR_FREQ_POW_W-1+g] == {SHIFTS + 1 - g{part_im[SUM_W-1]}});
    end
  endgenerate

  always @(*) begin
    shift_s29 = SHIFTS[CAR_OPEN_SHIFT_W-1:0];
    for (s = SHIFTS - 1; s >= 0; s = s - 1) begin
      if (fits[s]) begin
        shift_s29 = s[CAR_OPEN_SHIFT_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    shift_s30 <= shift_s29;
    sum_s30   <= sum_s29;
  end

  wire signed [SUM_W-1:0] wide_re = sum_s30[0+:SUM_W];
  wire signed [SUM_W-1:0] wide_im = sum_s30[SUM_W+:SUM_W];
  wire signed [SUM_W-1:0] narrow_re = wide_re >>> shift_s30;
  wire signed [SUM_W-1:0] narrow_im = wide_im >>> shift_s30;
  reg [TKD_CPX_W-1:0] vector_s31;

  // shifted parts above bit 15 are copies of the sign
  wire shift_unused = ^{narrow_re[SUM_W-1:CAR_FREQ_POW_W], narrow_im[SUM_W-1:CAR_FREQ_POW_W]};

  always @(posedge clk) begin
    vector_s31 <= {narrow_im[CAR_FREQ_POW_W-1:0], narrow_re[CAR_FREQ_POW_W-1:0]};
  end

  // angle at t + 46, less the half turn of the mean of s^4
  wire [CAR_ANGLE_W-1:0] angle_s46;
  reg  [CAR_ANGLE_W-1:0] out_angle [0:TKD_LANES-1];

  tkd_car_cordic u_cordic (
      .clk(clk),
      .in_x(vector_s31),
      .out_angle(angle_s46)
  );

  always @(posedge clk) begin
    if (pipe_last[LAST]) begin
      out_angle[pipe_lane[LAST]] <= (pipe_power[LAST] == CAR_OPEN_POWER4) ? angle_s46 - 16'h8000 : angle_s46;
    end
  end

  generate
    for (g = 0; g < TKD_LANES; g = g + 1) begin : g_out
      assign est_angle[g*CAR_ANGLE_W+:CAR_ANGLE_W] = out_angle[g];
    end
  endgenerate

endmodule
