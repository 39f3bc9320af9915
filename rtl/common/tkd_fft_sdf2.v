module tkd_fft_sdf2 #(
    parameter LOG2N      = 13,
    parameter IN_W       = 16,
    parameter OUT_W      = 29,
    parameter TW_W       = 16,
    parameter SHIFT_MASK = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_first,
    input  wire [ IN_W-1:0] in0_re,
    input  wire [ IN_W-1:0] in0_im,
    input  wire [ IN_W-1:0] in1_re,
    input  wire [ IN_W-1:0] in1_im,
    output reg              out_valid,
    output reg              out_first,
    output reg              out_last,
    output reg  [LOG2N-2:0] out_bin,
    output reg  [OUT_W-1:0] out0_re,
    output reg  [OUT_W-1:0] out0_im,
    output reg  [OUT_W-1:0] out1_re,
    output reg  [OUT_W-1:0] out1_im
);

  localparam HALF_LOG2N = LOG2N - 1;
  localparam HALF_MASK = SHIFT_MASK & ((1 << HALF_LOG2N) - 1);
  localparam FINAL_SHIFT = (SHIFT_MASK >> HALF_LOG2N) & 1;
  localparam CORE_W = core_width(IN_W);
  localparam SUM_W = CORE_W + 1;
  localparam HALF_N = 1 << HALF_LOG2N;
  localparam CORE_LATENCY = HALF_N + 2 * HALF_LOG2N + 3 * ((HALF_LOG2N - 1) / 2) - 2;
  localparam TWIDDLE_LEAD = 4;
  localparam LEAD_OFFSET = (HALF_N - (CORE_LATENCY + 2 - TWIDDLE_LEAD) % HALF_N) % HALF_N;

  function integer core_width;
    input integer base;
    integer i;
    begin
      core_width = base;
      for (i = 0; i < HALF_LOG2N; i = i + 1) begin
        core_width = core_width + 1 - ((SHIFT_MASK >> i) & 1);
      end
    end
  endfunction

  reg                   fft_en;
  reg                   fft_en_d1;
  reg                   fft_sync;
  reg                   fft_synced;
  reg  [HALF_LOG2N-1:0] fft_next_pos;

  wire                  even_valid;
  wire                  even_first;
  wire                  even_last;
  wire [HALF_LOG2N-1:0] even_bin;
  wire [    CORE_W-1:0] even_re;
  wire [    CORE_W-1:0] even_im;
  wire                  odd_valid;
  wire                  odd_first;
  wire                  odd_last;
  wire [HALF_LOG2N-1:0] odd_bin;
  wire [    CORE_W-1:0] odd_re;
  wire [    CORE_W-1:0] odd_im;
  wire                  fft_unused_odd;

  reg                   fft_core_live_q;
  wire                  fft_core_live;

  wire [HALF_LOG2N-1:0] fft_lead_pos;
  wire [HALF_LOG2N-1:0] fft_lead_bin;
  reg  [     LOG2N-1:0] fft_exponent;
  wire [      TW_W-1:0] fft_w_re;
  wire [      TW_W-1:0] fft_w_im;
  wire [    CORE_W-1:0] fft_prod_re;
  wire [    CORE_W-1:0] fft_prod_im;
  reg  [    CORE_W-1:0] fft_even_re_s1;
  reg  [    CORE_W-1:0] fft_even_im_s1;
  reg  [    CORE_W-1:0] fft_even_re_s2;
  reg  [    CORE_W-1:0] fft_even_im_s2;
  reg  [    CORE_W-1:0] fft_even_re_s3;
  reg  [    CORE_W-1:0] fft_even_im_s3;
  wire [     SUM_W-1:0] fft_a_re;
  wire [     SUM_W-1:0] fft_a_im;
  wire [     SUM_W-1:0] fft_t_re;
  wire [     SUM_W-1:0] fft_t_im;
  reg  [     SUM_W-1:0] fft_sum_re_s4;
  reg  [     SUM_W-1:0] fft_sum_im_s4;
  reg  [     SUM_W-1:0] fft_diff_re_s4;
  reg  [     SUM_W-1:0] fft_diff_im_s4;
  wire [     OUT_W-1:0] fft_sum_re;
  wire [     OUT_W-1:0] fft_sum_im;
  wire [     OUT_W-1:0] fft_diff_re;
  wire [     OUT_W-1:0] fft_diff_im;

  reg                   fft_live_s1;
  reg                   fft_live_s2;
  reg                   fft_live_s3;
  reg                   fft_live_s4;
  reg                   fft_first_s1;
  reg                   fft_first_s2;
  reg                   fft_first_s3;
  reg                   fft_first_s4;
  reg                   fft_last_s1;
  reg                   fft_last_s2;
  reg                   fft_last_s3;
  reg                   fft_last_s4;
  reg  [HALF_LOG2N-1:0] fft_bin_s1;
  reg  [HALF_LOG2N-1:0] fft_bin_s2;
  reg  [HALF_LOG2N-1:0] fft_bin_s3;
  reg  [HALF_LOG2N-1:0] fft_bin_s4;

  // half-size cores
  tkd_fft_sdf #(
      .LOG2N     (HALF_LOG2N),
      .IN_W      (IN_W),
      .OUT_W     (CORE_W),
      .TW_W      (TW_W),
      .SHIFT_MASK(HALF_MASK)
  ) u_even (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_re    (in0_re),
      .in_im    (in0_im),
      .out_valid(even_valid),
      .out_first(even_first),
      .out_last (even_last),
      .out_bin  (even_bin),
      .out_re   (even_re),
      .out_im   (even_im)
  );

  tkd_fft_sdf #(
      .LOG2N     (HALF_LOG2N),
      .IN_W      (IN_W),
      .OUT_W     (CORE_W),
      .TW_W      (TW_W),
      .SHIFT_MASK(HALF_MASK)
  ) u_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_first (in_first),
      .in_re    (in1_re),
      .in_im    (in1_im),
      .out_valid(odd_valid),
      .out_first(odd_first),
      .out_last (odd_last),
      .out_bin  (odd_bin),
      .out_re   (odd_re),
      .out_im   (odd_im)
  );

  // the odd core runs in step with the even core, so its flags are spare
  assign fft_unused_odd = ^{odd_valid, odd_first, odd_last, odd_bin};

  // resync detection, as in the cores
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_en       <= 1'b0;
      fft_en_d1    <= 1'b0;
      fft_sync     <= 1'b0;
      fft_synced   <= 1'b0;
      fft_next_pos <= {HALF_LOG2N{1'b0}};
    end else begin
      fft_en    <= in_valid;
      fft_en_d1 <= fft_en;
      if (in_valid) begin
        fft_sync     <= in_first && (!fft_synced || fft_next_pos != {HALF_LOG2N{1'b0}});
        fft_synced   <= fft_synced || in_first;
        fft_next_pos <= (in_first ? {HALF_LOG2N{1'b0}} : fft_next_pos) + 1'b1;
      end
    end
  end

  // the core's out_valid shows only in the cycle after each advance, so it
  // is held here for advances that come later
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_core_live_q <= 1'b0;
    end else if (fft_en_d1) begin
      fft_core_live_q <= even_valid;
    end
  end

  assign fft_core_live = fft_en_d1 ? even_valid : fft_core_live_q;

  // twiddle w_N^k, looked up four samples ahead from the input count, since
  // after a resync the core's out_bin settles too late when N/2 is 4
  genvar b;
  generate
    for (b = 0; b < HALF_LOG2N; b = b + 1) begin : g_reverse
      assign fft_lead_bin[b] = fft_lead_pos[HALF_LOG2N-1-b];
    end
  endgenerate

  assign fft_lead_pos = fft_next_pos + LEAD_OFFSET[HALF_LOG2N-1:0];

  always @(posedge clk) begin
    if (fft_en) begin
      fft_exponent <= {1'b0, fft_lead_bin};
    end
  end

  tkd_fft_twiddle #(
      .LOG2M(LOG2N),
      .TW_W (TW_W)
  ) u_twiddle (
      .clk     (clk),
      .en      (fft_en),
      .exponent(fft_exponent),
      .w_re    (fft_w_re),
      .w_im    (fft_w_im)
  );

  tkd_fft_cmul #(
      .DATA_W(CORE_W),
      .TW_W  (TW_W)
  ) u_cmul (
      .clk   (clk),
      .en    (fft_en),
      .in_re (odd_re),
      .in_im (odd_im),
      .w_re  (fft_w_re),
      .w_im  (fft_w_im),
      .out_re(fft_prod_re),
      .out_im(fft_prod_im)
  );

  // even path, matched to the multiplier
  always @(posedge clk) begin
    if (fft_en) begin
      fft_even_re_s1 <= even_re;
      fft_even_im_s1 <= even_im;
      fft_even_re_s2 <= fft_even_re_s1;
      fft_even_im_s2 <= fft_even_im_s1;
      fft_even_re_s3 <= fft_even_re_s2;
      fft_even_im_s3 <= fft_even_im_s2;
    end
  end

  // final butterfly
  assign fft_a_re = {fft_even_re_s3[CORE_W-1], fft_even_re_s3};
  assign fft_a_im = {fft_even_im_s3[CORE_W-1], fft_even_im_s3};
  assign fft_t_re = {fft_prod_re[CORE_W-1], fft_prod_re};
  assign fft_t_im = {fft_prod_im[CORE_W-1], fft_prod_im};

  always @(posedge clk) begin
    if (fft_en) begin
      fft_sum_re_s4  <= fft_a_re + fft_t_re;
      fft_sum_im_s4  <= fft_a_im + fft_t_im;
      fft_diff_re_s4 <= fft_a_re - fft_t_re;
      fft_diff_im_s4 <= fft_a_im - fft_t_im;
    end
  end

  // halving truncates toward zero
  generate
    if (FINAL_SHIFT != 0) begin : g_half
      wire [SUM_W-1:0] sum_re_biased;
      wire [SUM_W-1:0] sum_im_biased;
      wire [SUM_W-1:0] diff_re_biased;
      wire [SUM_W-1:0] diff_im_biased;
      wire             fft_unused_fraction;

      assign sum_re_biased = fft_sum_re_s4 + {{(SUM_W - 1) {1'b0}}, fft_sum_re_s4[SUM_W-1]};
      assign sum_im_biased = fft_sum_im_s4 + {{(SUM_W - 1) {1'b0}}, fft_sum_im_s4[SUM_W-1]};
      assign diff_re_biased = fft_diff_re_s4 + {{(SUM_W - 1) {1'b0}}, fft_diff_re_s4[SUM_W-1]};
      assign diff_im_biased = fft_diff_im_s4 + {{(SUM_W - 1) {1'b0}}, fft_diff_im_s4[SUM_W-1]};
      assign fft_sum_re = sum_re_biased[SUM_W-1:1];
      assign fft_sum_im = sum_im_biased[SUM_W-1:1];
      assign fft_diff_re = diff_re_biased[SUM_W-1:1];
      assign fft_diff_im = diff_im_biased[SUM_W-1:1];
      assign fft_unused_fraction = ^{sum_re_biased[0], sum_im_biased[0], diff_re_biased[0],
                                     diff_im_biased[0]};
    end else begin : g_full
      assign fft_sum_re  = fft_sum_re_s4;
      assign fft_sum_im  = fft_sum_im_s4;
      assign fft_diff_re = fft_diff_re_s4;
      assign fft_diff_im = fft_diff_im_s4;
    end
  endgenerate

  always @(posedge clk) begin
    if (fft_en) begin
      out0_re <= fft_sum_re;
      out0_im <= fft_sum_im;
      out1_re <= fft_diff_re;
      out1_im <= fft_diff_im;
    end
  end

  // frame flags, cleared along the pipe by a resync
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_live_s1  <= 1'b0;
      fft_live_s2  <= 1'b0;
      fft_live_s3  <= 1'b0;
      fft_live_s4  <= 1'b0;
      fft_first_s1 <= 1'b0;
      fft_first_s2 <= 1'b0;
      fft_first_s3 <= 1'b0;
      fft_first_s4 <= 1'b0;
      fft_last_s1  <= 1'b0;
      fft_last_s2  <= 1'b0;
      fft_last_s3  <= 1'b0;
      fft_last_s4  <= 1'b0;
      fft_bin_s1   <= {HALF_LOG2N{1'b0}};
      fft_bin_s2   <= {HALF_LOG2N{1'b0}};
      fft_bin_s3   <= {HALF_LOG2N{1'b0}};
      fft_bin_s4   <= {HALF_LOG2N{1'b0}};
      out_valid    <= 1'b0;
      out_first    <= 1'b0;
      out_last     <= 1'b0;
      out_bin      <= {HALF_LOG2N{1'b0}};
    end else begin
      out_valid <= fft_en && fft_live_s4 && !fft_sync;
      if (fft_en) begin
        fft_live_s1  <= fft_core_live && !fft_sync;
        fft_live_s2  <= fft_live_s1 && !fft_sync;
        fft_live_s3  <= fft_live_s2 && !fft_sync;
        fft_live_s4  <= fft_live_s3 && !fft_sync;
        fft_first_s1 <= even_first;
        fft_first_s2 <= fft_first_s1;
        fft_first_s3 <= fft_first_s2;
        fft_first_s4 <= fft_first_s3;
        fft_last_s1  <= even_last;
        fft_last_s2  <= fft_last_s1;
        fft_last_s3  <= fft_last_s2;
        fft_last_s4  <= fft_last_s3;
        fft_bin_s1   <= even_bin;
        fft_bin_s2   <= fft_bin_s1;
        fft_bin_s3   <= fft_bin_s2;
        fft_bin_s4   <= fft_bin_s3;
        out_first    <= fft_first_s4;
        out_last     <= fft_last_s4;
        out_bin      <= fft_bin_s4;
      end
    end
  end

endmodule
