module tkd_fft_bf #(
    parameter LOG2N = 12,
    parameter STAGE = 0,
    parameter IN_W  = 16,
    parameter SHIFT = 0
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                en,
    input  wire [   LOG2N-1:0] in_pos,
    input  wire [    IN_W-1:0] in_re,
    input  wire [    IN_W-1:0] in_im,
    output reg  [   LOG2N-1:0] out_pos,
    output reg  [IN_W-SHIFT:0] out_re,
    output reg  [IN_W-SHIFT:0] out_im
);

  localparam SUM_W = IN_W + 1;
  localparam OUT_W = IN_W + 1 - SHIFT;
  localparam SPAN = 1 << (LOG2N - 1 - STAGE);
  localparam FLOP_MAX_BITS = 4096;
  localparam RAM_MIN_SPAN = 8;

  wire                    bf_second_half;
  wire                    bf_rotate;
  wire signed [SUM_W-1:0] bf_c_re;
  wire signed [SUM_W-1:0] bf_c_im;
  wire signed [SUM_W-1:0] bf_a_re;
  wire signed [SUM_W-1:0] bf_a_im;
  wire signed [SUM_W-1:0] bf_operand_re;
  wire signed [SUM_W-1:0] bf_operand_im;
  wire signed [SUM_W-1:0] bf_sum_re;
  wire signed [SUM_W-1:0] bf_sum_im;
  wire signed [SUM_W-1:0] bf_diff_re;
  wire signed [SUM_W-1:0] bf_diff_im;
  wire        [SUM_W-1:0] bf_write_re;
  wire        [SUM_W-1:0] bf_write_im;
  reg         [LOG2N-1:0] bf_pos_s1;
  reg         [SUM_W-1:0] bf_re_s1;
  reg         [SUM_W-1:0] bf_im_s1;
  wire        [OUT_W-1:0] bf_scaled_re;
  wire        [OUT_W-1:0] bf_scaled_im;

  assign bf_second_half = in_pos[LOG2N-1-STAGE];

  // odd stages rotate the lower input by -j in the second half of the block
  generate
    if (STAGE % 2 == 1) begin : g_rotate
      assign bf_rotate = in_pos[LOG2N-STAGE];
    end else begin : g_plain
      assign bf_rotate = 1'b0;
    end
  endgenerate

  assign bf_c_re = {in_re[IN_W-1], in_re};
  assign bf_c_im = {in_im[IN_W-1], in_im};

  // butterfly
  assign bf_operand_re = bf_rotate ? bf_c_im : bf_c_re;
  assign bf_operand_im = bf_rotate ? bf_c_re : bf_c_im;
  assign bf_sum_re = bf_a_re + bf_operand_re;
  assign bf_diff_re = bf_a_re - bf_operand_re;
  assign bf_sum_im = bf_rotate ? bf_a_im - bf_operand_im : bf_a_im + bf_operand_im;
  assign bf_diff_im = bf_rotate ? bf_a_im + bf_operand_im : bf_a_im - bf_operand_im;

  // feedback delay
  assign bf_write_re = bf_second_half ? bf_diff_re : bf_c_re;
  assign bf_write_im = bf_second_half ? bf_diff_im : bf_c_im;

  generate
    if (2 * SUM_W * SPAN > FLOP_MAX_BITS && SPAN >= RAM_MIN_SPAN) begin : g_ram
      tkd_fft_delay_ram #(
          .WIDTH(2 * SUM_W),
          .DELAY(SPAN)
      ) u_delay (
          .clk     (clk),
          .rst_n   (rst_n),
          .en      (en),
          .in_data ({bf_write_re, bf_write_im}),
          .out_data({bf_a_re, bf_a_im})
      );
    end else begin : g_flop
      tkd_fft_delay_flop #(
          .WIDTH(2 * SUM_W),
          .DELAY(SPAN)
      ) u_delay (
          .clk     (clk),
          .en      (en),
          .in_data ({bf_write_re, bf_write_im}),
          .out_data({bf_a_re, bf_a_im})
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (en) begin
      bf_re_s1 <= bf_second_half ? bf_sum_re : bf_a_re;
      bf_im_s1 <= bf_second_half ? bf_sum_im : bf_a_im;
    end
  end

  // halving truncates toward zero
  generate
    if (SHIFT != 0) begin : g_half
      wire [SUM_W-1:0] bf_biased_re;
      wire [SUM_W-1:0] bf_biased_im;
      wire             bf_unused_fraction;

      assign bf_biased_re = bf_re_s1 + {{(SUM_W - 1) {1'b0}}, bf_re_s1[SUM_W-1]};
      assign bf_biased_im = bf_im_s1 + {{(SUM_W - 1) {1'b0}}, bf_im_s1[SUM_W-1]};
      assign bf_scaled_re = bf_biased_re[SUM_W-1:1];
      assign bf_scaled_im = bf_biased_im[SUM_W-1:1];
      assign bf_unused_fraction = bf_biased_re[0] ^ bf_biased_im[0];
    end else begin : g_full
      assign bf_scaled_re = bf_re_s1;
      assign bf_scaled_im = bf_im_s1;
    end
  endgenerate

  always @(posedge clk) begin
    if (en) begin
      out_re <= bf_scaled_re;
      out_im <= bf_scaled_im;
    end
  end

  // positions
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_pos_s1 <= {LOG2N{1'b0}};
      out_pos   <= {LOG2N{1'b0}};
    end else if (en) begin
      bf_pos_s1 <= in_pos - SPAN[LOG2N-1:0];
      out_pos   <= bf_pos_s1;
    end
  end

endmodule
