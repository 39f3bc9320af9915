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

  // ring products
  reg [2*CAR_RADIUS_W-1:0] pts_ring_s1[0:CAR_RING_PRODS-1];
  reg [TKD_CLS_W-1:0] pts_cls_s1;

  always @(posedge clk) begin
    pts_ring_s1[0] <= in_r1 * CAR_U_C45;
    pts_ring_s1[1] <= in_r2 * CAR_U_C15;
    pts_ring_s1[2] <= in_r2 * CAR_U_C45;
    pts_ring_s1[3] <= in_r2 * CAR_U_C75;
    pts_ring_s1[4] <= in_r3 * CAR_U_C0;
    pts_ring_s1[5] <= in_r3 * CAR_U_C22;
    pts_ring_s1[6] <= in_r3 * CAR_U_C45;
    pts_ring_s1[7] <= in_r3 * CAR_U_C67;
    pts_cls_s1 <= in_cls;
  end

  // coordinate values, the ring products are non-negative
  function signed [TKD_SMP_W-1:0] round_pos;
    input [2*CAR_RADIUS_W-1:14] product;
    reg [2*CAR_RADIUS_W-15:0] sum;
    begin
      sum = {1'b0, product[2*CAR_RADIUS_W-1:15]} + {17'd0, product[14]};
      if (|sum[2*CAR_RADIUS_W-15:15]) begin
        round_pos = 16'sh7fff;
      end else begin
        round_pos = sum[15:0];
      end
    end
  endfunction

  function signed [TKD_SMP_W-1:0] round_neg;
    input [2*CAR_RADIUS_W-1:0] product;
    reg signed [2*CAR_RADIUS_W+1:0] sum;
    begin
      sum = (1 << 14) - $signed({2'b00, product});
      if (sum < -(34'sd1 <<< 30)) begin
        round_neg = 16'sh8000;
      end else begin
        round_neg = sum[30:15];
      end
    end
  endfunction

  reg signed [TKD_SMP_W-1:0] pts_value[0:CAR_VALUES-1];
  reg signed [TKD_SMP_W-1:0] pts_value_s2[0:CAR_VALUES-1];

  always @(*) begin
    for (k = 0; k < CAR_VALUES; k = k + 1) begin
      pts_value[k] = 16'sd0;
    end
    case (pts_cls_s1)
      TKD_CLS_BPSK: begin
        pts_value[1] = 16'sd16384;
        pts_value[2] = -16'sd16384;
      end
      TKD_CLS_QPSK: begin
        pts_value[1] = 16'sd11585;
        pts_value[2] = -16'sd11585;
      end
      TKD_CLS_8PSK: begin
        pts_value[1] = 16'sd16384;
        pts_value[2] = -16'sd16384;
        pts_value[3] = 16'sd11585;
        pts_value[4] = -16'sd11585;
      end
      TKD_CLS_16QAM: begin
        pts_value[1] = -16'sd15543;
        pts_value[2] = -16'sd5181;
        pts_value[3] = 16'sd5181;
        pts_value[4] = 16'sd15543;
      end
      TKD_CLS_64QAM: begin
        pts_value[1] = -16'sd17697;
        pts_value[2] = -16'sd12641;
        pts_value[3] = -16'sd7584;
        pts_value[4] = -16'sd2528;
        pts_value[5] = 16'sd2528;
        pts_value[6] = 16'sd7584;
        pts_value[7] = 16'sd12641;
        pts_value[8] = 16'sd17697;
      end
      TKD_CLS_16APSK, TKD_CLS_32APSK: begin
        for (k = 0; k < CAR_RING_PRODS; k = k + 1) begin
          pts_value[2*k+1] = round_pos(pts_ring_s1[k][2*CAR_RADIUS_W-1:14]);
          pts_value[2*k+2] = round_neg(pts_ring_s1[k]);
        end
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    for (k = 0; k < CAR_VALUES; k = k + 1) begin
      pts_value_s2[k] <= pts_value[k];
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
