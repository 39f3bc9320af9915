module tkd_cyc_window (
    clk,
    rst_n,
    clear,
    job_run,
    job_bw,
    job_dcode,
    angle,
    angle_valid,
    rate_lo,
    rate_hi,
    rate_empty,
    rate_sps,
    rate_clamped,
    line_half,
    line_span,
    line_start0,
    line_start1,
    line_start2
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cyc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire job_run;
  input wire [TKD_CYJ_BW_W-1:0] job_bw;
  input wire [TKD_DCODE_W-1:0] job_dcode;
  input wire [15:0] angle;
  input wire angle_valid;
  output reg [CYC_HALF_W-1:0] rate_lo;
  output reg [CYC_HALF_W-1:0] rate_hi;
  output reg rate_empty;
  output reg rate_sps;
  output reg rate_clamped;
  output reg [CYC_HALF_W-1:0] line_half;
  output reg [CYC_BIN_W-1:0] line_span;
  output wire [CYC_IDX_W-1:0] line_start0;
  output wire [CYC_IDX_W-1:0] line_start1;
  output wire [CYC_IDX_W-1:0] line_start2;

  // rate window and line half-width from the occupied bandwidth
  reg [3:0] win_step;
  reg [21:0] win_bw;
  reg [21:0] win_bw_lo;
  reg [21:0] win_bw_hi;
  reg win_bw_zero;
  reg [31:0] win_rate_min;
  reg [CYC_HALF_W-1:0] win_floor;
  reg [31:0] win_lo_low;
  reg [21:0] win_lo_high;
  reg [31:0] win_hi_low;
  reg [21:0] win_hi_high;
  reg [31:0] win_half_low;
  reg [21:0] win_half_high;
  reg [22:0] win_lo_raw;
  reg [22:0] win_hi_raw;
  reg [22:0] win_half_raw;
  reg [22:0] win_hi_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_step <= 4'd0;
    end else if (clear) begin
      win_step <= 4'd0;
    end else if (job_run && win_step != 4'd5) begin
      win_step <= win_step + 1'b1;
    end
  end

  always @(posedge clk) begin
    case (win_step)
      4'd0: begin
        win_bw <= {9'd0, job_bw} << ({1'b0, job_dcode} + 4'd3);
        win_bw_lo <= (job_bw > CYC_WIDTH_MARGIN) ? {9'd0, job_bw - CYC_WIDTH_MARGIN} << ({1'b0, job_dcode} + 4'd3)
            : 22'd0;
        win_bw_hi <= {8'd0, {1'b0, job_bw} + {1'b0, CYC_WIDTH_MARGIN}} << ({1'b0, job_dcode} + 4'd3);
        win_bw_zero <= job_bw == {TKD_CYJ_BW_W{1'b0}};
        win_rate_min <= CYC_RATE_MIN << job_dcode;
      end
      4'd1: begin
        win_lo_low    <= win_bw_lo[15:0] * CYC_WIN_LO[15:0];
        win_lo_high   <= win_bw_lo[21:16] * CYC_WIN_LO[15:0];
        win_hi_low    <= win_bw_hi[15:0] * CYC_WIN_HI[15:0];
        win_hi_high   <= win_bw_hi[21:16] * CYC_WIN_HI[15:0];
        win_half_low  <= win_bw[15:0] * CYC_WIN_HALF[15:0];
        win_half_high <= win_bw[21:16] * CYC_WIN_HALF[15:0];
        win_floor <= win_rate_min[CYC_FRAC_SHIFT+:CYC_HALF_W] - 1'b1;
      end
      4'd2: begin
        win_lo_raw   <= {1'b0, win_lo_high} + {7'd0, win_lo_low[31:16]};
        win_hi_sum   <= {1'b0, win_hi_high} + {7'd0, win_hi_low[31:16]};
        win_half_raw <= {1'b0, win_half_high} + {7'd0, win_half_low[31:16]};
      end
      4'd3: begin
        win_hi_raw <= win_hi_sum + {1'b0, win_bw_hi};
      end
      4'd4: begin
        rate_sps <= win_lo_raw > CYC_K_MAX;
        rate_lo <= (win_lo_raw < {11'd0, win_floor}) ? win_floor : win_lo_raw[CYC_HALF_W-1:0];
        rate_hi      <= (win_hi_raw > CYC_K_MAX) ? CYC_K_MAX[CYC_HALF_W-1:0] : win_hi_raw[CYC_HALF_W-1:0];
        rate_clamped <= win_hi_raw > CYC_K_MAX;
        rate_empty <= win_lo_raw > CYC_K_MAX || win_hi_raw < {11'd0, win_floor} || win_bw_zero;
        line_half    <= (win_half_raw == 23'd0) ? 12'd1
            : (win_half_raw > CYC_H_MAX) ? CYC_H_MAX[CYC_HALF_W-1:0] : win_half_raw[CYC_HALF_W-1:0];
      end
      default: begin
      end
    endcase
  end

  // line windows, centre (n a) >> 3
  reg [CYC_IDX_W-1:0] line_start[0:2];
  wire [CYC_IDX_W-1:0] angle_wide = {{(CYC_IDX_W - 16) {angle[15]}}, angle};
  wire [CYC_IDX_W-1:0] line_half_wide = {{(CYC_IDX_W - CYC_HALF_W) {1'b0}}, line_half};

  wire signed [CYC_IDX_W-1:0] centre_x2 = $signed(angle_wide) >>> 2;
  wire signed [CYC_IDX_W-1:0] centre_x4 = $signed(angle_wide) >>> 1;

  always @(posedge clk) begin
    line_span <= {line_half, 1'b0};
    if (angle_valid) begin
      line_start[0] <= centre_x2 - line_half_wide;
      line_start[1] <= centre_x4 - line_half_wide;
      line_start[2] <= angle_wide - line_half_wide;
    end
  end

  assign line_start0 = line_start[0];
  assign line_start1 = line_start[1];
  assign line_start2 = line_start[2];

  wire window_unused = ^{win_half_low[15:0], win_lo_low[15:0], win_hi_low[15:0], win_rate_min[CYC_FRAC_SHIFT-1:0],
      win_rate_min[31]};

endmodule
