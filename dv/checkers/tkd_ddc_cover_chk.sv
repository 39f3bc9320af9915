module tkd_ddc_cover_chk #(
    parameter int LANES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_tvalid,
    input logic [   LANES-1:0] sch_ddc_commit,
    input logic [   LANES-1:0] sch_ddc_enable,
    input logic [   LANES-1:0] reg_ddc_lane_reset,
    input logic [   LANES-1:0] ddc_cap_valid,
    input logic [LANES*68-1:0] ddc_cap_data
);

  localparam int SAMPLE_W = 68;
  localparam int I_LSB = 0;
  localparam int Q_LSB = 16;
  localparam logic [15:0] FULL_POS = 16'h7fff;
  localparam logic [15:0] FULL_NEG = 16'h8000;

  // lane enable as the last commit left it
  logic [LANES-1:0] enabled;
  logic [LANES-1:0] full_scale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (reg_ddc_lane_reset[lane]) enabled[lane] <= 1'b0;
        else if (sch_ddc_commit[lane]) enabled[lane] <= sch_ddc_enable[lane];
      end
    end
  end

  // a saturated sample sits at a full-scale code
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      full_scale[lane] = ddc_cap_valid[lane] && (
          ddc_cap_data[lane*SAMPLE_W+I_LSB+:16] == FULL_POS ||
          ddc_cap_data[lane*SAMPLE_W+I_LSB+:16] == FULL_NEG ||
          ddc_cap_data[lane*SAMPLE_W+Q_LSB+:16] == FULL_POS ||
          ddc_cap_data[lane*SAMPLE_W+Q_LSB+:16] == FULL_NEG);
    end
  end

  c_ddc_commit_gap :
  cover property (@(posedge clk) disable iff (!rst_n) |sch_ddc_commit && !adc_tvalid);

  c_ddc_lane_reset_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) |(reg_ddc_lane_reset & enabled));

  c_ddc_gain_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) |full_scale);

endmodule

bind tkd_ddc tkd_ddc_cover_chk #(
    .LANES(LANES)
) u_tkd_ddc_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_tvalid(adc_tvalid),
    .sch_ddc_commit(sch_ddc_commit),
    .sch_ddc_enable(sch_ddc_enable),
    .reg_ddc_lane_reset(reg_ddc_lane_reset),
    .ddc_cap_valid(ddc_cap_valid),
    .ddc_cap_data(ddc_cap_data)
);
