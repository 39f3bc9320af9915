module tkd_car_apsk_check (
    clk,
    rst_n,
    in_valid,
    in_lane,
    in_ring,
    in_repeat,
    in_inner,
    in_middle,
    in_outer,
    out_valid,
    out_lane,
    out_steps
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  localparam SHIFT_W = 4;
  localparam SHIFT_MAX = CAR_ACC_W - TKD_SMP_W;
  localparam CORDIC_DELAY = CAR_CORDIC_STEPS + 1;
  localparam ROTATE_DELAY = 5;
  localparam SECTOR_W = TKD_SMP_W + 4;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LANE_W-1:0] in_lane;
  input wire in_ring;
  input wire in_repeat;
  input wire [2*CAR_ACC_W-1:0] in_inner;
  input wire [2*CAR_ACC_W-1:0] in_middle;
  input wire [2*CAR_ACC_W-1:0] in_outer;
  output reg out_valid;
  output reg [TKD_LANE_W-1:0] out_lane;
  output reg [CAR_STEPS_W-1:0] out_steps;

  integer i;

  // least right shift that puts a part in the signed 16-bit range
  function [SHIFT_W-1:0] part_shift;
    input signed [CAR_ACC_W-1:0] part;
    integer s;
    reg found;
    reg signed [CAR_ACC_W-1:0] shifted;
    begin
      part_shift = SHIFT_MAX[SHIFT_W-1:0];
      found = 1'b0;
      for (s = 0; s <= SHIFT_MAX; s = s + 1) begin
        shifted = part >>> s;
        if (!found && shifted >= -32768 && shifted <= 32767) begin
          part_shift = s[SHIFT_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

  function [SHIFT_W-1:0] larger;
    input [SHIFT_W-1:0] a;
    input [SHIFT_W-1:0] b;
    begin
      larger = (a > b) ? a : b;
    end
  endfunction

  // k1: sums of the window
  reg [3:1] k_valid;
  reg [TKD_LANE_W-1:0] k1_lane;
  reg k1_ring;
  reg k1_repeat;
  reg [2*CAR_ACC_W-1:0] k1_inner;
  reg [2*CAR_ACC_W-1:0] k1_middle;
  reg [2*CAR_ACC_W-1:0] k1_outer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_valid <= 3'b000;
    end else begin
      k_valid <= {k_valid[2:1], in_valid};
    end
  end

  always @(posedge clk) begin
    k1_lane <= in_lane;
    k1_ring <= in_ring;
    k1_repeat <= in_repeat;
    k1_inner <= in_inner;
    k1_middle <= in_middle;
    k1_outer <= in_outer;
  end

  // k2: shifts, one for the outer sum and one common to the inner and middle sums
  reg [TKD_LANE_W-1:0] k2_lane;
  reg k2_ring;
  reg k2_repeat;
  reg [2*CAR_ACC_W-1:0] k2_inner;
  reg [2*CAR_ACC_W-1:0] k2_middle;
  reg [2*CAR_ACC_W-1:0] k2_outer;
  reg [SHIFT_W-1:0] k2_outer_shift;
  reg [SHIFT_W-1:0] k2_pair_shift;

  always @(posedge clk) begin
    k2_lane <= k1_lane;
    k2_ring <= k1_ring;
    k2_repeat <= k1_repeat;
    k2_inner <= k1_inner;
    k2_middle <= k1_middle;
    k2_outer <= k1_outer;
    k2_outer_shift <= larger(part_shift(k1_outer[0+:CAR_ACC_W]), part_shift(k1_outer[CAR_ACC_W+:CAR_ACC_W]));
    k2_pair_shift <= larger(larger(part_shift(k1_inner[0+:CAR_ACC_W]), part_shift(k1_inner[CAR_ACC_W+:CAR_ACC_W])),
                            larger(part_shift(k1_middle[0+:CAR_ACC_W]),
                                   part_shift(k1_middle[CAR_ACC_W+:CAR_ACC_W])));
  end

  // k3: normalized vectors, the outer one into the cordic
  reg [TKD_LANE_W-1:0] k3_lane;
  reg k3_ring;
  reg k3_repeat;
  reg [TKD_CPX_W-1:0] k3_inner;
  reg [TKD_CPX_W-1:0] k3_middle;
  reg [TKD_CPX_W-1:0] k3_outer;
  reg signed [CAR_ACC_W-1:0] normal[0:5];

  always @(*) begin
    normal[0] = $signed(k2_inner[0+:CAR_ACC_W]) >>> k2_pair_shift;
    normal[1] = $signed(k2_inner[CAR_ACC_W+:CAR_ACC_W]) >>> k2_pair_shift;
    normal[2] = $signed(k2_middle[0+:CAR_ACC_W]) >>> k2_pair_shift;
    normal[3] = $signed(k2_middle[CAR_ACC_W+:CAR_ACC_W]) >>> k2_pair_shift;
    normal[4] = $signed(k2_outer[0+:CAR_ACC_W]) >>> k2_outer_shift;
    normal[5] = $signed(k2_outer[CAR_ACC_W+:CAR_ACC_W]) >>> k2_outer_shift;
  end

  wire shift_unused = ^{normal[0][CAR_ACC_W-1:TKD_SMP_W], normal[1][CAR_ACC_W-1:TKD_SMP_W],
                        normal[2][CAR_ACC_W-1:TKD_SMP_W], normal[3][CAR_ACC_W-1:TKD_SMP_W],
                        normal[4][CAR_ACC_W-1:TKD_SMP_W], normal[5][CAR_ACC_W-1:TKD_SMP_W]};

  always @(posedge clk) begin
    k3_lane <= k2_lane;
    k3_ring <= k2_ring;
    k3_repeat <= k2_repeat;
    k3_inner <= {normal[1][TKD_SMP_W-1:0], normal[0][TKD_SMP_W-1:0]};
    k3_middle <= {normal[3][TKD_SMP_W-1:0], normal[2][TKD_SMP_W-1:0]};
    k3_outer <= {normal[5][TKD_SMP_W-1:0], normal[4][TKD_SMP_W-1:0]};
  end

  wire [CAR_ANGLE_W-1:0] outer_angle;

  tkd_car_cordic u_cordic (
      .clk(clk),
      .in_x(k3_outer),
      .out_angle(outer_angle)
  );

  // the other fields wait for the cordic
  reg [CORDIC_DELAY:1] wait_valid;
  reg [TKD_LANE_W-1:0] wait_lane[1:CORDIC_DELAY];
  reg wait_ring[1:CORDIC_DELAY];
  reg wait_repeat[1:CORDIC_DELAY];
  reg [TKD_CPX_W-1:0] wait_inner[1:CORDIC_DELAY];
  reg [TKD_CPX_W-1:0] wait_middle[1:CORDIC_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= {CORDIC_DELAY{1'b0}};
    end else begin
      wait_valid <= {wait_valid[CORDIC_DELAY-1:1], k_valid[3]};
    end
  end

  always @(posedge clk) begin
    wait_lane[1] <= k3_lane;
    wait_ring[1] <= k3_ring;
    wait_repeat[1] <= k3_repeat;
    wait_inner[1] <= k3_inner;
    wait_middle[1] <= k3_middle;
    for (i = 2; i <= CORDIC_DELAY; i = i + 1) begin
      wait_lane[i] <= wait_lane[i-1];
      wait_ring[i] <= wait_ring[i-1];
      wait_repeat[i] <= wait_repeat[i-1];
      wait_inner[i] <= wait_inner[i-1];
      wait_middle[i] <= wait_middle[i-1];
    end
  end

  // f1: fine phase of the outer ring, 16 delta for 32APSK and 12 delta for 16APSK
  wire [CAR_ANGLE_W-1:0] fine_16 = outer_angle;
  wire [CAR_ANGLE_W-1:0] fine_12 = outer_angle ^ CAR_HALF_TURN;
  reg f1_valid;
  reg [TKD_LANE_W-1:0] f1_lane;
  reg f1_ring;
  reg f1_repeat;
  reg [TKD_CPX_W-1:0] f1_inner;
  reg [TKD_CPX_W-1:0] f1_middle;
  reg signed [CAR_ANGLE_W+1:0] f1_fine;
  reg signed [CAR_ANGLE_W+1:0] f1_triple;
  reg signed [CAR_ANGLE_W+15:0] f1_third;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= wait_valid[CORDIC_DELAY];
    end
  end

  always @(posedge clk) begin
    f1_lane <= wait_lane[CORDIC_DELAY];
    f1_ring <= wait_ring[CORDIC_DELAY];
    f1_repeat <= wait_repeat[CORDIC_DELAY];
    f1_inner <= wait_inner[CORDIC_DELAY];
    f1_middle <= wait_middle[CORDIC_DELAY];
    f1_fine <= {{2{fine_16[CAR_ANGLE_W-1]}}, fine_16};
    f1_triple <= $signed(fine_16) * 3;
    f1_third <= $signed(fine_12) * $signed({1'b0, CAR_THIRD});
  end

  // f2: rotator phases 2^15 + t4 and 2^15 + t12, t rounded by 2 bits (32APSK) or 16 bits (16APSK)
  reg signed [CAR_ANGLE_W+1:0] fine_round4;
  reg signed [CAR_ANGLE_W+1:0] fine_round12;
  reg signed [CAR_ANGLE_W+15:0] fine_round3;
  reg [CAR_ANGLE_W-1:0] inner_phase;
  reg [CAR_ANGLE_W-1:0] middle_phase;

  always @(*) begin
    fine_round4 = (f1_fine + 2) >>> 2;
    fine_round12 = (f1_triple + 2) >>> 2;
    fine_round3 = (f1_third + (1 << 15)) >>> 16;
    inner_phase = CAR_HALF_TURN + (f1_ring ? fine_round4[CAR_ANGLE_W-1:0] : fine_round3[CAR_ANGLE_W-1:0]);
    middle_phase = CAR_HALF_TURN + fine_round12[CAR_ANGLE_W-1:0];
  end

  wire fine_unused = ^{fine_round4[CAR_ANGLE_W+1:CAR_ANGLE_W], fine_round12[CAR_ANGLE_W+1:CAR_ANGLE_W],
                       fine_round3[CAR_ANGLE_W+15:CAR_ANGLE_W]};

  reg f2_valid;
  reg [TKD_LANE_W-1:0] f2_lane;
  reg f2_ring;
  reg f2_repeat;
  reg [TKD_CPX_W-1:0] f2_inner;
  reg [TKD_CPX_W-1:0] f2_middle;
  reg [CAR_ANGLE_W-1:0] f2_inner_phase;
  reg [CAR_ANGLE_W-1:0] f2_middle_phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  always @(posedge clk) begin
    f2_lane <= f1_lane;
    f2_ring <= f1_ring;
    f2_repeat <= f1_repeat;
    f2_inner <= f1_inner;
    f2_middle <= f1_middle;
    f2_inner_phase <= inner_phase;
    f2_middle_phase <= middle_phase;
  end

  // inner and middle sums turned back by the fine phase
  wire rotate_valid;
  wire [TKD_CPX_W-1:0] inner_turned;
  wire [TKD_CPX_W-1:0] middle_turned;
  wire [TKD_SMP_W-1:0] inner_cos_unused;
  wire [TKD_SMP_W-1:0] inner_sin_unused;
  wire [TKD_SMP_W-1:0] middle_cos_unused;
  wire [TKD_SMP_W-1:0] middle_sin_unused;
  wire middle_valid_unused;

  tkd_car_rotate u_inner (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(f2_valid),
      .in_phase({f2_inner_phase, 16'd0}),
      .in_x(f2_inner),
      .out_valid(rotate_valid),
      .out_x(inner_turned),
      .out_cos(inner_cos_unused),
      .out_sin(inner_sin_unused)
  );

  tkd_car_rotate u_middle (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(f2_valid),
      .in_phase({f2_middle_phase, 16'd0}),
      .in_x(f2_middle),
      .out_valid(middle_valid_unused),
      .out_x(middle_turned),
      .out_cos(middle_cos_unused),
      .out_sin(middle_sin_unused)
  );

  wire check_unused = ^{inner_cos_unused, inner_sin_unused, middle_cos_unused, middle_sin_unused,
                        middle_valid_unused};

  reg [TKD_LANE_W-1:0] turn_lane[1:ROTATE_DELAY];
  reg turn_repeat[1:ROTATE_DELAY];
  reg turn_ring[1:ROTATE_DELAY];

  always @(posedge clk) begin
    turn_lane[1] <= f2_lane;
    turn_ring[1] <= f2_ring;
    turn_repeat[1] <= f2_repeat;
    for (i = 2; i <= ROTATE_DELAY; i = i + 1) begin
      turn_lane[i] <= turn_lane[i-1];
      turn_ring[i] <= turn_ring[i-1];
      turn_repeat[i] <= turn_repeat[i-1];
    end
  end

  // s1: inner vector plus the conjugate middle vector
  reg s1_valid;
  reg [TKD_LANE_W-1:0] s1_lane;
  reg s1_ring;
  reg s1_repeat;
  reg signed [SECTOR_W-1:0] s1_re;
  reg signed [SECTOR_W-1:0] s1_im;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= rotate_valid;
    end
  end

  always @(posedge clk) begin
    s1_lane <= turn_lane[ROTATE_DELAY];
    s1_ring <= turn_ring[ROTATE_DELAY];
    s1_repeat <= turn_repeat[ROTATE_DELAY];
    s1_re <= $signed({{SECTOR_W - TKD_SMP_W{inner_turned[TKD_SMP_W-1]}}, inner_turned[TKD_SMP_W-1:0]})
           + $signed({{SECTOR_W - TKD_SMP_W{middle_turned[TKD_SMP_W-1]}}, middle_turned[TKD_SMP_W-1:0]});
    s1_im <= $signed({{SECTOR_W - TKD_SMP_W{inner_turned[TKD_CPX_W-1]}}, inner_turned[TKD_CPX_W-1:TKD_SMP_W]})
           - $signed({{SECTOR_W - TKD_SMP_W{middle_turned[TKD_CPX_W-1]}}, middle_turned[TKD_CPX_W-1:TKD_SMP_W]});
  end

  // s2: magnitudes and the scaled real parts of the sector bounds
  reg s2_valid;
  reg [TKD_LANE_W-1:0] s2_lane;
  reg s2_ring;
  reg s2_repeat;
  reg signed [SECTOR_W-1:0] s2_re;
  reg signed [SECTOR_W-1:0] s2_im;
  reg signed [SECTOR_W-1:0] s2_mag_re;
  reg signed [SECTOR_W-1:0] s2_mag_im;
  reg signed [SECTOR_W-1:0] s2_seven_re;
  reg signed [SECTOR_W-1:0] s2_five_re;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    s2_lane <= s1_lane;
    s2_ring <= s1_ring;
    s2_repeat <= s1_repeat;
    s2_re <= s1_re;
    s2_im <= s1_im;
    s2_mag_re <= s1_re[SECTOR_W-1] ? -s1_re : s1_re;
    s2_mag_im <= s1_im[SECTOR_W-1] ? -s1_im : s1_im;
    s2_seven_re <= (s1_re <<< 3) - s1_re;
    s2_five_re <= (s1_re <<< 2) + s1_re;
  end

  // a repeated window leaves a wider sector at s = 0, three quarters of the outer point spacing
  reg [CAR_STEPS_W-1:0] steps;

  always @(*) begin
    if (!s2_ring) begin
      if (s2_repeat ? s2_re <= 0 : s2_mag_im <<< 2 >= s2_seven_re) begin
        steps = s2_im[SECTOR_W-1] ? 3'b111 : 3'b001;
      end else begin
        steps = 3'b000;
      end
    end else if (s2_repeat ? s2_five_re > s2_mag_im <<< 1 : s2_re > s2_mag_im) begin
      steps = 3'b000;
    end else if (s2_im > s2_mag_re) begin
      steps = 3'b001;
    end else if (-s2_im > s2_mag_re) begin
      steps = 3'b111;
    end else begin
      steps = 3'b010;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    out_lane <= s2_lane;
    out_steps <= steps;
  end

endmodule
