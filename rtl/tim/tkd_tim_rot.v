module tkd_tim_rot (
    clk,
    rot_valid_s0,
    rot_first_s0,
    rot_lane_s0,
    rot_step_s0,
    rot_re_s0,
    rot_im_s0,
    rot_re_s5,
    rot_im_s5
);

  `include "tkd_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire rot_valid_s0;
  input wire rot_first_s0;
  input wire [TKD_LANE_W-1:0] rot_lane_s0;
  input wire [TKD_NCO_W-1:0] rot_step_s0;
  input wire [TKD_SMP_W-1:0] rot_re_s0;
  input wire [TKD_SMP_W-1:0] rot_im_s0;
  output reg [TKD_SMP_W-1:0] rot_re_s5;
  output reg [TKD_SMP_W-1:0] rot_im_s5;

  // phase per lane, read and written in s0 only
  reg [TKD_NCO_W-1:0] rot_phase[0:TKD_LANES-1];
  wire [TKD_NCO_W-1:0] rot_phase_s0;

  assign rot_phase_s0 = rot_first_s0 ? {TKD_NCO_W{1'b0}} : rot_phase[rot_lane_s0];

  always @(posedge clk) begin
    if (rot_valid_s0) begin
      rot_phase[rot_lane_s0] <= rot_phase_s0 + rot_step_s0;
    end
  end

  // table address
  reg [1:0] rot_quadrant_s1;
  reg [8:0] rot_lower_s1;
  reg rot_upper_s1;
  reg [TKD_SMP_W-1:0] rot_re_s1;
  reg [TKD_SMP_W-1:0] rot_im_s1;

  always @(posedge clk) begin
    rot_quadrant_s1 <= rot_phase_s0[31:30];
    rot_lower_s1 <= rot_phase_s0[29] ? ~rot_phase_s0[28:20] : rot_phase_s0[28:20];
    rot_upper_s1 <= rot_phase_s0[29];
    rot_re_s1 <= rot_re_s0;
    rot_im_s1 <= rot_im_s0;
  end

  // table output and quadrant
  wire [TIM_COS_W-1:0] rot_near_s1;
  wire [TIM_COS_W-1:0] rot_far_s1;
  reg signed [TKD_SMP_W-1:0] rot_cos_s2;
  reg signed [TKD_SMP_W-1:0] rot_sin_s2;
  reg signed [TKD_SMP_W-1:0] rot_re_s2;
  reg signed [TKD_SMP_W-1:0] rot_im_s2;

  wire [TIM_COS_W-1:0] rot_lower_value_s1;
  wire [TIM_COS_W-1:0] rot_upper_value_s1;

  // the near and far index always fall in opposite halves of the table
  tkd_cos_rom u_lower (
      .index({1'b0, rot_lower_s1}),
      .value(rot_lower_value_s1)
  );

  tkd_cos_rom u_upper (
      .index({1'b1, ~rot_lower_s1}),
      .value(rot_upper_value_s1)
  );

  assign rot_near_s1 = rot_upper_s1 ? rot_upper_value_s1 : rot_lower_value_s1;
  assign rot_far_s1 = rot_upper_s1 ? rot_lower_value_s1 : rot_upper_value_s1;

  always @(posedge clk) begin
    case (rot_quadrant_s1)
      2'd0: begin
        rot_cos_s2 <= $signed({1'b0, rot_near_s1});
        rot_sin_s2 <= $signed({1'b0, rot_far_s1});
      end
      2'd1: begin
        rot_cos_s2 <= -$signed({1'b0, rot_far_s1});
        rot_sin_s2 <= $signed({1'b0, rot_near_s1});
      end
      2'd2: begin
        rot_cos_s2 <= -$signed({1'b0, rot_near_s1});
        rot_sin_s2 <= -$signed({1'b0, rot_far_s1});
      end
      default: begin
        rot_cos_s2 <= $signed({1'b0, rot_far_s1});
        rot_sin_s2 <= -$signed({1'b0, rot_near_s1});
      end
    endcase
    rot_re_s2 <= rot_re_s1;
    rot_im_s2 <= rot_im_s1;
  end

  // products
  reg signed [2*TKD_SMP_W-1:0] rot_re_cos_s3;
  reg signed [2*TKD_SMP_W-1:0] rot_im_sin_s3;
  reg signed [2*TKD_SMP_W-1:0] rot_im_cos_s3;
  reg signed [2*TKD_SMP_W-1:0] rot_re_sin_s3;

  always @(posedge clk) begin
    rot_re_cos_s3 <= rot_re_s2 * rot_cos_s2;
    rot_im_sin_s3 <= rot_im_s2 * rot_sin_s2;
    rot_im_cos_s3 <= rot_im_s2 * rot_cos_s2;
    rot_re_sin_s3 <= rot_re_s2 * rot_sin_s2;
  end

  // sums
  reg signed [2*TKD_SMP_W:0] rot_sum_re_s4;
  reg signed [2*TKD_SMP_W:0] rot_sum_im_s4;

  always @(posedge clk) begin
    rot_sum_re_s4 <= {rot_re_cos_s3[2*TKD_SMP_W-1], rot_re_cos_s3}
        + {rot_im_sin_s3[2*TKD_SMP_W-1], rot_im_sin_s3};
    rot_sum_im_s4 <= {rot_im_cos_s3[2*TKD_SMP_W-1], rot_im_cos_s3}
        - {rot_re_sin_s3[2*TKD_SMP_W-1], rot_re_sin_s3};
  end

  // rounding, sat(rnd(x, 15), 16)
  function automatic [TKD_SMP_W-1:0] round15;
    input [2*TKD_SMP_W:14] value;
    reg signed [2*TKD_SMP_W-14:0] rounded;
    begin
      rounded = $signed({value[2*TKD_SMP_W], value[2*TKD_SMP_W:15]}) + $signed({{2 * TKD_SMP_W - 14{1'b0}}, value[14]});
      if (rounded > 19'sd32767) begin
        round15 = 16'h7fff;
      end else if (rounded < -19'sd32768) begin
        round15 = 16'h8000;
      end else begin
        round15 = rounded[TKD_SMP_W-1:0];
      end
    end
  endfunction

  wire rot_unused_fraction;

  assign rot_unused_fraction = ^{rot_sum_re_s4[13:0], rot_sum_im_s4[13:0]};

  always @(posedge clk) begin
    rot_re_s5 <= round15(rot_sum_re_s4[2*TKD_SMP_W:14]);
    rot_im_s5 <= round15(rot_sum_im_s4[2*TKD_SMP_W:14]);
  end

endmodule
