module tkd_cyc_prefilter (
    clk,
    rst_n,
    clear,
    in_valid,
    in_tag,
    in_pad,
    in_mark,
    in_data,
    out_valid,
    out_tag,
    out_mark,
    out_data,
    out_raw
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam SLOTS = 2 * CYC_FILTER_LEAD + 1;
  localparam CENTRE = CYC_FILTER_LEAD;
  localparam TAPS = 6;
  localparam PRE_W = CYC_SMP_W + 1;
  localparam ACC_W = 32;
  localparam STAGES = 6;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [CYC_TAG_W-1:0] in_tag;
  input wire in_pad;
  input wire in_mark;
  input wire [2*TKD_CPX_W-1:0] in_data;
  output wire out_valid;
  output wire [CYC_TAG_W-1:0] out_tag;
  output wire out_mark;
  output wire [2*TKD_CPX_W-1:0] out_data;
  output wire [2*TKD_CPX_W-1:0] out_raw;

  integer slot;
  integer tap;
  genvar lane;

  // pair delay line, newest in slot 0
  reg [2*TKD_CPX_W-1:0] line_data[0:SLOTS-1];
  reg [CYC_TAG_W-1:0] line_tag[0:SLOTS-1];
  reg line_pad[0:SLOTS-1];
  reg line_mark[0:SLOTS-1];
  reg line_shifted;

  always @(posedge clk) begin
    if (in_valid) begin
      line_data[0] <= in_data;
      for (slot = 1; slot < SLOTS; slot = slot + 1) begin
        line_data[slot] <= line_data[slot-1];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_shifted <= 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        line_tag[slot]  <= CYC_TAG_NONE;
        line_pad[slot]  <= 1'b0;
        line_mark[slot] <= 1'b0;
      end
    end else if (clear) begin
      line_shifted <= 1'b0;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        line_tag[slot]  <= CYC_TAG_NONE;
        line_pad[slot]  <= 1'b0;
        line_mark[slot] <= 1'b0;
      end
    end else begin
      line_shifted <= in_valid;
      if (in_valid) begin
        line_tag[0]  <= in_tag;
        line_pad[0]  <= in_pad;
        line_mark[0] <= in_mark;
        for (slot = 1; slot < SLOTS; slot = slot + 1) begin
          line_tag[slot]  <= line_tag[slot-1];
          line_pad[slot]  <= line_pad[slot-1];
          line_mark[slot] <= line_mark[slot-1];
        end
      end
    end
  end

  // control along the pipe
  reg [STAGES-1:0] pipe_valid;
  reg [CYC_TAG_W-1:0] pipe_tag[0:STAGES-1];
  reg [STAGES-1:0] pipe_pad;
  reg [STAGES-1:0] pipe_mark;

  wire window_valid = line_shifted && line_tag[CENTRE] != CYC_TAG_NONE;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= {STAGES{1'b0}};
    end else if (clear) begin
      pipe_valid <= {STAGES{1'b0}};
    end else begin
      pipe_valid <= {pipe_valid[STAGES-2:0], window_valid};
    end
  end

  always @(posedge clk) begin
    pipe_tag[0] <= line_tag[CENTRE];
    pipe_pad[0] <= line_pad[CENTRE];
    pipe_mark[0] <= line_mark[CENTRE];
    for (slot = 1; slot < STAGES; slot = slot + 1) begin
      pipe_tag[slot]  <= pipe_tag[slot-1];
      pipe_pad[slot]  <= pipe_pad[slot-1];
      pipe_mark[slot] <= pipe_mark[slot-1];
    end
  end

  // flat samples, t(k) = x(2m + 13 - k) for output pair m. Samples of another
  // pass are taken as zero, because pass 2 follows pass 1 without a gap.
  wire [CYC_SMP_W-1:0] flat_re[0:2*SLOTS-1];
  wire [CYC_SMP_W-1:0] flat_im[0:2*SLOTS-1];

  genvar flat;
  generate
    for (flat = 0; flat < 2 * SLOTS; flat = flat + 1) begin : g_flat
      localparam HALF = (flat % 2 == 0) ? 1 : 0;
      wire in_pass = line_tag[flat/2] == line_tag[CENTRE];
      assign flat_re[flat] = in_pass ? line_data[flat/2][HALF*TKD_CPX_W+:CYC_SMP_W] : {CYC_SMP_W{1'b0}};
      assign flat_im[flat] = in_pass
          ? line_data[flat/2][HALF*TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W] : {CYC_SMP_W{1'b0}};
    end
  endgenerate

  // raw x(2m - 1) and x(2m) beside the output pair for the centroid
  reg [2*TKD_CPX_W-1:0] raw_pipe[0:STAGES-1];

  always @(posedge clk) begin
    raw_pipe[0] <= {flat_im[13], flat_re[13], flat_im[14], flat_re[14]};
    for (slot = 1; slot < STAGES; slot = slot + 1) begin
      raw_pipe[slot] <= raw_pipe[slot-1];
    end
  end

  assign out_raw = raw_pipe[STAGES-1];

  function signed [15:0] tap_value;
    input integer index;
    begin
      case (index)
        0: tap_value = CYC_H0;
        1: tap_value = CYC_H2;
        2: tap_value = CYC_H4;
        3: tap_value = CYC_H6;
        4: tap_value = CYC_H8;
        default: tap_value = CYC_H10;
      endcase
    end
  endfunction

  // one filter per sample and part, lane 0/1 even re/im, lane 2/3 odd re/im
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      localparam ODD = lane / 2;
      localparam IMAG = lane % 2;
      localparam BASE = 2 - ODD;

      wire signed [CYC_SMP_W-1:0] sample[0:2*SLOTS-1];
      reg signed [PRE_W-1:0] pre_s1[0:TAPS-1];
      reg signed [CYC_SMP_W-1:0] centre_s1;
      reg signed [ACC_W-1:0] prod_s2[0:TAPS-1];
      reg signed [ACC_W-1:0] centre_s2;
      reg signed [ACC_W-1:0] sum_s3[0:3];
      reg signed [ACC_W-1:0] sum_s4[0:1];
      reg signed [ACC_W-1:0] sum_s5;
      reg [CYC_SMP_W-1:0] out_s6;
      wire signed [ACC_W-1:0] round_s5 = (sum_s5 + (1 <<< 14)) >>> 15;

      genvar k;
      for (k = 0; k < 2 * SLOTS; k = k + 1) begin : g_sample
        assign sample[k] = (IMAG != 0) ? flat_im[k] : flat_re[k];
      end

      // symmetric pre-add
      always @(posedge clk) begin
        for (tap = 0; tap < TAPS; tap = tap + 1) begin
          pre_s1[tap] <= {sample[BASE+2*tap][CYC_SMP_W-1], sample[BASE+2*tap]}
              + {sample[BASE+22-2*tap][CYC_SMP_W-1], sample[BASE+22-2*tap]};
        end
        centre_s1 <= sample[BASE+11];
      end

      // products
      always @(posedge clk) begin
        for (tap = 0; tap < TAPS; tap = tap + 1) begin
          prod_s2[tap] <= pre_s1[tap] * tap_value(tap);
        end
        centre_s2 <= {{(ACC_W - CYC_SMP_W - CYC_HC_SHIFT) {centre_s1[CYC_SMP_W-1]}}, centre_s1,
                      {CYC_HC_SHIFT{1'b0}}};
      end

      // adder tree
      always @(posedge clk) begin
        sum_s3[0] <= prod_s2[0] + prod_s2[1];
        sum_s3[1] <= prod_s2[2] + prod_s2[3];
        sum_s3[2] <= prod_s2[4] + prod_s2[5];
        sum_s3[3] <= centre_s2;
        sum_s4[0] <= sum_s3[0] + sum_s3[1];
        sum_s4[1] <= sum_s3[2] + sum_s3[3];
        sum_s5    <= sum_s4[0] + sum_s4[1];
      end

      // round, saturate, zero past the capture
      always @(posedge clk) begin
        if (pipe_pad[STAGES-2]) begin
          out_s6 <= {CYC_SMP_W{1'b0}};
        end else if (round_s5 > 32767) begin
          out_s6 <= 16'h7fff;
        end else if (round_s5 < -32768) begin
          out_s6 <= 16'h8000;
        end else begin
          out_s6 <= round_s5[CYC_SMP_W-1:0];
        end
      end

      assign out_data[ODD*TKD_CPX_W+IMAG*CYC_SMP_W+:CYC_SMP_W] = out_s6;
    end
  endgenerate

  assign out_valid = pipe_valid[STAGES-1];
  assign out_tag   = pipe_tag[STAGES-1];
  assign out_mark  = pipe_mark[STAGES-1];

endmodule
