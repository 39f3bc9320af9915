module tb_psd_chk (
    input wire             clk,
    input wire             rst_n,
    input wire             psd_spec_valid,
    input wire [     11:0] psd_spec_bin,
    input wire             psd_det_pulse,
    input wire [      4:0] psd_det_count,
    input wire             psd_det_overflow,
    input wire [16*12-1:0] psd_det_center,
    input wire [16*13-1:0] psd_det_width,
    input wire [16*12-1:0] psd_det_power
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {psd_spec_valid, psd_det_pulse}
  ));

  pulse_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_pulse |-> !$past(psd_det_pulse));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_count <= 5'd16);

  overflow_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_overflow |-> psd_det_count == 5'd16);

  // a pass starts at -fs/2 and steps through the bins in frequency order
  pass_starts_at_half :
  assert property (@(posedge clk) disable iff (!rst_n) psd_spec_valid && !$past(
      psd_spec_valid
  ) |-> psd_spec_bin == 12'h800);

  pass_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) psd_spec_valid && $past(
      psd_spec_valid
  ) && $past(
      psd_spec_bin
  ) != 12'h7ff |-> (psd_spec_bin ^ 12'h800) == ($past(
      psd_spec_bin
  ) ^ 12'h800) + 12'd1);

  genvar e;
  generate
    for (e = 0; e < 16; e = e + 1) begin : g_entry
      unused_entries_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
        e >= psd_det_count |-> psd_det_center[e*12+:12] == 12'd0 && psd_det_width[e*13+:13] == 13'd0 &&
          psd_det_power[e*12+:12] == 12'd0);
    end
  endgenerate

endmodule

bind tkd_psd tb_psd_chk tb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psd_spec_valid(psd_spec_valid),
    .psd_spec_bin(psd_spec_bin),
    .psd_det_pulse(psd_det_pulse),
    .psd_det_count(psd_det_count),
    .psd_det_overflow(psd_det_overflow),
    .psd_det_center(psd_det_center),
    .psd_det_width(psd_det_width),
    .psd_det_power(psd_det_power)
);
