module tkd_psd_pass (
    clk,
    rst_n,
    pass_valid,
    pass_step,
    pass_data,
    pass_fcode,
    step_valid,
    step_index,
    step_power,
    step_csum
);

  `include "tkd_psd_defs.vh"

  localparam CSUM_HI_W = PSD_CSUM_W - PSD_CSUM_LO_W;
  localparam DATA_HI_W = PSD_ACC_W - PSD_CSUM_LO_W;
  localparam STAGES = 5;

  input wire clk;
  input wire rst_n;
  input wire pass_valid;
  input wire [PSD_BIN_W-1:0] pass_step;
  input wire [PSD_ACC_W-1:0] pass_data;
  input wire [PSD_FCODE_W-1:0] pass_fcode;
  output wire step_valid;
  output wire [PSD_BIN_W-1:0] step_index;
  output reg [PSD_LOG_W-1:0] step_power;
  output reg [PSD_CSUM_W-1:0] step_csum;

  reg [STAGES-1:0] pass_valid_pipe;
  reg [PSD_BIN_W-1:0] pass_step_pipe[0:STAGES-1];

  reg [PSD_ACC_W-1:0] pass_data_s1;

  reg [PSD_CSUM_LO_W-1:0] pass_lo_s2;
  reg pass_carry_s2;
  reg [DATA_HI_W-1:0] pass_data_hi_s2;
  reg [PSD_CSUM_LO_W-1:0] pass_lo_s3;
  reg [CSUM_HI_W-1:0] pass_hi_s3;
  reg [PSD_CSUM_W-1:0] pass_csum_s4;

  wire pass_head_s1;
  wire pass_head_s2;
  wire [PSD_CSUM_LO_W:0] pass_lo_sum_s1;
  wire [PSD_LOG_W-1:0] pass_log_s4;
  wire [PSD_LOG_W:0] pass_norm_s4;

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_pipe <= {STAGES{1'b0}};
    end else begin
      pass_valid_pipe <= {pass_valid_pipe[STAGES-2:0], pass_valid};
    end
  end

  always @(posedge clk) begin
    pass_step_pipe[0] <= pass_step;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      pass_step_pipe[stage] <= pass_step_pipe[stage-1];
    end
    pass_data_s1 <= pass_data;
  end

  assign step_valid = pass_valid_pipe[STAGES-1];
  assign step_index = pass_step_pipe[STAGES-1];

  // bin log power
  tkd_psd_log2 #(
      .IN_W(PSD_ACC_W)
  ) u_log2 (
      .clk     (clk),
      .in_value(pass_data_s1),
      .out_log (pass_log_s4)
  );

  assign pass_norm_s4 = {1'b0, pass_log_s4} - {{(PSD_LOG_W - PSD_FCODE_W - PSD_LOG_FRAC) {1'b0}},
      {1'b0, pass_fcode} + 1'b1, {PSD_LOG_FRAC{1'b0}}};

  always @(posedge clk) begin
    step_power <= pass_norm_s4[PSD_LOG_W] ? {PSD_LOG_W{1'b0}} : pass_norm_s4[PSD_LOG_W-1:0];
  end

  // running sum over the pass, carry one cycle behind
  assign pass_head_s1 = pass_step_pipe[0] == {PSD_BIN_W{1'b0}};
  assign pass_head_s2 = pass_step_pipe[1] == {PSD_BIN_W{1'b0}};
  assign pass_lo_sum_s1 = {1'b0, pass_head_s1 ? {PSD_CSUM_LO_W{1'b0}} : pass_lo_s2} +
      {1'b0, pass_data_s1[PSD_CSUM_LO_W-1:0]};

  always @(posedge clk) begin
    pass_lo_s2 <= pass_lo_sum_s1[PSD_CSUM_LO_W-1:0];
    pass_carry_s2 <= pass_lo_sum_s1[PSD_CSUM_LO_W];
    pass_data_hi_s2 <= pass_data_s1[PSD_ACC_W-1:PSD_CSUM_LO_W];
  end

  always @(posedge clk) begin
    pass_lo_s3 <= pass_lo_s2;
    pass_hi_s3 <= (pass_head_s2 ? {CSUM_HI_W{1'b0}} : pass_hi_s3) +
        {{(CSUM_HI_W - DATA_HI_W) {1'b0}}, pass_data_hi_s2} +
        {{(CSUM_HI_W - 1) {1'b0}}, pass_carry_s2};
  end

  always @(posedge clk) begin
    pass_csum_s4 <= {pass_hi_s3, pass_lo_s3};
    step_csum <= pass_csum_s4;
  end

endmodule
