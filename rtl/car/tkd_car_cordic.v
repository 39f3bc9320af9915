module tkd_car_cordic (
    clk,
    in_x,
    out_angle
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire [TKD_CPX_W-1:0] in_x;
  output wire [CAR_ANGLE_W-1:0] out_angle;

  integer i;

  reg signed [CAR_CORDIC_W-1:0] cor_i[0:CAR_CORDIC_STEPS];
  reg signed [CAR_CORDIC_W-1:0] cor_q[0:CAR_CORDIC_STEPS];
  reg [CAR_ANGLE_W-1:0] cor_angle[0:CAR_CORDIC_STEPS];

  wire signed [CAR_CORDIC_W-1:0] in_i = {{CAR_CORDIC_W - TKD_SMP_W{in_x[TKD_SMP_W-1]}}, in_x[TKD_SMP_W-1:0]};
  wire signed [CAR_CORDIC_W-1:0] in_q = {{CAR_CORDIC_W - TKD_SMP_W{in_x[TKD_CPX_W-1]}}, in_x[TKD_CPX_W-1:TKD_SMP_W]};

  // right half plane
  always @(posedge clk) begin
    if (in_i < 0) begin
      cor_i[0] <= -in_i;
      cor_q[0] <= -in_q;
      cor_angle[0] <= 16'h8000;
    end else begin
      cor_i[0] <= in_i;
      cor_q[0] <= in_q;
      cor_angle[0] <= 16'h0000;
    end
  end

  // rotate toward the positive axis, Q = 0 counts as positive
  always @(posedge clk) begin
    for (i = 0; i < CAR_CORDIC_STEPS; i = i + 1) begin
      if (!cor_q[i][CAR_CORDIC_W-1]) begin
        cor_i[i+1] <= cor_i[i] + (cor_q[i] >>> i);
        cor_q[i+1] <= cor_q[i] - (cor_i[i] >>> i);
        cor_angle[i+1] <= cor_angle[i] + CAR_ATAN[CAR_ANGLE_W*i+:CAR_ANGLE_W];
      end else begin
        cor_i[i+1] <= cor_i[i] - (cor_q[i] >>> i);
        cor_q[i+1] <= cor_q[i] + (cor_i[i] >>> i);
        cor_angle[i+1] <= cor_angle[i] - CAR_ATAN[CAR_ANGLE_W*i+:CAR_ANGLE_W];
      end
    end
  end

  wire cordic_unused = ^{cor_i[CAR_CORDIC_STEPS], cor_q[CAR_CORDIC_STEPS]};

  assign out_angle = cor_angle[CAR_CORDIC_STEPS];

endmodule
