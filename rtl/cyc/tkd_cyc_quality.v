module tkd_cyc_quality (
    clk,
    rst_n,
    clear,
    in_valid,
    in_id,
    in_peak,
    in_sum,
    in_count,
    out_valid,
    out_id,
    out_quality
);

  `include "tkd_cyc_defs.vh"

  localparam ID_W = 2;
  localparam LOG_STAGES = 4;
  localparam STAGES = LOG_STAGES + 2;
  localparam COUNT_W = CYC_BIN_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [ID_W-1:0] in_id;
  input wire [CYC_POW_W-1:0] in_peak;
  input wire [CYC_SUM_W-1:0] in_sum;
  input wire [COUNT_W-1:0] in_count;
  output wire out_valid;
  output wire [ID_W-1:0] out_id;
  output reg [CYC_Q_W-1:0] out_quality;

  integer stage;

  wire [CYC_LOG_W-1:0] log_peak;
  wire [CYC_LOG_W-1:0] log_sum;
  wire [CYC_LOG_W-1:0] log_count;

  tkd_cyc_log2 u_peak (
      .clk     (clk),
      .in_value({{(64 - CYC_POW_W) {1'b0}}, in_peak}),
      .out_log (log_peak)
  );

  tkd_cyc_log2 u_sum (
      .clk     (clk),
      .in_value({{(64 - CYC_SUM_W) {1'b0}}, in_sum}),
      .out_log (log_sum)
  );

  tkd_cyc_log2 u_count (
      .clk     (clk),
      .in_value({{(64 - COUNT_W) {1'b0}}, in_count}),
      .out_log (log_count)
  );

  // Q = L(peak) - L(sum) + L(count), 0 for a spectrum without power
  reg [CYC_Q_W-1:0] quality_diff;
  reg [CYC_LOG_W-1:0] quality_count;
  reg [STAGES-2:0] quality_empty;

  always @(posedge clk) begin
    quality_empty <= {quality_empty[STAGES-3:0], ~|in_peak};
    quality_diff  <= {{(CYC_Q_W - CYC_LOG_W) {1'b0}}, log_peak} - {{(CYC_Q_W - CYC_LOG_W) {1'b0}}, log_sum};
    quality_count <= log_count;
    out_quality   <= quality_empty[STAGES-2] ? {CYC_Q_W{1'b0}}
        : quality_diff + {{(CYC_Q_W - CYC_LOG_W) {1'b0}}, quality_count};
  end

  reg [STAGES-1:0] quality_valid;
  reg [ID_W-1:0] quality_id[0:STAGES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quality_valid <= {STAGES{1'b0}};
    end else if (clear) begin
      quality_valid <= {STAGES{1'b0}};
    end else begin
      quality_valid <= {quality_valid[STAGES-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    quality_id[0] <= in_id;
    for (stage = 1; stage < STAGES; stage = stage + 1) begin
      quality_id[stage] <= quality_id[stage-1];
    end
  end

  assign out_valid = quality_valid[STAGES-1];
  assign out_id    = quality_id[STAGES-1];

endmodule
