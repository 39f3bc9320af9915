module tkd_car_rotate (
    clk,
    rst_n,
    in_valid,
    in_phase,
    in_x,
    out_valid,
    out_x,
    out_cos,
    out_sin
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam STAGES = 5;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [CAR_PHASE_W-1:0] in_phase;
  input wire [TKD_CPX_W-1:0] in_x;
  output wire out_valid;
  output reg [TKD_CPX_W-1:0] out_x;
  output reg [TKD_SMP_W-1:0] out_cos;
  output reg [TKD_SMP_W-1:0] out_sin;

  reg [STAGES:1] rot_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_valid <= {STAGES{1'b0}};
    end else begin
      rot_valid <= {rot_valid[STAGES-1:1], in_valid};
    end
  end

  assign out_valid = rot_valid[STAGES];

  // table address
  // the index is folded into the lower half of the table
  reg [8:0] rot_lower_s1;
  reg rot_upper_s1;
  reg [1:0] rot_quadrant_s1;
  reg [TKD_CPX_W-1:0] rot_x_s1;

  always @(posedge clk) begin
    rot_lower_s1 <= in_phase[29] ? ~in_phase[28:20] : in_phase[28:20];
    rot_upper_s1 <= in_phase[29];
    rot_quadrant_s1 <= in_phase[31:30];
    rot_x_s1 <= in_x;
  end

  // table output, one lower-half and one upper-half copy
  wire [14:0] rot_lower;
  wire [14:0] rot_upper;
  wire [14:0] rot_direct = rot_upper_s1 ? rot_upper : rot_lower;
  wire [14:0] rot_mirror = rot_upper_s1 ? rot_lower : rot_upper;

  tkd_cos_rom u_rom_lower (
      .index({1'b0, rot_lower_s1}),
      .value(rot_lower)
  );

  tkd_cos_rom u_rom_upper (
      .index({1'b1, ~rot_lower_s1}),
      .value(rot_upper)
  );

  reg signed [TKD_SMP_W-1:0] rot_cos_s2;
  reg signed [TKD_SMP_W-1:0] rot_sin_s2;
  reg [TKD_CPX_W-1:0] rot_x_s2;

  always @(posedge clk) begin
    case (rot_quadrant_s1)
      2'd0: begin
        rot_cos_s2 <= {1'b0, rot_direct};
        rot_sin_s2 <= {1'b0, rot_mirror};
      end
      2'd1: begin
        rot_cos_s2 <= -$signed({1'b0, rot_mirror});
        rot_sin_s2 <= {1'b0, rot_direct};
      end
      2'd2: begin
        rot_cos_s2 <= -$signed({1'b0, rot_direct});
        rot_sin_s2 <= -$signed({1'b0, rot_mirror});
      end
      default: begin
        rot_cos_s2 <= {1'b0, rot_mirror};
        rot_sin_s2 <= -$signed({1'b0, rot_direct});
      end
    endcase
    rot_x_s2 <= rot_x_s1;
  end

  // products
  reg signed [2*TKD_SMP_W+1:0] rot_re_cos_s3;
  reg signed [2*TKD_SMP_W+1:0] rot_im_sin_s3;
  reg signed [2*TKD_SMP_W+1:0] rot_im_cos_s3;
  reg signed [2*TKD_SMP_W+1:0] rot_re_sin_s3;
  reg signed [TKD_SMP_W-1:0] rot_cos_s3;
  reg signed [TKD_SMP_W-1:0] rot_sin_s3;

  always @(posedge clk) begin
    rot_re_cos_s3 <= $signed(rot_x_s2[TKD_SMP_W-1:0]) * rot_cos_s2;
    rot_im_sin_s3 <= $signed(rot_x_s2[TKD_CPX_W-1:TKD_SMP_W]) * rot_sin_s2;
    rot_im_cos_s3 <= $signed(rot_x_s2[TKD_CPX_W-1:TKD_SMP_W]) * rot_cos_s2;
    rot_re_sin_s3 <= $signed(rot_x_s2[TKD_SMP_W-1:0]) * rot_sin_s2;
    rot_cos_s3 <= rot_cos_s2;
    rot_sin_s3 <= rot_sin_s2;
  end

  // sums with the rounding constant
  reg signed [2*TKD_SMP_W+1:0] rot_re_s4;
  reg signed [2*TKD_SMP_W+1:0] rot_im_s4;
  reg signed [TKD_SMP_W-1:0] rot_cos_s4;
  reg signed [TKD_SMP_W-1:0] rot_sin_s4;

  always @(posedge clk) begin
    rot_re_s4 <= rot_re_cos_s3 + rot_im_sin_s3 + (1 << 14);
    rot_im_s4 <= rot_im_cos_s3 - rot_re_sin_s3 + (1 << 14);
    rot_cos_s4 <= rot_cos_s3;
    rot_sin_s4 <= rot_sin_s3;
  end

  // shift and saturate
  function [TKD_SMP_W-1:0] sat_shift15;
    input signed [2*TKD_SMP_W+1:15] sum;
    reg signed [2*TKD_SMP_W-14:0] shifted;
    begin
      shifted = sum;
      if (shifted > 32767) begin
        sat_shift15 = 16'h7fff;
      end else if (shifted < -32768) begin
        sat_shift15 = 16'h8000;
      end else begin
        sat_shift15 = shifted[TKD_SMP_W-1:0];
      end
    end
  endfunction

  wire rotate_unused = ^{in_phase[19:0], rot_re_s4[14:0], rot_im_s4[14:0]};

  always @(posedge clk) begin
    out_x <= {sat_shift15(rot_im_s4[2*TKD_SMP_W+1:15]), sat_shift15(rot_re_s4[2*TKD_SMP_W+1:15])};
    out_cos <= rot_cos_s4;
    out_sin <= rot_sin_s4;
  end

endmodule
