module tb_ddc_chk #(
    parameter LANES = 8
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   LANES-1:0] reg_ddc_lane_reset,
    input wire [   LANES-1:0] ddc_cap_valid,
    input wire [LANES*68-1:0] ddc_cap_data,
    input wire [        63:0] ddc_sch_adc_count
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ddc_cap_valid));

  count_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_sch_adc_count == $past(
      ddc_sch_adc_count
  ) || ddc_sch_adc_count == $past(
      ddc_sch_adc_count
  ) + 64'd1);

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      reg        seen;
      reg [31:0] last_seq;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seen     <= 1'b0;
          last_seq <= 32'd0;
        end else if (ddc_cap_valid[l]) begin
          seen     <= 1'b1;
          last_seq <= ddc_cap_data[l*68+32+:32];
        end
      end

      // at least four beats per lane sample
      no_back_to_back :
      assert property (@(posedge clk) disable iff (!rst_n) ddc_cap_valid[l] |-> !$past(
          ddc_cap_valid[l]
      ));

      // a sequence restarts at zero after a commit, otherwise counts up by one
      seq_counts :
      assert property (@(posedge clk) disable iff (!rst_n)
        ddc_cap_valid[l] && seen |-> ddc_cap_data[l*68+32+:32] == last_seq + 32'd1 || ddc_cap_data[l*68+32+:32] == 32'd0);

      quiet_in_lane_reset :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          reg_ddc_lane_reset[l], 2
      ) |-> !ddc_cap_valid[l]);
    end
  endgenerate

endmodule

bind tkd_ddc tb_ddc_chk #(
    .LANES(LANES)
) tb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .reg_ddc_lane_reset(reg_ddc_lane_reset),
    .ddc_cap_valid(ddc_cap_valid),
    .ddc_cap_data(ddc_cap_data),
    .ddc_sch_adc_count(ddc_sch_adc_count)
);
