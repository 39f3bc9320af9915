module tkd_tim_rrc (
    clk,
    rrc_valid_s14,
    rrc_first_s14,
    rrc_lane_s14,
    rrc_bank_s14,
    rrc_count_s14,
    rrc_index_s14,
    rrc_a_re_s14,
    rrc_a_im_s14,
    rrc_b_re_s14,
    rrc_b_im_s14,
    rrc_shift_s23,
    rrc_out_s22,
    rrc_out_s24,
    rrc_strobe_s24,
    rrc_re_s24,
    rrc_im_s24
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire rrc_valid_s14;
  input wire rrc_first_s14;
  input wire [TKD_LANE_W-1:0] rrc_lane_s14;
  input wire [TKD_BANK_W-1:0] rrc_bank_s14;
  input wire [1:0] rrc_count_s14;
  input wire [1:0] rrc_index_s14;
  input wire [TKD_SMP_W-1:0] rrc_a_re_s14;
  input wire [TKD_SMP_W-1:0] rrc_a_im_s14;
  input wire [TKD_SMP_W-1:0] rrc_b_re_s14;
  input wire [TKD_SMP_W-1:0] rrc_b_im_s14;
  input wire [TKD_HS_SHIFT_W-1:0] rrc_shift_s23;
  output wire rrc_out_s22;
  output wire rrc_out_s24;
  output wire rrc_strobe_s24;
  output reg [TKD_SMP_W-1:0] rrc_re_s24;
  output reg [TKD_SMP_W-1:0] rrc_im_s24;

  integer tap;
  integer stage;

  // delay line u(i-1) .. u(i-64) per lane, read and written in s14
  reg [TKD_CPX_W-1:0] rrc_line[0:TKD_LANES*TIM_LINE-1];
  reg [TKD_CPX_W-1:0] rrc_old_s14[0:TIM_LINE-1];
  reg [TKD_CPX_W-1:0] rrc_window_s14[0:TIM_TAPS-1];
  reg [TKD_CPX_W-1:0] rrc_new_s14[0:TIM_LINE-1];
  wire [TKD_CPX_W-1:0] rrc_a_s14;
  wire [TKD_CPX_W-1:0] rrc_b_s14;
  wire rrc_take_b_s14;
  wire rrc_out_s14;
  wire rrc_odd_symbol_s14;

  assign rrc_a_s14 = {rrc_a_im_s14, rrc_a_re_s14};
  assign rrc_b_s14 = {rrc_b_im_s14, rrc_b_re_s14};

  // only the even output of a pair is filtered
  assign rrc_take_b_s14 = rrc_count_s14 == 2'd2 && rrc_index_s14[0];
  assign rrc_out_s14 = rrc_valid_s14 && (rrc_count_s14 == 2'd2 || (rrc_count_s14 == 2'd1 && !rrc_index_s14[0]));
  assign rrc_odd_symbol_s14 = rrc_index_s14[1] ^ rrc_take_b_s14;

  always @(*) begin
    for (tap = 0; tap < TIM_LINE; tap = tap + 1) begin
      rrc_old_s14[tap] = rrc_first_s14 ? {TKD_CPX_W{1'b0}} : rrc_line[rrc_lane_s14*TIM_LINE+tap];
    end
    rrc_window_s14[0] = rrc_take_b_s14 ? rrc_b_s14 : rrc_a_s14;
    rrc_window_s14[1] = rrc_take_b_s14 ? rrc_a_s14 : rrc_old_s14[0];
    for (tap = 2; tap < TIM_TAPS; tap = tap + 1) begin
      rrc_window_s14[tap] = rrc_take_b_s14 ? rrc_old_s14[tap-2] : rrc_old_s14[tap-1];
    end
    case (rrc_count_s14)
      2'd1: begin
        rrc_new_s14[0] = rrc_a_s14;
        for (tap = 1; tap < TIM_LINE; tap = tap + 1) begin
          rrc_new_s14[tap] = rrc_old_s14[tap-1];
        end
      end
      2'd2: begin
        rrc_new_s14[0] = rrc_b_s14;
        rrc_new_s14[1] = rrc_a_s14;
        for (tap = 2; tap < TIM_LINE; tap = tap + 1) begin
          rrc_new_s14[tap] = rrc_old_s14[tap-2];
        end
      end
      default: begin
        for (tap = 0; tap < TIM_LINE; tap = tap + 1) begin
          rrc_new_s14[tap] = rrc_old_s14[tap];
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (rrc_valid_s14) begin
      for (tap = 0; tap < TIM_LINE; tap = tap + 1) begin
        rrc_line[rrc_lane_s14*TIM_LINE+tap] <= rrc_new_s14[tap];
      end
    end
  end

  // window
  reg [TKD_CPX_W-1:0] rrc_window_s15[0:TIM_TAPS-1];
  reg [TKD_BANK_W-1:0] rrc_bank_s15;

  always @(posedge clk) begin
    for (tap = 0; tap < TIM_TAPS; tap = tap + 1) begin
      rrc_window_s15[tap] <= rrc_window_s14[tap];
    end
    rrc_bank_s15 <= rrc_bank_s14;
  end

  // pre-add of the symmetric taps
  wire [TIM_HALF_TAPS*TKD_SMP_W-1:0] rrc_taps_s15;
  reg signed [TIM_PRE_W-1:0] rrc_pre_re_s16[0:TIM_HALF_TAPS-1];
  reg signed [TIM_PRE_W-1:0] rrc_pre_im_s16[0:TIM_HALF_TAPS-1];
  reg [TIM_HALF_TAPS*TKD_SMP_W-1:0] rrc_taps_s16;

  tkd_tim_rrc_rom u_rom (
      .bank(rrc_bank_s15),
      .taps(rrc_taps_s15)
  );

  function automatic signed [TIM_PRE_W-1:0] widen;
    input [TKD_SMP_W-1:0] value;
    begin
      widen = $signed({value[TKD_SMP_W-1], value});
    end
  endfunction

  always @(posedge clk) begin
    for (tap = 0; tap < TIM_HALF_TAPS - 1; tap = tap + 1) begin
      rrc_pre_re_s16[tap] <= widen(rrc_window_s15[tap][TKD_SMP_W-1:0])
          + widen(rrc_window_s15[TIM_TAPS-1-tap][TKD_SMP_W-1:0]);
      rrc_pre_im_s16[tap] <= widen(rrc_window_s15[tap][TKD_CPX_W-1:TKD_SMP_W])
          + widen(rrc_window_s15[TIM_TAPS-1-tap][TKD_CPX_W-1:TKD_SMP_W]);
    end
    rrc_pre_re_s16[TIM_HALF_TAPS-1] <= widen(rrc_window_s15[TIM_HALF_TAPS-1][TKD_SMP_W-1:0]);
    rrc_pre_im_s16[TIM_HALF_TAPS-1] <= widen(rrc_window_s15[TIM_HALF_TAPS-1][TKD_CPX_W-1:TKD_SMP_W]);
    rrc_taps_s16 <= rrc_taps_s15;
  end

  // products
  reg signed [TIM_PROD_W-1:0] rrc_prod_re_s17[0:TIM_HALF_TAPS-1];
  reg signed [TIM_PROD_W-1:0] rrc_prod_im_s17[0:TIM_HALF_TAPS-1];

  always @(posedge clk) begin
    for (tap = 0; tap < TIM_HALF_TAPS; tap = tap + 1) begin
      rrc_prod_re_s17[tap] <= rrc_pre_re_s16[tap] * $signed(rrc_taps_s16[tap*TKD_SMP_W+:TKD_SMP_W]);
      rrc_prod_im_s17[tap] <= rrc_pre_im_s16[tap] * $signed(rrc_taps_s16[tap*TKD_SMP_W+:TKD_SMP_W]);
    end
  end

  // adder tree, 33 to 1 in six levels
  function automatic signed [TIM_SUM_W-1:0] wide;
    input signed [TIM_PROD_W-1:0] value;
    begin
      wide = {{TIM_SUM_W - TIM_PROD_W{value[TIM_PROD_W-1]}}, value};
    end
  endfunction

  reg signed [TIM_SUM_W-1:0] rrc_l1_re_s18[0:16];
  reg signed [TIM_SUM_W-1:0] rrc_l1_im_s18[0:16];
  reg signed [TIM_SUM_W-1:0] rrc_l2_re_s19[0:8];
  reg signed [TIM_SUM_W-1:0] rrc_l2_im_s19[0:8];
  reg signed [TIM_SUM_W-1:0] rrc_l3_re_s20[0:4];
  reg signed [TIM_SUM_W-1:0] rrc_l3_im_s20[0:4];
  reg signed [TIM_SUM_W-1:0] rrc_l4_re_s21[0:2];
  reg signed [TIM_SUM_W-1:0] rrc_l4_im_s21[0:2];
  reg signed [TIM_SUM_W-1:0] rrc_l5_re_s22[0:1];
  reg signed [TIM_SUM_W-1:0] rrc_l5_im_s22[0:1];
  reg signed [TIM_SUM_W-1:0] rrc_sum_re_s23;
  reg signed [TIM_SUM_W-1:0] rrc_sum_im_s23;

  always @(posedge clk) begin
    for (tap = 0; tap < 16; tap = tap + 1) begin
      rrc_l1_re_s18[tap] <= wide(rrc_prod_re_s17[2*tap]) + wide(rrc_prod_re_s17[2*tap+1]);
      rrc_l1_im_s18[tap] <= wide(rrc_prod_im_s17[2*tap]) + wide(rrc_prod_im_s17[2*tap+1]);
    end
    rrc_l1_re_s18[16] <= wide(rrc_prod_re_s17[32]);
    rrc_l1_im_s18[16] <= wide(rrc_prod_im_s17[32]);

    for (tap = 0; tap < 8; tap = tap + 1) begin
      rrc_l2_re_s19[tap] <= rrc_l1_re_s18[2*tap] + rrc_l1_re_s18[2*tap+1];
      rrc_l2_im_s19[tap] <= rrc_l1_im_s18[2*tap] + rrc_l1_im_s18[2*tap+1];
    end
    rrc_l2_re_s19[8] <= rrc_l1_re_s18[16];
    rrc_l2_im_s19[8] <= rrc_l1_im_s18[16];

    for (tap = 0; tap < 4; tap = tap + 1) begin
      rrc_l3_re_s20[tap] <= rrc_l2_re_s19[2*tap] + rrc_l2_re_s19[2*tap+1];
      rrc_l3_im_s20[tap] <= rrc_l2_im_s19[2*tap] + rrc_l2_im_s19[2*tap+1];
    end
    rrc_l3_re_s20[4] <= rrc_l2_re_s19[8];
    rrc_l3_im_s20[4] <= rrc_l2_im_s19[8];

    rrc_l4_re_s21[0] <= rrc_l3_re_s20[0] + rrc_l3_re_s20[1];
    rrc_l4_im_s21[0] <= rrc_l3_im_s20[0] + rrc_l3_im_s20[1];
    rrc_l4_re_s21[1] <= rrc_l3_re_s20[2] + rrc_l3_re_s20[3];
    rrc_l4_im_s21[1] <= rrc_l3_im_s20[2] + rrc_l3_im_s20[3];
    rrc_l4_re_s21[2] <= rrc_l3_re_s20[4];
    rrc_l4_im_s21[2] <= rrc_l3_im_s20[4];

    rrc_l5_re_s22[0] <= rrc_l4_re_s21[0] + rrc_l4_re_s21[1];
    rrc_l5_im_s22[0] <= rrc_l4_im_s21[0] + rrc_l4_im_s21[1];
    rrc_l5_re_s22[1] <= rrc_l4_re_s21[2];
    rrc_l5_im_s22[1] <= rrc_l4_im_s21[2];

    rrc_sum_re_s23 <= rrc_l5_re_s22[0] + rrc_l5_re_s22[1];
    rrc_sum_im_s23 <= rrc_l5_im_s22[0] + rrc_l5_im_s22[1];
  end

  // sat(rnd(acc, 15 - shift), 16), with rnd(x, k) taken as (trn(x, k - 1) + 1) >> 1
  function automatic [TKD_SMP_W-1:0] round_shifted;
    input [TIM_SUM_W-1:0] value;
    input [TKD_HS_SHIFT_W-1:0] shift;
    reg [3:0] drop;
    reg signed [TIM_SUM_W-1:0] kept;
    reg signed [TIM_SUM_W-1:0] rounded;
    begin
      drop = 4'd14 - shift;
      kept = $signed(value) >>> drop;
      rounded = (kept + 1) >>> 1;
      if (rounded > 40'sd32767) begin
        round_shifted = 16'h7fff;
      end else if (rounded < -40'sd32768) begin
        round_shifted = 16'h8000;
      end else begin
        round_shifted = rounded[TKD_SMP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    rrc_re_s24 <= round_shifted(rrc_sum_re_s23, rrc_shift_s23);
    rrc_im_s24 <= round_shifted(rrc_sum_im_s23, rrc_shift_s23);
  end

  // output and strobe flags
  reg rrc_out_delay[15:24];
  reg rrc_strobe_delay[15:24];

  always @(posedge clk) begin
    rrc_out_delay[15] <= rrc_out_s14;
    rrc_strobe_delay[15] <= !rrc_odd_symbol_s14;
    for (stage = 16; stage <= 24; stage = stage + 1) begin
      rrc_out_delay[stage] <= rrc_out_delay[stage-1];
      rrc_strobe_delay[stage] <= rrc_strobe_delay[stage-1];
    end
  end

  assign rrc_out_s22 = rrc_out_delay[22];
  assign rrc_out_s24 = rrc_out_delay[24];
  assign rrc_strobe_s24 = rrc_strobe_delay[24];

endmodule
