module tkd_fft_sdf #(
    parameter LOG2N      = 12,
    parameter IN_W       = 16,
    parameter OUT_W      = 28,
    parameter TW_W       = 16,
    parameter SHIFT_MASK = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire             in_first,
    input  wire [ IN_W-1:0] in_re,
    input  wire [ IN_W-1:0] in_im,
    output reg              out_valid,
    output reg              out_first,
    output reg              out_last,
    output wire [LOG2N-1:0] out_bin,
    output wire [OUT_W-1:0] out_re,
    output wire [OUT_W-1:0] out_im
);

  localparam MULTS = (LOG2N - 1) / 2;
  localparam LATENCY = (1 << LOG2N) + 2 * LOG2N + 3 * MULTS - 2;
  localparam SETTLE_W = $clog2(LATENCY);
  localparam [LOG2N-1:0] FIRST_IN_POS = 1;

  function integer stage_width;
    input integer stage;
    integer i;
    begin
      stage_width = IN_W;
      for (i = 0; i <= stage; i = i + 1) begin
        stage_width = stage_width + 1 - ((SHIFT_MASK >> i) & 1);
      end
    end
  endfunction

  reg                 fft_en;
  reg                 fft_sync;
  reg                 fft_synced;
  reg                 fft_armed;
  reg  [SETTLE_W-1:0] fft_settle;
  wire                fft_live;
  reg                 fft_first_s1;
  reg                 fft_last_s1;
  reg  [   LOG2N-1:0] fft_next_pos;
  reg  [   LOG2N-1:0] fft_pos_s0;
  reg  [    IN_W-1:0] fft_re_s0;
  reg  [    IN_W-1:0] fft_im_s0;

  // input register and frame count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_en       <= 1'b0;
      fft_sync     <= 1'b0;
      fft_synced   <= 1'b0;
      fft_next_pos <= {LOG2N{1'b0}};
      fft_pos_s0   <= {LOG2N{1'b0}};
    end else begin
      fft_en <= in_valid;
      if (in_valid) begin
        fft_sync     <= in_first && (!fft_synced || fft_next_pos != {LOG2N{1'b0}});
        fft_synced   <= fft_synced || in_first;
        fft_pos_s0   <= in_first ? {LOG2N{1'b0}} : fft_next_pos;
        fft_next_pos <= (in_first ? {LOG2N{1'b0}} : fft_next_pos) + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      fft_re_s0 <= in_re;
      fft_im_s0 <= in_im;
    end
  end

  // output gating after a resync
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_armed  <= 1'b0;
      fft_settle <= {SETTLE_W{1'b0}};
    end else if (fft_en) begin
      if (fft_sync) begin
        fft_armed  <= 1'b1;
        fft_settle <= LATENCY[SETTLE_W-1:0] - 1'b1;
      end else if (fft_settle != {SETTLE_W{1'b0}}) begin
        fft_settle <= fft_settle - 1'b1;
      end
    end
  end

  assign fft_live = fft_armed && !fft_sync && fft_settle == {SETTLE_W{1'b0}};

  // stages
  genvar s;
  generate
    for (s = 0; s < LOG2N; s = s + 1) begin : g_stage
      localparam STAGE_IN_W = stage_width(s - 1);
      localparam STAGE_OUT_W = stage_width(s);
      localparam SHIFT = (SHIFT_MASK >> s) & 1;

      wire [ STAGE_IN_W-1:0] in_re_w;
      wire [ STAGE_IN_W-1:0] in_im_w;
      wire [      LOG2N-1:0] in_pos_w;
      wire [      LOG2N-1:0] bf_pos;
      wire [STAGE_OUT_W-1:0] bf_re;
      wire [STAGE_OUT_W-1:0] bf_im;
      wire [      LOG2N-1:0] out_pos_w;
      wire [STAGE_OUT_W-1:0] out_re_w;
      wire [STAGE_OUT_W-1:0] out_im_w;

      if (s == 0) begin : g_head
        assign in_re_w  = fft_re_s0;
        assign in_im_w  = fft_im_s0;
        assign in_pos_w = fft_pos_s0;
      end else begin : g_chain
        assign in_re_w  = g_stage[s-1].out_re_w;
        assign in_im_w  = g_stage[s-1].out_im_w;
        assign in_pos_w = g_stage[s-1].out_pos_w;
      end

      tkd_fft_bf #(
          .LOG2N(LOG2N),
          .STAGE(s),
          .IN_W (STAGE_IN_W),
          .SHIFT(SHIFT)
      ) u_bf (
          .clk    (clk),
          .rst_n  (rst_n),
          .en     (fft_en),
          .in_pos (in_pos_w),
          .in_re  (in_re_w),
          .in_im  (in_im_w),
          .out_pos(bf_pos),
          .out_re (bf_re),
          .out_im (bf_im)
      );

      if (s % 2 == 1 && s <= LOG2N - 2) begin : g_twiddle
        // twiddle exponent n3 * (k1 + 2 k2) within the pair's block of 2^LOG2M
        localparam LOG2M = LOG2N - s + 1;
        localparam N3_W = LOG2M - 2;
        localparam [LOG2N-1:0] TWIDDLE_LEAD = 4;

        wire [LOG2N-1:0] lead_pos;
        wire             lead_k1;
        wire             lead_k2;
        wire [ N3_W-1:0] lead_n3;
        reg  [LOG2M-1:0] exponent_q;
        wire [ TW_W-1:0] w_re;
        wire [ TW_W-1:0] w_im;
        reg  [LOG2N-1:0] mul_pos_s1;
        reg  [LOG2N-1:0] mul_pos_s2;
        reg  [LOG2N-1:0] mul_pos_s3;

        assign lead_pos = bf_pos + TWIDDLE_LEAD;
        assign lead_k1  = lead_pos[LOG2M-1];
        assign lead_k2  = lead_pos[LOG2M-2];
        assign lead_n3  = lead_pos[N3_W-1:0];

        always @(posedge clk) begin
          if (fft_en) begin
            exponent_q <= (lead_k1 ? {2'b00, lead_n3} : {LOG2M{1'b0}}) +
                (lead_k2 ? {1'b0, lead_n3, 1'b0} : {LOG2M{1'b0}});
          end
        end

        tkd_fft_twiddle #(
            .LOG2M(LOG2M),
            .TW_W (TW_W)
        ) u_twiddle (
            .clk     (clk),
            .en      (fft_en),
            .exponent(exponent_q),
            .w_re    (w_re),
            .w_im    (w_im)
        );

        tkd_fft_cmul #(
            .DATA_W(STAGE_OUT_W),
            .TW_W  (TW_W)
        ) u_cmul (
            .clk   (clk),
            .en    (fft_en),
            .in_re (bf_re),
            .in_im (bf_im),
            .w_re  (w_re),
            .w_im  (w_im),
            .out_re(out_re_w),
            .out_im(out_im_w)
        );

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            mul_pos_s1 <= {LOG2N{1'b0}};
            mul_pos_s2 <= {LOG2N{1'b0}};
            mul_pos_s3 <= {LOG2N{1'b0}};
          end else if (fft_en) begin
            mul_pos_s1 <= bf_pos;
            mul_pos_s2 <= mul_pos_s1;
            mul_pos_s3 <= mul_pos_s2;
          end
        end

        assign out_pos_w = mul_pos_s3;
      end else begin : g_direct
        assign out_pos_w = bf_pos;
        assign out_re_w  = bf_re;
        assign out_im_w  = bf_im;
      end
    end
  endgenerate

  // output flags, two registers behind the last stage's input like its data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_first_s1 <= 1'b0;
      fft_last_s1  <= 1'b0;
      out_valid    <= 1'b0;
      out_first    <= 1'b0;
      out_last     <= 1'b0;
    end else begin
      out_valid <= fft_en && fft_live;
      if (fft_en) begin
        fft_first_s1 <= g_stage[LOG2N-1].in_pos_w == FIRST_IN_POS;
        fft_last_s1  <= g_stage[LOG2N-1].in_pos_w == {LOG2N{1'b0}};
        out_first    <= fft_first_s1;
        out_last     <= fft_last_s1;
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < LOG2N; b = b + 1) begin : g_bin
      assign out_bin[b] = g_stage[LOG2N-1].out_pos_w[LOG2N-1-b];
    end
  endgenerate

  assign out_re = g_stage[LOG2N-1].out_re_w;
  assign out_im = g_stage[LOG2N-1].out_im_w;

endmodule
