module tkd_tim_horner (
    clk,
    horner_c1_s7,
    horner_c2_s7,
    horner_c3_s7,
    horner_x1_s7,
    horner_mu_s7,
    horner_u_s14
);

  `include "tkd_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire [TKD_SMP_W-1:0] horner_c1_s7;
  input wire [TKD_SMP_W-1:0] horner_c2_s7;
  input wire [TKD_SMP_W-1:0] horner_c3_s7;
  input wire [TKD_SMP_W-1:0] horner_x1_s7;
  input wire [TIM_MU_W-1:0] horner_mu_s7;
  output reg [TKD_SMP_W-1:0] horner_u_s14;

  // sat(c + rnd(p, 15), 16)
  function automatic [TKD_SMP_W-1:0] add_round15;
    input [TKD_SMP_W-1:0] coef;
    input [2*TKD_SMP_W-1:0] product;
    reg signed [TKD_SMP_W+2:0] sum;
    begin
      sum = $signed({{3{coef[TKD_SMP_W-1]}}, coef})
          + $signed({product[2*TKD_SMP_W-1], product[2*TKD_SMP_W-1:15]})
          + $signed({{TKD_SMP_W + 2{1'b0}}, product[14]});
      if (sum > 19'sd32767) begin
        add_round15 = 16'h7fff;
      end else if (sum < -19'sd32768) begin
        add_round15 = 16'h8000;
      end else begin
        add_round15 = sum[TKD_SMP_W-1:0];
      end
    end
  endfunction

  reg [TKD_SMP_W-1:0] horner_c1_s8;
  reg [TKD_SMP_W-1:0] horner_c2_s8;
  reg [TKD_SMP_W-1:0] horner_x1_s8;
  reg [TIM_MU_W-1:0] horner_mu_s8;
  reg signed [2*TKD_SMP_W-1:0] horner_p3_s8;

  reg [TKD_SMP_W-1:0] horner_c1_s9;
  reg [TKD_SMP_W-1:0] horner_x1_s9;
  reg [TIM_MU_W-1:0] horner_mu_s9;
  reg signed [TKD_SMP_W-1:0] horner_h_s9;

  reg [TKD_SMP_W-1:0] horner_c1_s10;
  reg [TKD_SMP_W-1:0] horner_x1_s10;
  reg [TIM_MU_W-1:0] horner_mu_s10;
  reg signed [2*TKD_SMP_W-1:0] horner_p5_s10;

  reg [TKD_SMP_W-1:0] horner_x1_s11;
  reg [TIM_MU_W-1:0] horner_mu_s11;
  reg signed [TKD_SMP_W-1:0] horner_h_s11;

  reg [TKD_SMP_W-1:0] horner_x1_s12;
  reg signed [2*TKD_SMP_W-1:12] horner_p7_s12;
  wire signed [2*TKD_SMP_W-1:0] horner_p7_s11;

  reg signed [TKD_SMP_W+3:0] horner_q_s13;

  wire horner_unused_fraction;

  assign horner_p7_s11 = horner_h_s11 * $signed(horner_mu_s11);
  assign horner_unused_fraction = ^horner_p7_s11[11:0];

  always @(posedge clk) begin
    // c3 mu
    horner_p3_s8 <= $signed(horner_c3_s7) * $signed(horner_mu_s7);
    horner_c1_s8 <= horner_c1_s7;
    horner_c2_s8 <= horner_c2_s7;
    horner_x1_s8 <= horner_x1_s7;
    horner_mu_s8 <= horner_mu_s7;

    // h = c2 + c3 mu
    horner_h_s9 <= add_round15(horner_c2_s8, horner_p3_s8);
    horner_c1_s9 <= horner_c1_s8;
    horner_x1_s9 <= horner_x1_s8;
    horner_mu_s9 <= horner_mu_s8;

    // h mu
    horner_p5_s10 <= horner_h_s9 * $signed(horner_mu_s9);
    horner_c1_s10 <= horner_c1_s9;
    horner_x1_s10 <= horner_x1_s9;
    horner_mu_s10 <= horner_mu_s9;

    // h = c1 + h mu
    horner_h_s11 <= add_round15(horner_c1_s10, horner_p5_s10);
    horner_x1_s11 <= horner_x1_s10;
    horner_mu_s11 <= horner_mu_s10;

    // h mu
    horner_p7_s12 <= horner_p7_s11[2*TKD_SMP_W-1:12];
    horner_x1_s12 <= horner_x1_s11;

    // x1 + rnd(h mu, 13)
    horner_q_s13 <= $signed({{4{horner_x1_s12[TKD_SMP_W-1]}}, horner_x1_s12})
        + $signed(horner_p7_s12[2*TKD_SMP_W-1:13])
        + $signed({{TKD_SMP_W + 3{1'b0}}, horner_p7_s12[12]});

    // output rounding
    if (horner_q_s13 > 20'sd32767) begin
      horner_u_s14 <= 16'h7fff;
    end else if (horner_q_s13 < -20'sd32768) begin
      horner_u_s14 <= 16'h8000;
    end else begin
      horner_u_s14 <= horner_q_s13[TKD_SMP_W-1:0];
    end
  end

endmodule
