module tkd_car_points (
    clk,
    in_cls,
    in_r1,
    in_r2,
    in_r3,
    out_values,
    out_squares
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire [TKD_CLS_W-1:0] in_cls;
  input wire [CAR_RADIUS_W-1:0] in_r1;
  input wire [CAR_RADIUS_W-1:0] in_r2;
  input wire [CAR_RADIUS_W-1:0] in_r3;
  output wire [CAR_VALUES*TKD_SMP_W-1:0] out_values;
  output wire [CAR_VALUES*2*TKD_SMP_W-1:0] out_squares;

  integer k;

  // coordinate values, two cycles
  wire [CAR_VALUES*TKD_SMP_W-1:0] pts_values_s2;
  reg signed [TKD_SMP_W-1:0] pts_value_s2[0:CAR_VALUES-1];

  tkd_point_values #(
      .VALUES  (CAR_VALUES),
      .RADIUS_W(CAR_RADIUS_W),
      .VALUE_W (TKD_SMP_W)
  ) u_values (
      .clk   (clk),
      .cls   (in_cls),
      .r1    (in_r1),
      .r2    (in_r2),
      .r3    (in_r3),
      .values(pts_values_s2)
  );

  always @(*) begin
    for (k = 0; k < CAR_VALUES; k = k + 1) begin
      pts_value_s2[k] = pts_values_s2[TKD_SMP_W*k+:TKD_SMP_W];
    end
  end

  // squares
  reg signed [TKD_SMP_W-1:0] pts_value_s3[0:CAR_VALUES-1];
  reg [2*TKD_SMP_W-1:0] pts_square_s3[0:CAR_VALUES-1];

  always @(posedge clk) begin
    for (k = 0; k < CAR_VALUES; k = k + 1) begin
      pts_value_s3[k] <= pts_value_s2[k];
      pts_square_s3[k] <= pts_value_s2[k] * pts_value_s2[k];
    end
  end

  genvar v;
  generate
    for (v = 0; v < CAR_VALUES; v = v + 1) begin : g_out
      assign out_values[TKD_SMP_W*v+:TKD_SMP_W] = pts_value_s3[v];
      assign out_squares[2*TKD_SMP_W*v+:2*TKD_SMP_W] = pts_square_s3[v];
    end
  endgenerate

endmodule
