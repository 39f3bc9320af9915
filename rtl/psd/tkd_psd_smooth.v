module tkd_psd_smooth (
    clk,
    rst_n,
    step_valid,
    step_index,
    step_power,
    step_csum,
    smooth_valid,
    smooth_index,
    smooth_power,
    smooth_level,
    smooth_csum,
    smooth_cprev
);

  `include "tkd_psd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire step_valid;
  input wire [PSD_BIN_W-1:0] step_index;
  input wire [PSD_LOG_W-1:0] step_power;
  input wire [PSD_CSUM_W-1:0] step_csum;
  output wire smooth_valid;
  output wire [PSD_BIN_W-1:0] smooth_index;
  output wire [PSD_LOG_W-1:0] smooth_power;
  output wire [PSD_LOG_W-1:0] smooth_level;
  output wire [PSD_CSUM_W-1:0] smooth_csum;
  output wire [PSD_CSUM_W-1:0] smooth_cprev;

  reg [PSD_SMOOTH_BINS-1:0] smooth_valid_pipe;
  reg [PSD_LOG_W-1:0] smooth_power_pipe[0:PSD_SMOOTH_BINS-1];
  reg [PSD_BIN_W-1:0] smooth_index_pipe[0:PSD_SMOOTH_HALF-1];
  reg [PSD_CSUM_W-1:0] smooth_csum_pipe[0:PSD_SMOOTH_HALF];
  reg [PSD_SMOOTH_W-1:0] smooth_sum;

  wire [PSD_LOG_W-1:0] smooth_enter;
  wire [PSD_LOG_W-1:0] smooth_leave;

  integer stage;

  // steps outside the pass count as zero, so the window sum is masked by the valid bits
  assign smooth_enter = step_valid ? step_power : {PSD_LOG_W{1'b0}};
  assign smooth_leave = smooth_valid_pipe[PSD_SMOOTH_BINS-1] ?
      smooth_power_pipe[PSD_SMOOTH_BINS-1] : {PSD_LOG_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_valid_pipe <= {PSD_SMOOTH_BINS{1'b0}};
      smooth_sum <= {PSD_SMOOTH_W{1'b0}};
    end else begin
      smooth_valid_pipe <= {smooth_valid_pipe[PSD_SMOOTH_BINS-2:0], step_valid};
      smooth_sum <= smooth_sum + {{(PSD_SMOOTH_W - PSD_LOG_W) {1'b0}}, smooth_enter} -
          {{(PSD_SMOOTH_W - PSD_LOG_W) {1'b0}}, smooth_leave};
    end
  end

  // step history
  always @(posedge clk) begin
    smooth_power_pipe[0] <= step_power;
    for (stage = 1; stage < PSD_SMOOTH_BINS; stage = stage + 1) begin
      smooth_power_pipe[stage] <= smooth_power_pipe[stage-1];
    end
    smooth_index_pipe[0] <= step_index;
    for (stage = 1; stage < PSD_SMOOTH_HALF; stage = stage + 1) begin
      smooth_index_pipe[stage] <= smooth_index_pipe[stage-1];
    end
    smooth_csum_pipe[0] <= step_csum;
    for (stage = 1; stage <= PSD_SMOOTH_HALF; stage = stage + 1) begin
      smooth_csum_pipe[stage] <= smooth_csum_pipe[stage-1];
    end
  end

  // step j with the window over steps j - 8 to j + 7
  assign smooth_valid = smooth_valid_pipe[PSD_SMOOTH_HALF-1];
  assign smooth_index = smooth_index_pipe[PSD_SMOOTH_HALF-1];
  assign smooth_power = smooth_power_pipe[PSD_SMOOTH_HALF-1];
  assign smooth_level = smooth_sum[PSD_SMOOTH_W-1:PSD_SMOOTH_LOG2];
  assign smooth_csum = smooth_csum_pipe[PSD_SMOOTH_HALF-1];
  assign smooth_cprev = (smooth_index == {PSD_BIN_W{1'b0}}) ?
      {PSD_CSUM_W{1'b0}} : smooth_csum_pipe[PSD_SMOOTH_HALF];

endmodule
