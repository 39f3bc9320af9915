module tkd_tim_nco (
    clk,
    rst_n,
    nco_first_s2,
    nco_lane_s2,
    nco_valid_s3,
    nco_first_s3,
    nco_lane_s3,
    nco_rate_s3,
    nco_valid_s4,
    nco_first_s4,
    nco_lane_s4,
    gar_queue_we,
    gar_queue_lane,
    gar_queue_index,
    gar_queue_corr,
    nco_count_s5,
    nco_res_a_s5,
    nco_res_b_s5,
    nco_index_s5
);

  `include "tkd_defs.vh"
  `include "tkd_tim_defs.vh"

  // a correction is due once 4 (k + 16) + 1 outputs exist, the count runs
  // from minus that threshold for k = 1
  localparam [TIM_DUE_W-1:0] DUE_LEAD = 4 * TIM_DELAY_SYMBOLS + 5;
  localparam [TIM_DUE_W-1:0] DUE_START = ~DUE_LEAD + 1'b1;
  localparam [TIM_DUE_W-1:0] DUE_STEP = 4;

  input wire clk;
  input wire rst_n;
  input wire nco_first_s2;
  input wire [TKD_LANE_W-1:0] nco_lane_s2;
  input wire nco_valid_s3;
  input wire nco_first_s3;
  input wire [TKD_LANE_W-1:0] nco_lane_s3;
  input wire [TIM_STEP_W-1:0] nco_rate_s3;
  input wire nco_valid_s4;
  input wire nco_first_s4;
  input wire [TKD_LANE_W-1:0] nco_lane_s4;
  input wire gar_queue_we;
  input wire [TKD_LANE_W-1:0] gar_queue_lane;
  input wire [TIM_QUEUE_W-1:0] gar_queue_index;
  input wire [TIM_CORR_W-1:0] gar_queue_corr;
  output reg [1:0] nco_count_s5;
  output reg [TIM_RECIP_W-1:0] nco_res_a_s5;
  output reg [TIM_RECIP_W-2:0] nco_res_b_s5;
  output reg [1:0] nco_index_s5;

  // lane state, read and written in s4, queue written by the loop filter
  reg [TIM_ACC_W-1:0] nco_acc[0:TKD_LANES-1];
  reg [TIM_DUE_W-1:0] nco_due[0:TKD_LANES-1];
  reg [TIM_QUEUE_W-1:0] nco_read[0:TKD_LANES-1];
  reg [1:0] nco_index[0:TKD_LANES-1];
  // the queue is a flat vector, not an array, so that synthesis keeps the head register
  // after the read instead of moving it to the address as for a memory read port
  localparam QUEUE_ENTRIES = TKD_LANES * TIM_QUEUE_DEPTH;
  reg [QUEUE_ENTRIES*TIM_CORR_W-1:0] nco_queue;

  always @(posedge clk) begin
    if (gar_queue_we) begin
      nco_queue[{gar_queue_lane, gar_queue_index}*TIM_CORR_W+:TIM_CORR_W] <= gar_queue_corr;
    end
  end

  // weff = clamp(rate + 4 corr, 2^29, 2^31 - 1)
  function automatic [TIM_STEP_W-1:0] step_clamp;
    input [TIM_STEP_W-1:0] rate;
    input [TIM_CORR_W-1:0] corr;
    reg signed [TIM_STEP_W+3:0] sum;
    begin
      sum = $signed({4'b0000, rate}) + $signed({{2{corr[TIM_CORR_W-1]}}, corr, 2'b00});
      if (sum < $signed({4'b0000, TIM_WEFF_MIN})) begin
        step_clamp = TIM_WEFF_MIN;
      end else if (sum > $signed({4'b0000, TIM_WEFF_MAX})) begin
        step_clamp = TIM_WEFF_MAX;
      end else begin
        step_clamp = sum[TIM_STEP_W-1:0];
      end
    end
  endfunction

  // queue head, read in s2. The sample in s4 writes the read pointer at the end of this
  // cycle and a restart in s3 clears it, as seen by an s3 read, so both are forwarded, and
  // so is the queue write of this cycle. A pop in s3 never leaves the head for the sample
  // behind it, because corrections fall due four farrow outputs apart.
  wire nco_pop_s4;
  wire nco_ahead_s4;
  wire nco_restart_s2;
  wire [TIM_QUEUE_W-1:0] nco_read_after_s4;
  wire [TIM_QUEUE_W-1:0] nco_read_s2;
  wire [TIM_CORR_W-1:0] nco_head_s2;
  reg [TIM_CORR_W-1:0] nco_head_s3;
  wire [TIM_QUEUE_W-1:0] nco_read_s4;

  assign nco_ahead_s4 = nco_valid_s4 && nco_lane_s4 == nco_lane_s2;
  assign nco_read_after_s4 = nco_ahead_s4 ? nco_read_s4 + {{TIM_QUEUE_W - 1{1'b0}}, nco_pop_s4}
      : nco_read[nco_lane_s2];
  assign nco_restart_s2 = nco_first_s2 || (nco_valid_s3 && nco_first_s3 && nco_lane_s3 == nco_lane_s2);
  assign nco_read_s2 = nco_restart_s2 ? {TIM_QUEUE_W{1'b0}} : nco_read_after_s4;
  assign nco_head_s2 = (gar_queue_we && {gar_queue_lane, gar_queue_index} == {nco_lane_s2, nco_read_s2})
      ? gar_queue_corr : nco_queue[{nco_lane_s2, nco_read_s2}*TIM_CORR_W+:TIM_CORR_W];

  always @(posedge clk) begin
    nco_head_s3 <= nco_head_s2;
  end

  // step candidates with the queue head and without a correction
  reg [TIM_STEP_W-1:0] nco_step_head_s4;
  reg [TIM_STEP_W-1:0] nco_step_rate_s4;

  always @(posedge clk) begin
    nco_step_head_s4 <= step_clamp(nco_rate_s3, nco_head_s3);
    nco_step_rate_s4 <= step_clamp(nco_rate_s3, {TIM_CORR_W{1'b0}});
  end

  // nco step, t = acc + weff
  wire [TIM_DUE_W-1:0] nco_due_s4;
  wire [TIM_DUE_W-1:0] nco_due_base_s4;
  wire [TIM_ACC_W-1:0] nco_acc_s4;
  wire [1:0] nco_index_s4;
  wire [TIM_STEP_W-1:0] nco_weff_s4;
  wire [TIM_STEP_W-1:0] nco_sum_s4;
  wire [1:0] nco_count_s4;
  reg [TIM_DUE_W-1:0] nco_due_next_s4;

  assign nco_due_s4 = nco_first_s4 ? DUE_START : nco_due[nco_lane_s4];
  assign nco_acc_s4 = nco_first_s4 ? {TIM_ACC_W{1'b0}} : nco_acc[nco_lane_s4];
  assign nco_read_s4 = nco_first_s4 ? {TIM_QUEUE_W{1'b0}} : nco_read[nco_lane_s4];
  assign nco_index_s4 = nco_first_s4 ? 2'd0 : nco_index[nco_lane_s4];
  assign nco_pop_s4 = nco_valid_s4 && !nco_due_s4[TIM_DUE_W-1];
  assign nco_weff_s4 = nco_pop_s4 ? nco_step_head_s4 : nco_step_rate_s4;
  assign nco_sum_s4 = {2'b00, nco_acc_s4} + nco_weff_s4;
  assign nco_count_s4 = nco_sum_s4[TIM_STEP_W-1:TIM_ACC_W];
  assign nco_due_base_s4 = nco_pop_s4 ? nco_due_s4 - DUE_STEP : nco_due_s4;

  // the due count moves by the instant count, chosen after the add
  always @(*) begin
    case (nco_count_s4)
      2'd1: nco_due_next_s4 = nco_due_base_s4 + 8'd1;
      2'd2: nco_due_next_s4 = nco_due_base_s4 + 8'd2;
      default: nco_due_next_s4 = nco_due_base_s4;
    endcase
  end

  always @(posedge clk) begin
    if (nco_valid_s4) begin
      nco_acc[nco_lane_s4]   <= nco_sum_s4[TIM_ACC_W-1:0];
      nco_due[nco_lane_s4]   <= nco_due_next_s4;
      nco_read[nco_lane_s4]  <= nco_read_s4 + {{TIM_QUEUE_W - 1{1'b0}}, nco_pop_s4};
      nco_index[nco_lane_s4] <= nco_index_s4 + nco_count_s4;
    end
  end

  // trn(r, 15) of the residues r = t - j 2^30
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_count_s5 <= 2'd0;
    end else begin
      nco_count_s5 <= nco_valid_s4 ? nco_count_s4 : 2'd0;
    end
  end

  always @(posedge clk) begin
    nco_res_a_s5 <= {nco_sum_s4[TIM_STEP_W-1], nco_sum_s4[TIM_ACC_W-1:15]};
    nco_res_b_s5 <= nco_sum_s4[TIM_ACC_W-1:15];
    nco_index_s5 <= nco_index_s4;
  end

endmodule
