module tkd_point_values #(
    parameter VALUES   = 17,
    parameter RADIUS_W = 16,
    parameter VALUE_W  = 16
) (
    input  wire                      clk,
    input  wire [3:0]                cls,
    input  wire [RADIUS_W-1:0]       r1,
    input  wire [RADIUS_W-1:0]       r2,
    input  wire [RADIUS_W-1:0]       r3,
    output wire [VALUES*VALUE_W-1:0] values
);

  `include "tkd_defs.vh"

  // ring products, radius times a unit-vector magnitude
  localparam RING_PRODS = 8;
  localparam [15:0] U_C0 = 16'd32767;
  localparam [15:0] U_C15 = 16'd31650;
  localparam [15:0] U_C22 = 16'd30273;
  localparam [15:0] U_C45 = 16'd23170;
  localparam [15:0] U_C67 = 16'd12539;
  localparam [15:0] U_C75 = 16'd8481;

  integer k;

  // s1: ring products
  reg [2*RADIUS_W-1:0] ring_s1[0:RING_PRODS-1];
  reg [3:0] cls_s1;

  always @(posedge clk) begin
    ring_s1[0] <= r1 * U_C45;
    ring_s1[1] <= r2 * U_C15;
    ring_s1[2] <= r2 * U_C45;
    ring_s1[3] <= r2 * U_C75;
    ring_s1[4] <= r3 * U_C0;
    ring_s1[5] <= r3 * U_C22;
    ring_s1[6] <= r3 * U_C45;
    ring_s1[7] <= r3 * U_C67;
    cls_s1 <= cls;
  end

  // the ring products are non-negative, so rnd(v, 15) is v >> 15 plus bit 14
  function signed [VALUE_W-1:0] round_pos;
    input [2*RADIUS_W-1:14] product;
    reg [2*RADIUS_W-15:0] sum;
    begin
      sum = {1'b0, product[2*RADIUS_W-1:15]} + {17'd0, product[14]};
      if (|sum[2*RADIUS_W-15:15]) begin
        round_pos = 16'sh7fff;
      end else begin
        round_pos = sum[15:0];
      end
    end
  endfunction

  function signed [VALUE_W-1:0] round_neg;
    input [2*RADIUS_W-1:0] product;
    reg signed [2*RADIUS_W+1:0] sum;
    begin
      sum = (1 << 14) - $signed({2'b00, product});
      if (sum < -(34'sd1 <<< 30)) begin
        round_neg = 16'sh8000;
      end else begin
        round_neg = sum[30:15];
      end
    end
  endfunction

  // s2: coordinate values of the class
  reg signed [VALUE_W-1:0] value[0:VALUES-1];
  reg signed [VALUE_W-1:0] value_s2[0:VALUES-1];

  always @(*) begin
    for (k = 0; k < VALUES; k = k + 1) begin
      value[k] = 16'sd0;
    end
    case (cls_s1)
      TKD_CLS_BPSK: begin
        value[1] = 16'sd16384;
        value[2] = -16'sd16384;
      end
      TKD_CLS_QPSK: begin
        value[1] = 16'sd11585;
        value[2] = -16'sd11585;
      end
      TKD_CLS_8PSK: begin
        value[1] = 16'sd16384;
        value[2] = -16'sd16384;
        value[3] = 16'sd11585;
        value[4] = -16'sd11585;
      end
      TKD_CLS_16QAM: begin
        value[1] = -16'sd15543;
        value[2] = -16'sd5181;
        value[3] = 16'sd5181;
        value[4] = 16'sd15543;
      end
      TKD_CLS_64QAM: begin
        value[1] = -16'sd17697;
        value[2] = -16'sd12641;
        value[3] = -16'sd7584;
        value[4] = -16'sd2528;
        value[5] = 16'sd2528;
        value[6] = 16'sd7584;
        value[7] = 16'sd12641;
        value[8] = 16'sd17697;
      end
      TKD_CLS_16APSK, TKD_CLS_32APSK: begin
        for (k = 0; k < RING_PRODS; k = k + 1) begin
          value[2*k+1] = round_pos(ring_s1[k][2*RADIUS_W-1:14]);
          value[2*k+2] = round_neg(ring_s1[k]);
        end
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    for (k = 0; k < VALUES; k = k + 1) begin
      value_s2[k] <= value[k];
    end
  end

  genvar v;
  generate
    for (v = 0; v < VALUES; v = v + 1) begin : g_out
      assign values[VALUE_W*v+:VALUE_W] = value_s2[v];
    end
  endgenerate

endmodule
