module tkd_tim_gardner (
    clk,
    rst_n,
    gar_valid_s24,
    gar_first_s24,
    gar_lane_s24,
    gar_bank_s24,
    gar_out_s24,
    gar_strobe_s24,
    gar_re_s24,
    gar_im_s24,
    gar_queue_we,
    gar_queue_lane,
    gar_queue_index,
    gar_queue_corr
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire gar_valid_s24;
  input wire gar_first_s24;
  input wire [TKD_LANE_W-1:0] gar_lane_s24;
  input wire [TKD_BANK_W-1:0] gar_bank_s24;
  input wire gar_out_s24;
  input wire gar_strobe_s24;
  input wire [TKD_SMP_W-1:0] gar_re_s24;
  input wire [TKD_SMP_W-1:0] gar_im_s24;
  output reg gar_queue_we;
  output reg [TKD_LANE_W-1:0] gar_queue_lane;
  output reg [TIM_QUEUE_W-1:0] gar_queue_index;
  output reg [TIM_CORR_W-1:0] gar_queue_corr;

  integer stage;

  // loop gains for bnt 0.002, zeta 0.707
  function automatic [2*TIM_GAIN_W-1:0] gains;
    input [TKD_BANK_W-1:0] bank;
    begin
      case (bank)
        3'd0: gains = {17'd41387, 17'd28259};
        3'd1: gains = {17'd18614, 17'd12710};
        3'd2: gains = {17'd12103, 17'd8264};
        3'd3: gains = {17'd9020, 17'd6159};
        3'd4: gains = {17'd7214, 17'd4926};
        3'd5: gains = {17'd6050, 17'd4131};
        3'd6: gains = {17'd5239, 17'd3578};
        default: gains = {2 * TIM_GAIN_W{1'b0}};
      endcase
    end
  endfunction

  // token state along the loop
  reg gar_valid[25:31];
  reg gar_first[25:31];
  reg gar_symbol[25:31];
  reg [TKD_LANE_W-1:0] gar_lane[25:31];
  reg [TKD_BANK_W-1:0] gar_bank[25:29];

  // last on-time and mid-point samples per lane, read and written in s24
  reg [TKD_LANES-1:0] gar_started;
  reg [TKD_CPX_W-1:0] gar_strobe_z[0:TKD_LANES-1];
  reg [TKD_CPX_W-1:0] gar_mid_z[0:TKD_LANES-1];
  wire gar_started_s24;
  wire [TKD_CPX_W-1:0] gar_strobe_z_s24;
  wire [TKD_CPX_W-1:0] gar_mid_z_s24;
  wire gar_symbol_s24;

  assign gar_started_s24 = !gar_first_s24 && gar_started[gar_lane_s24];
  assign gar_strobe_z_s24 = gar_first_s24 ? {TKD_CPX_W{1'b0}} : gar_strobe_z[gar_lane_s24];
  assign gar_mid_z_s24 = gar_first_s24 ? {TKD_CPX_W{1'b0}} : gar_mid_z[gar_lane_s24];
  assign gar_symbol_s24 = gar_valid_s24 && gar_out_s24 && gar_strobe_s24 && gar_started_s24;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gar_started <= {TKD_LANES{1'b0}};
    end else if (gar_valid_s24) begin
      gar_started[gar_lane_s24] <= gar_started_s24 || (gar_out_s24 && gar_strobe_s24);
    end
  end

  always @(posedge clk) begin
    if (gar_valid_s24) begin
      gar_strobe_z[gar_lane_s24] <= (gar_out_s24 && gar_strobe_s24) ? {gar_im_s24, gar_re_s24} : gar_strobe_z_s24;
      gar_mid_z[gar_lane_s24] <= (gar_out_s24 && !gar_strobe_s24) ? {gar_im_s24, gar_re_s24} : gar_mid_z_s24;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 25; stage <= 31; stage = stage + 1) begin
        gar_valid[stage]  <= 1'b0;
        gar_symbol[stage] <= 1'b0;
      end
    end else begin
      gar_valid[25]  <= gar_valid_s24;
      gar_symbol[25] <= gar_symbol_s24;
      for (stage = 26; stage <= 31; stage = stage + 1) begin
        gar_valid[stage]  <= gar_valid[stage-1];
        gar_symbol[stage] <= gar_symbol[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    gar_first[25] <= gar_first_s24;
    gar_lane[25]  <= gar_lane_s24;
    gar_bank[25]  <= gar_bank_s24;
    for (stage = 26; stage <= 31; stage = stage + 1) begin
      gar_first[stage] <= gar_first[stage-1];
      gar_lane[stage]  <= gar_lane[stage-1];
    end
    for (stage = 26; stage <= 29; stage = stage + 1) begin
      gar_bank[stage] <= gar_bank[stage-1];
    end
  end

  // z(2k-2) - z(2k)
  reg signed [TKD_SMP_W:0] gar_diff_re_s25;
  reg signed [TKD_SMP_W:0] gar_diff_im_s25;
  reg [TKD_CPX_W-1:0] gar_mid_s25;

  always @(posedge clk) begin
    gar_diff_re_s25 <= $signed(
        {gar_strobe_z_s24[TKD_SMP_W-1], gar_strobe_z_s24[TKD_SMP_W-1:0]}
    ) - $signed(
        {gar_re_s24[TKD_SMP_W-1], gar_re_s24}
    );
    gar_diff_im_s25 <= $signed(
        {gar_strobe_z_s24[TKD_CPX_W-1], gar_strobe_z_s24[TKD_CPX_W-1:TKD_SMP_W]}
    ) - $signed(
        {gar_im_s24[TKD_SMP_W-1], gar_im_s24}
    );
    gar_mid_s25 <= gar_mid_z_s24;
  end

  // a = sat(rnd(d, 1), 16)
  function automatic signed [TKD_SMP_W-1:0] half_round;
    input signed [TKD_SMP_W:0] value;
    reg signed [TKD_SMP_W:0] rounded;
    begin
      rounded = (value >>> 1) + $signed({{TKD_SMP_W{1'b0}}, value[0]});
      if (rounded > 17'sd32767) begin
        half_round = 16'sh7fff;
      end else begin
        half_round = rounded[TKD_SMP_W-1:0];
      end
    end
  endfunction

  reg signed [TKD_SMP_W-1:0] gar_a_re_s26;
  reg signed [TKD_SMP_W-1:0] gar_a_im_s26;
  reg [TKD_CPX_W-1:0] gar_mid_s26;

  always @(posedge clk) begin
    gar_a_re_s26 <= half_round(gar_diff_re_s25);
    gar_a_im_s26 <= half_round(gar_diff_im_s25);
    gar_mid_s26  <= gar_mid_s25;
  end

  // a z(2k-1)
  reg signed [2*TKD_SMP_W-1:0] gar_prod_re_s27;
  reg signed [2*TKD_SMP_W-1:0] gar_prod_im_s27;

  always @(posedge clk) begin
    gar_prod_re_s27 <= gar_a_re_s26 * $signed(gar_mid_s26[TKD_SMP_W-1:0]);
    gar_prod_im_s27 <= gar_a_im_s26 * $signed(gar_mid_s26[TKD_CPX_W-1:TKD_SMP_W]);
  end

  reg signed [2*TKD_SMP_W:14] gar_sum_s28;
  wire [2*TKD_SMP_W:0] gar_sum_s27;
  wire gar_unused_fraction;

  assign gar_sum_s27 = {gar_prod_re_s27[2*TKD_SMP_W-1], gar_prod_re_s27}
      + {gar_prod_im_s27[2*TKD_SMP_W-1], gar_prod_im_s27};
  assign gar_unused_fraction = ^gar_sum_s27[13:0];

  always @(posedge clk) begin
    gar_sum_s28 <= gar_sum_s27[2*TKD_SMP_W:14];
  end

  // e = sat(rnd(sum, 15), 16) and v = sat(-e, 16)
  reg signed [2*TKD_SMP_W-14:0] gar_e_round;
  reg signed [TKD_SMP_W-1:0] gar_v_s29;

  always @(*) begin
    gar_e_round = $signed(gar_sum_s28[2*TKD_SMP_W:15]) +
        $signed({{2 * TKD_SMP_W - 14{1'b0}}, gar_sum_s28[14]});
  end

  always @(posedge clk) begin
    if (gar_e_round >= 19'sd32767) begin
      gar_v_s29 <= -16'sh7fff;
    end else if (gar_e_round <= -19'sd32767) begin
      gar_v_s29 <= 16'sh7fff;
    end else begin
      gar_v_s29 <= -gar_e_round[TKD_SMP_W-1:0];
    end
  end

  // v KP and v KI
  wire [2*TIM_GAIN_W-1:0] gar_gains_s29;
  reg signed [TKD_SMP_W+TIM_GAIN_W:0] gar_vkp_s30;
  reg signed [TKD_SMP_W+TIM_GAIN_W:0] gar_vki_s30;

  assign gar_gains_s29 = gains(gar_bank[29]);

  always @(posedge clk) begin
    gar_vkp_s30 <= gar_v_s29 * $signed({1'b0, gar_gains_s29[TIM_GAIN_W+:TIM_GAIN_W]});
    gar_vki_s30 <= gar_v_s29 * $signed({1'b0, gar_gains_s29[0+:TIM_GAIN_W]});
  end

  // integrator per lane, read and written in s30
  reg [TIM_INT_W-1:0] gar_integ[0:TKD_LANES-1];
  wire signed [TIM_INT_W-1:0] gar_integ_s30;
  reg signed [TIM_INT_W+1:0] gar_integ_sum;
  reg signed [TIM_INT_W-1:0] gar_integ_next;
  reg signed [TIM_INT_W-1:0] gar_integ_s31;
  reg signed [TKD_SMP_W+TIM_GAIN_W:0] gar_vkp_s31;

  assign gar_integ_s30 = gar_first[30] ? {TIM_INT_W{1'b0}} : gar_integ[gar_lane[30]];

  function automatic signed [TIM_INT_W-1:0] sat32;
    input signed [TIM_INT_W+1:0] value;
    begin
      if (value > 34'sh07fffffff) begin
        sat32 = 32'sh7fffffff;
      end else if (value < -34'sh080000000) begin
        sat32 = -32'sh80000000;
      end else begin
        sat32 = value[TIM_INT_W-1:0];
      end
    end
  endfunction

  always @(*) begin
    gar_integ_sum = $signed({{2{gar_integ_s30[TIM_INT_W-1]}}, gar_integ_s30}) +
        (gar_vki_s30 >>> 4) + $signed({{TIM_INT_W + 1{1'b0}}, gar_vki_s30[3]});
    gar_integ_next = gar_symbol[30] ? sat32(gar_integ_sum) : gar_integ_s30;
  end

  always @(posedge clk) begin
    if (gar_valid[30]) begin
      gar_integ[gar_lane[30]] <= gar_integ_next;
    end
    gar_integ_s31 <= gar_integ_next;
    gar_vkp_s31   <= gar_vkp_s30;
  end

  // corr = sat(rnd(I, 4) + v KP, 32)
  reg signed [TIM_INT_W+1:0] gar_corr_sum;

  always @(*) begin
    gar_corr_sum = $signed({{6{gar_integ_s31[TIM_INT_W-1]}}, gar_integ_s31[TIM_INT_W-1:4]}) +
        gar_vkp_s31 + $signed({{TIM_INT_W + 1{1'b0}}, gar_integ_s31[3]});
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gar_queue_we <= 1'b0;
    end else begin
      gar_queue_we <= gar_symbol[31];
    end
  end

  always @(posedge clk) begin
    gar_queue_lane <= gar_lane[31];
    gar_queue_corr <= sat32(gar_corr_sum);
  end

  // queue write index per lane, read and written in s31
  reg [TIM_QUEUE_W-1:0] gar_write[0:TKD_LANES-1];
  wire [TIM_QUEUE_W-1:0] gar_write_s31;

  assign gar_write_s31 = gar_first[31] ? {TIM_QUEUE_W{1'b0}} : gar_write[gar_lane[31]];

  always @(posedge clk) begin
    if (gar_valid[31]) begin
      gar_write[gar_lane[31]] <= gar_write_s31 + {{TIM_QUEUE_W - 1{1'b0}}, gar_symbol[31]};
    end
    gar_queue_index <= gar_write_s31;
  end

endmodule
