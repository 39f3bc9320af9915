module tkd_ddc_cic (
    clk,
    rst_n,
    clear,
    dcode,
    in_valid,
    in_data,
    out_valid,
    out_data
);
  `include "tkd_defs.vh"
  `include "tkd_ddc_defs.vh"
  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire in_valid;
  input wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] in_data;
  output reg out_valid;
  output wire [TKD_DDC_CHANNELS*TKD_DDC_DATA_W-1:0] out_data;

  localparam N = TKD_DDC_CIC_ORDER;
  localparam H = TKD_DDC_CIC_HALF_W;
  localparam EXT_W = H - TKD_DDC_DATA_W;
  localparam WINDOW_W = TKD_DDC_DATA_W + 1;
  localparam CARRY_PAD = H - 1;
  localparam ROUND_PAD = TKD_DDC_DATA_W - 1;

  // every stage runs its upper half one cycle after its lower half, with the
  // carry registered in between, to keep each add to 21 bits
  reg [N:1] ddc_cic_integ_valid;
  reg [N+1:1] ddc_cic_comb_valid;
  reg ddc_cic_round_valid;
  reg [TKD_DDC_RATIO_W-1:0] ddc_cic_phase_count;

  wire [TKD_DDC_RATIO_W-1:0] ddc_cic_ratio_last =
      {TKD_DDC_RATIO_W{1'b1}} >> (TKD_DDC_RATIO_W - dcode);
  wire ddc_cic_take = ddc_cic_integ_valid[N] && (ddc_cic_phase_count == ddc_cic_ratio_last);
  wire [N:0] ddc_cic_integ_tag = {ddc_cic_integ_valid, in_valid};
  wire [N+1:0] ddc_cic_comb_tag = {ddc_cic_comb_valid, ddc_cic_take};
  // dcode 0 never feeds the cic, the guard only keeps the select in range
  wire [TKD_DCODE_W-1:0] ddc_cic_shift_code = (dcode == {TKD_DCODE_W{1'b0}}) ? 1 : dcode;
  wire [TKD_DDC_RATIO_W-1:0] ddc_cic_window_lsb = N * ddc_cic_shift_code - 1;

  // valid tags and decimation phase
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_cic_integ_valid <= {N{1'b0}};
      ddc_cic_comb_valid <= {(N + 1) {1'b0}};
      ddc_cic_phase_count <= {TKD_DDC_RATIO_W{1'b0}};
      ddc_cic_round_valid <= 1'b0;
      out_valid <= 1'b0;
    end else if (clear) begin
      ddc_cic_integ_valid <= {N{1'b0}};
      ddc_cic_comb_valid <= {(N + 1) {1'b0}};
      ddc_cic_phase_count <= {TKD_DDC_RATIO_W{1'b0}};
      ddc_cic_round_valid <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      ddc_cic_integ_valid <= {ddc_cic_integ_valid[N-1:1], in_valid};
      ddc_cic_comb_valid  <= {ddc_cic_comb_valid[N:1], ddc_cic_take};
      if (ddc_cic_integ_valid[N]) begin
        ddc_cic_phase_count <= ddc_cic_take ? {TKD_DDC_RATIO_W{1'b0}} : ddc_cic_phase_count + 1'b1;
      end
      ddc_cic_round_valid <= ddc_cic_comb_valid[N+1];
      out_valid <= ddc_cic_round_valid;
    end
  end

  genvar c;
  generate
    for (c = 0; c < TKD_DDC_CHANNELS; c = c + 1) begin : g_channel
      reg [H-1:0] ddc_cic_integ_lo[1:N];
      reg [H-1:0] ddc_cic_integ_hi[1:N];
      reg ddc_cic_integ_carry[1:N];
      reg [H-1:0] ddc_cic_comb_lo[1:N];
      reg [H-1:0] ddc_cic_comb_hi[1:N];
      reg ddc_cic_comb_carry[1:N];
      reg [H-1:0] ddc_cic_delay_lo[1:N];
      reg [H-1:0] ddc_cic_delay_hi[1:N];
      reg [H-1:0] ddc_cic_comb_lo_d;
      reg ddc_cic_in_sign_d;
      reg [WINDOW_W-1:0] ddc_cic_window;
      reg [TKD_DDC_DATA_W-1:0] ddc_cic_rounded;
      reg [H-1:0] ddc_cic_integ_in_lo[1:N];
      reg [H-1:0] ddc_cic_integ_in_hi[1:N];
      reg [H-1:0] ddc_cic_comb_in_lo[1:N];
      reg [H-1:0] ddc_cic_comb_in_hi[1:N];
      reg [H:0] ddc_cic_integ_lo_next[1:N];
      reg [H-1:0] ddc_cic_integ_hi_next[1:N];
      reg [H:0] ddc_cic_comb_lo_next[1:N];
      reg [H-1:0] ddc_cic_comb_hi_next[1:N];
      integer k;

      wire [TKD_DDC_DATA_W-1:0] ddc_cic_sample = in_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W];
      wire ddc_cic_sign = ddc_cic_sample[TKD_DDC_DATA_W-1];
      wire [TKD_DDC_CIC_W-1:0] ddc_cic_comb_out = {ddc_cic_comb_hi[N], ddc_cic_comb_lo_d};
      wire [WINDOW_W-1:0] ddc_cic_window_next = ddc_cic_comb_out[ddc_cic_window_lsb+:WINDOW_W];

      // stage inputs
      always @(*) begin
        ddc_cic_integ_in_lo[1] = {{EXT_W{ddc_cic_sign}}, ddc_cic_sample};
        ddc_cic_integ_in_hi[1] = {H{ddc_cic_in_sign_d}};
        ddc_cic_comb_in_lo[1]  = ddc_cic_integ_lo[N];
        ddc_cic_comb_in_hi[1]  = ddc_cic_integ_hi[N];
        for (k = 2; k <= N; k = k + 1) begin
          ddc_cic_integ_in_lo[k] = ddc_cic_integ_lo[k-1];
          ddc_cic_integ_in_hi[k] = ddc_cic_integ_hi[k-1];
          ddc_cic_comb_in_lo[k]  = ddc_cic_comb_lo[k-1];
          ddc_cic_comb_in_hi[k]  = ddc_cic_comb_hi[k-1];
        end
      end

      // both halves of every stage, combs subtract by adding the complement
      always @(*) begin
        for (k = 1; k <= N; k = k + 1) begin
          ddc_cic_integ_lo_next[k] = {1'b0, ddc_cic_integ_lo[k]} + {1'b0, ddc_cic_integ_in_lo[k]};
          ddc_cic_integ_hi_next[k] = ddc_cic_integ_hi[k] + ddc_cic_integ_in_hi[k]
              + {{CARRY_PAD{1'b0}}, ddc_cic_integ_carry[k]};
          ddc_cic_comb_lo_next[k] = {1'b0, ddc_cic_comb_in_lo[k]} + {1'b0, ~ddc_cic_delay_lo[k]}
              + {{H{1'b0}}, 1'b1};
          ddc_cic_comb_hi_next[k] = ddc_cic_comb_in_hi[k] + ~ddc_cic_delay_hi[k]
              + {{CARRY_PAD{1'b0}}, ddc_cic_comb_carry[k]};
        end
      end

      // integrators at the input rate
      always @(posedge clk) begin
        if (clear) begin
          ddc_cic_in_sign_d <= 1'b0;
          for (k = 1; k <= N; k = k + 1) begin
            ddc_cic_integ_lo[k]    <= {H{1'b0}};
            ddc_cic_integ_hi[k]    <= {H{1'b0}};
            ddc_cic_integ_carry[k] <= 1'b0;
          end
        end else begin
          if (in_valid) begin
            ddc_cic_in_sign_d <= ddc_cic_sign;
          end
          for (k = 1; k <= N; k = k + 1) begin
            if (ddc_cic_integ_tag[k-1]) begin
              ddc_cic_integ_lo[k]    <= ddc_cic_integ_lo_next[k][H-1:0];
              ddc_cic_integ_carry[k] <= ddc_cic_integ_lo_next[k][H];
            end
            if (ddc_cic_integ_tag[k]) begin
              ddc_cic_integ_hi[k] <= ddc_cic_integ_hi_next[k];
            end
          end
        end
      end

      // combs at the decimated rate
      always @(posedge clk) begin
        if (clear) begin
          for (k = 1; k <= N; k = k + 1) begin
            ddc_cic_comb_lo[k]    <= {H{1'b0}};
            ddc_cic_comb_hi[k]    <= {H{1'b0}};
            ddc_cic_comb_carry[k] <= 1'b0;
            ddc_cic_delay_lo[k]   <= {H{1'b0}};
            ddc_cic_delay_hi[k]   <= {H{1'b0}};
          end
        end else begin
          for (k = 1; k <= N; k = k + 1) begin
            if (ddc_cic_comb_tag[k-1]) begin
              ddc_cic_comb_lo[k]    <= ddc_cic_comb_lo_next[k][H-1:0];
              ddc_cic_comb_carry[k] <= ddc_cic_comb_lo_next[k][H];
              ddc_cic_delay_lo[k]   <= ddc_cic_comb_in_lo[k];
            end
            if (ddc_cic_comb_tag[k]) begin
              ddc_cic_comb_hi[k]  <= ddc_cic_comb_hi_next[k];
              ddc_cic_delay_hi[k] <= ddc_cic_comb_in_hi[k];
            end
          end
        end
      end

      // deskew, keep one bit below the output lsb, round half up by adding it
      always @(posedge clk) begin
        if (ddc_cic_comb_tag[N]) begin
          ddc_cic_comb_lo_d <= ddc_cic_comb_lo[N];
        end
        ddc_cic_window <= ddc_cic_window_next;
      end

      always @(posedge clk) begin
        ddc_cic_rounded <= ddc_cic_window[WINDOW_W-1:1] + {{ROUND_PAD{1'b0}}, ddc_cic_window[0]};
      end

      assign out_data[c*TKD_DDC_DATA_W+:TKD_DDC_DATA_W] = ddc_cic_rounded;
    end
  endgenerate

endmodule
