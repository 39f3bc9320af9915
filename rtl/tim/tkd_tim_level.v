module tkd_tim_level (
    clk,
    rst_n,
    lev_valid_s22,
    lev_first_s22,
    lev_lane_s22,
    lev_out_s22,
    lev_re_s24,
    lev_im_s24,
    lev_shift_s23,
    lev_shift_s24
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_tim_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lev_valid_s22;
  input wire lev_first_s22;
  input wire [TKD_LANE_W-1:0] lev_lane_s22;
  input wire lev_out_s22;
  input wire [TKD_SMP_W-1:0] lev_re_s24;
  input wire [TKD_SMP_W-1:0] lev_im_s24;
  output reg [TKD_HS_SHIFT_W-1:0] lev_shift_s23;
  output reg [TKD_HS_SHIFT_W-1:0] lev_shift_s24;

  // filter output count and shift per lane, read and written in s22
  reg [TIM_COUNT_W-1:0] lev_count[0:TKD_LANES-1];
  reg [TKD_HS_SHIFT_W-1:0] lev_shift[0:TKD_LANES-1];
  reg [TIM_COUNT_W-1:0] lev_count_s22;
  reg [TIM_COUNT_W-1:0] lev_count_next_s22;

  always @(*) begin
    lev_count_s22 = lev_first_s22 ? {TIM_COUNT_W{1'b0}} : lev_count[lev_lane_s22];
    lev_count_next_s22 = lev_count_s22;
    if (lev_out_s22 && lev_count_s22 != TIM_SHIFT_FROM) begin
      lev_count_next_s22 = lev_count_s22 + 1'b1;
    end
  end

  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        lev_count[lane] <= {TIM_COUNT_W{1'b0}};
      end
    end else if (lev_valid_s22) begin
      lev_count[lev_lane_s22] <= lev_count_next_s22;
    end
  end

  reg lev_window_s23;
  reg lev_start_s23;
  reg lev_last_s23;
  reg [TKD_LANE_W-1:0] lev_lane_s23;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_window_s23 <= 1'b0;
    end else begin
      lev_window_s23 <= lev_valid_s22 && lev_out_s22 && lev_count_s22 >= TIM_WINDOW_FIRST
          && lev_count_s22 <= TIM_WINDOW_LAST;
    end
  end

  always @(posedge clk) begin
    lev_shift_s23 <= (lev_count_s22 == TIM_SHIFT_FROM) ? lev_shift[lev_lane_s22] : {TKD_HS_SHIFT_W{1'b0}};
    lev_start_s23 <= lev_count_s22 == TIM_WINDOW_FIRST;
    lev_last_s23 <= lev_count_s22 == TIM_WINDOW_LAST;
    lev_lane_s23 <= lev_lane_s22;
  end

  // window flags to the squares
  reg lev_window_s24;
  reg lev_start_s24;
  reg lev_last_s24;
  reg [TKD_LANE_W-1:0] lev_lane_s24;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_window_s24 <= 1'b0;
    end else begin
      lev_window_s24 <= lev_window_s23;
    end
  end

  always @(posedge clk) begin
    lev_shift_s24 <= lev_shift_s23;
    lev_start_s24 <= lev_start_s23;
    lev_last_s24  <= lev_last_s23;
    lev_lane_s24  <= lev_lane_s23;
  end

  // squares, then p = trn(sum, 8)
  reg [2*TKD_SMP_W-2:0] lev_square_re_s25;
  reg [2*TKD_SMP_W-2:0] lev_square_im_s25;
  reg lev_window_s25;
  reg lev_start_s25;
  reg lev_last_s25;
  reg [TKD_LANE_W-1:0] lev_lane_s25;
  wire signed [2*TKD_SMP_W-1:0] lev_product_re_s24 = $signed(lev_re_s24) * $signed(lev_re_s24);
  wire signed [2*TKD_SMP_W-1:0] lev_product_im_s24 = $signed(lev_im_s24) * $signed(lev_im_s24);
  wire lev_unused_sign = lev_product_re_s24[2*TKD_SMP_W-1] ^ lev_product_im_s24[2*TKD_SMP_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_window_s25 <= 1'b0;
    end else begin
      lev_window_s25 <= lev_window_s24;
    end
  end

  always @(posedge clk) begin
    lev_square_re_s25 <= lev_product_re_s24[2*TKD_SMP_W-2:0];
    lev_square_im_s25 <= lev_product_im_s24[2*TKD_SMP_W-2:0];
    lev_start_s25 <= lev_start_s24;
    lev_last_s25 <= lev_last_s24;
    lev_lane_s25 <= lev_lane_s24;
  end

  reg [TIM_POWER_W-1:0] lev_power_s26;
  reg lev_window_s26;
  reg lev_start_s26;
  reg lev_last_s26;
  reg [TKD_LANE_W-1:0] lev_lane_s26;
  wire [2*TKD_SMP_W-1:0] lev_square_sum_s25 = {1'b0, lev_square_re_s25} + {1'b0, lev_square_im_s25};
  wire lev_unused_low = ^lev_square_sum_s25[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_window_s26 <= 1'b0;
    end else begin
      lev_window_s26 <= lev_window_s25;
    end
  end

  always @(posedge clk) begin
    lev_power_s26 <= lev_square_sum_s25[2*TKD_SMP_W-1:8];
    lev_start_s26 <= lev_start_s25;
    lev_last_s26  <= lev_last_s25;
    lev_lane_s26  <= lev_lane_s25;
  end

  // window sum per lane, read and written in s26
  reg [TIM_LEVEL_W-1:0] lev_sum[0:TKD_LANES-1];
  wire [TIM_LEVEL_W-1:0] lev_base_s26 = lev_start_s26 ? {TIM_LEVEL_W{1'b0}} : lev_sum[lev_lane_s26];
  wire [TIM_LEVEL_W-1:0] lev_total_s26 = lev_base_s26 + {{TIM_LEVEL_W - TIM_POWER_W{1'b0}}, lev_power_s26};
  reg [TIM_LEVEL_W-1:0] lev_total_s27;
  reg lev_done_s27;
  reg [TKD_LANE_W-1:0] lev_lane_s27;

  always @(posedge clk) begin
    if (lev_window_s26) begin
      lev_sum[lev_lane_s26] <= lev_total_s26;
    end
    lev_total_s27 <= lev_total_s26;
    lev_lane_s27  <= lev_lane_s26;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lev_done_s27 <= 1'b0;
    end else begin
      lev_done_s27 <= lev_window_s26 && lev_last_s26;
    end
  end

  // s = clamp(floor((27 - bitlen(S)) / 2), -1, 7)
  function automatic [TKD_HS_SHIFT_W-1:0] shift_of;
    input [TIM_LEVEL_W-1:0] total;
    integer bit_index;
    integer length;
    integer shift;
    begin
      length = 0;
      for (bit_index = 0; bit_index < TIM_LEVEL_W; bit_index = bit_index + 1) begin
        if (total[bit_index]) begin
          length = bit_index + 1;
        end
      end
      shift = (TIM_LEVEL_TARGET - length) >>> 1;
      if (shift < TIM_SHIFT_MIN) begin
        shift = TIM_SHIFT_MIN;
      end else if (shift > TIM_SHIFT_MAX) begin
        shift = TIM_SHIFT_MAX;
      end
      shift_of = shift[TKD_HS_SHIFT_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (lane = 0; lane < TKD_LANES; lane = lane + 1) begin
        lev_shift[lane] <= {TKD_HS_SHIFT_W{1'b0}};
      end
    end else if (lev_done_s27) begin
      lev_shift[lev_lane_s27] <= shift_of(lev_total_s27);
    end
  end

endmodule
