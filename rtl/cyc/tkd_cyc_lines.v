module tkd_cyc_lines (
    clk,
    rst_n,
    clear,
    raise,
    skip_rate,
    line_half,
    rate_peak,
    bg_sum,
    bg_count,
    x2_peak,
    x2_sum,
    x4_peak,
    x4_sum,
    x8_peak,
    x8_sum,
    known,
    q_rate,
    q_x2,
    q_x4,
    q_x8
);

  `include "tkd_cyc_defs.vh"

  localparam Q_RATE = 0;
  localparam Q_X2 = 1;
  localparam Q_X4 = 2;
  localparam Q_X8 = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [3:0] raise;
  input wire skip_rate;
  input wire [CYC_HALF_W-1:0] line_half;
  input wire [CYC_POW_W-1:0] rate_peak;
  input wire [CYC_SUM_W-1:0] bg_sum;
  input wire [7:0] bg_count;
  input wire [CYC_POW_W-1:0] x2_peak;
  input wire [CYC_SUM_W-1:0] x2_sum;
  input wire [CYC_POW_W-1:0] x4_peak;
  input wire [CYC_SUM_W-1:0] x4_sum;
  input wire [CYC_POW_W-1:0] x8_peak;
  input wire [CYC_SUM_W-1:0] x8_sum;
  output reg [3:0] known;
  output wire [CYC_Q_W-1:0] q_rate;
  output wire [CYC_Q_W-1:0] q_x2;
  output wire [CYC_Q_W-1:0] q_x4;
  output wire [CYC_Q_W-1:0] q_x8;

  // line qualities, one request a cycle
  reg [3:0] qual_pending;
  reg [CYC_Q_W-1:0] qual_value[0:3];
  reg qual_issue;
  reg [1:0] qual_id;
  reg [CYC_POW_W-1:0] qual_peak;
  reg [CYC_SUM_W-1:0] qual_sum;
  reg [CYC_BIN_W-1:0] qual_count;
  wire qual_valid;
  wire [1:0] qual_out_id;
  wire [CYC_Q_W-1:0] qual_out;
  wire [1:0] qual_pick = qual_pending[0] ? 2'd0 : qual_pending[1] ? 2'd1 : qual_pending[2] ? 2'd2 : 2'd3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_pending <= 4'd0;
      known        <= 4'd0;
      qual_issue   <= 1'b0;
    end else if (clear) begin
      qual_pending <= 4'd0;
      known        <= 4'd0;
      qual_issue   <= 1'b0;
    end else begin
      qual_issue   <= |qual_pending;
      qual_pending <= (qual_pending & ~((|qual_pending) ? (4'd1 << qual_pick) : 4'd0)) | raise;
      if (skip_rate) begin
        known[Q_RATE] <= 1'b1;
      end
      if (qual_valid) begin
        known[qual_out_id] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    qual_id <= qual_pick;
    case (qual_pick)
      2'd0: begin
        qual_peak  <= rate_peak;
        qual_sum   <= bg_sum;
        qual_count <= {5'd0, bg_count};
      end
      2'd1: begin
        qual_peak  <= x2_peak;
        qual_sum   <= x2_sum;
        qual_count <= {line_half, 1'b1};
      end
      2'd2: begin
        qual_peak  <= x4_peak;
        qual_sum   <= x4_sum;
        qual_count <= {line_half, 1'b1};
      end
      default: begin
        qual_peak  <= x8_peak;
        qual_sum   <= x8_sum;
        qual_count <= {line_half, 1'b1};
      end
    endcase
    if (qual_valid) begin
      qual_value[qual_out_id] <= qual_out;
    end
    if (skip_rate) begin
      qual_value[Q_RATE] <= {CYC_Q_W{1'b0}};
    end
  end

  tkd_cyc_quality u_quality (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .in_valid   (qual_issue),
      .in_id      (qual_id),
      .in_peak    (qual_peak),
      .in_sum     (qual_sum),
      .in_count   (qual_count),
      .out_valid  (qual_valid),
      .out_id     (qual_out_id),
      .out_quality(qual_out)
  );

  assign q_rate = qual_value[Q_RATE];
  assign q_x2   = qual_value[Q_X2];
  assign q_x4   = qual_value[Q_X4];
  assign q_x8   = qual_value[Q_X8];

endmodule
