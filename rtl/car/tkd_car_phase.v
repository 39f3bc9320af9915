module tkd_car_phase (
    clk,
    rst_n,
    in_phase_err,
    in_kpc,
    in_kic,
    early_lane,
    early_hold,
    step_valid,
    step_lane,
    step_first,
    step_decide,
    step_carry,
    step_add_rate,
    step_symbol,
    step_on,
    step_hold,
    step_omega,
    step_phi,
    early_correct,
    early_shift,
    out_theta
);

  `include "tkd_defs.vh"
  `include "tkd_car_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire signed [TKD_SMP_W-1:0] in_phase_err;
  input wire [CAR_GAIN_W-1:0] in_kpc;
  input wire [CAR_GAIN_W-1:0] in_kic;
  input wire [TKD_LANE_W-1:0] early_lane;
  input wire early_hold;
  input wire step_valid;
  input wire [TKD_LANE_W-1:0] step_lane;
  input wire step_first;
  input wire step_decide;
  input wire step_carry;
  input wire step_add_rate;
  input wire step_symbol;
  input wire step_on;
  input wire step_hold;
  input wire [CAR_PHASE_W-1:0] step_omega;
  input wire [CAR_PHASE_W-1:0] step_phi;
  input wire early_correct;
  input wire [CAR_PHASE_W-1:0] early_shift;
  output reg [CAR_PHASE_W-1:0] out_theta;

  integer i;

  // loop filter products, the start correction of an APSK lane in place of the proportional term
  reg signed [2*CAR_GAIN_W-1:0] c3_prop;
  reg signed [2*CAR_GAIN_W-1:0] c3_integ;

  always @(posedge clk) begin
    c3_prop <= early_correct ? $signed(early_shift) : $signed({1'b0, in_kpc}) * in_phase_err;
    c3_integ <= $signed({1'b0, in_kic}) * in_phase_err;
  end

  // loop state, read and written in c3
  reg [CAR_PHASE_W-1:0] ph_phi[0:TKD_LANES-1];
  reg signed [CAR_PHASE_W-1:0] ph_omega[0:TKD_LANES-1];
  reg signed [CAR_PHASE_W-1:0] ph_mean[0:TKD_LANES-1];
  reg [CAR_SETTLE_W-1:0] ph_settle[0:TKD_LANES-1];

  // The c2 sums use the state read a stage early. They miss the write of the
  // token in c3, which matters only when that token is of the same lane, and
  // then the token in c2 never steps the loop: it directly follows a first
  // token, a decision (which starts the settle count) or a symbol (so it
  // completes none). A decision follows its lane's previous token by at least
  // 512 cycles.
  wire [CAR_PHASE_W-1:0] early_phi = ph_phi[early_lane];
  wire signed [CAR_PHASE_W-1:0] early_omega = ph_omega[early_lane];
  wire signed [CAR_PHASE_W-1:0] early_mean = ph_mean[early_lane];
  wire signed [CAR_PHASE_W-1:0] early_rate = early_hold ? early_mean : early_omega;
  reg [CAR_PHASE_W-1:0] c3_base;
  reg [CAR_PHASE_W-1:0] c3_carry;
  reg signed [CAR_PHASE_W:0] c3_drift;

  always @(posedge clk) begin
    c3_base <= early_phi + {{4{early_rate[CAR_PHASE_W-1]}}, early_rate[CAR_PHASE_W-1:4]}
             + {{CAR_PHASE_W - 1{1'b0}}, early_rate[3]};
    c3_carry <= {early_phi[CAR_PHASE_W-1:4] + early_mean[CAR_PHASE_W-1:4]
                 + {{CAR_PHASE_W - 5{1'b0}}, early_mean[3]}, early_phi[3:0]};
    c3_drift <= {early_omega[CAR_PHASE_W-1], early_omega} - {early_mean[CAR_PHASE_W-1], early_mean};
  end

  // one adder each for phi and omega, shared by the decision and the step
  reg [CAR_PHASE_W-1:0] c3_phi;
  reg signed [CAR_PHASE_W-1:0] c3_omega;
  reg signed [CAR_PHASE_W-1:0] c3_mean;
  reg [CAR_SETTLE_W-1:0] c3_settle;
  reg [CAR_PHASE_W-1:0] c3_theta;
  reg [CAR_PHASE_W-1:0] c3_phi_sum;
  reg signed [CAR_PHASE_W+1:0] c3_omega_sum;
  reg signed [CAR_PHASE_W-1:0] c3_omega_sat;
  reg signed [CAR_PHASE_W:0] c3_mean_sum;

  // the mean moves toward omega, so its sum never leaves 32 bits
  wire phase_mean_unused = c3_mean_sum[CAR_PHASE_W];

  always @(*) begin
    c3_phi_sum = (step_decide ? c3_carry : c3_base) + (step_decide ? step_phi : c3_prop);
    if (step_decide) begin
      c3_omega_sum = {{2{ph_mean[step_lane][CAR_PHASE_W-1]}}, ph_mean[step_lane]}
                   + {{2{step_omega[CAR_PHASE_W-1]}}, step_omega};
    end else begin
      c3_omega_sum = {{2{ph_omega[step_lane][CAR_PHASE_W-1]}}, ph_omega[step_lane]}
                   + {{CAR_PHASE_W + 2 - 2 * CAR_GAIN_W{c3_integ[2*CAR_GAIN_W-1]}}, c3_integ};
    end
    if (c3_omega_sum > $signed({3'b000, {CAR_PHASE_W - 1{1'b1}}})) begin
      c3_omega_sat = {1'b0, {CAR_PHASE_W - 1{1'b1}}};
    end else if (c3_omega_sum < -$signed({3'b001, {CAR_PHASE_W - 1{1'b0}}})) begin
      c3_omega_sat = {1'b1, {CAR_PHASE_W - 1{1'b0}}};
    end else begin
      c3_omega_sat = c3_omega_sum[CAR_PHASE_W-1:0];
    end
    c3_mean_sum = $signed({ph_mean[step_lane][CAR_PHASE_W-1], ph_mean[step_lane]}) + (c3_drift >>> CAR_MEAN_SHIFT);

    c3_phi = ph_phi[step_lane];
    c3_omega = ph_omega[step_lane];
    c3_mean = ph_mean[step_lane];
    c3_settle = ph_settle[step_lane];
    if (step_first) begin
      c3_phi = {CAR_PHASE_W{1'b0}};
      c3_omega = {CAR_PHASE_W{1'b0}};
      c3_mean = {CAR_PHASE_W{1'b0}};
      c3_settle = {CAR_SETTLE_W{1'b0}};
    end else if (step_decide) begin
      c3_phi = step_carry ? c3_phi_sum : step_phi;
      c3_omega = step_add_rate ? c3_omega_sat : step_omega;
      c3_mean = c3_omega;
      c3_settle = CAR_DELAY[CAR_SETTLE_W-1:0];
    end
    c3_theta = {CAR_PHASE_W{1'b0}};
    if (step_symbol && step_on) begin
      if (c3_settle != {CAR_SETTLE_W{1'b0}}) begin
        c3_settle = c3_settle - {{CAR_SETTLE_W - 1{1'b0}}, 1'b1};
      end else if (step_hold) begin
        c3_phi = c3_base;
      end else begin
        c3_phi = c3_phi_sum;
        c3_omega = c3_omega_sat;
        c3_mean = c3_mean_sum[CAR_PHASE_W-1:0];
      end
      c3_theta = c3_phi;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TKD_LANES; i = i + 1) begin
        ph_settle[i] <= {CAR_SETTLE_W{1'b0}};
      end
    end else if (step_valid) begin
      ph_settle[step_lane] <= c3_settle;
    end
  end

  always @(posedge clk) begin
    if (step_valid) begin
      ph_phi[step_lane] <= c3_phi;
      ph_omega[step_lane] <= c3_omega;
      ph_mean[step_lane] <= c3_mean;
    end
    out_theta <= c3_theta;
  end

endmodule
