module tkd_fft_cover_chk #(
    parameter int SHIFT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic dropped
);

  // a halving stage that drops a set bit
  generate
    if (SHIFT != 0) begin : g_shift
      c_fft_stage_halving :
      cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
    end
  endgenerate

endmodule

bind tkd_fft_bf tkd_fft_cover_chk #(
    .SHIFT(SHIFT)
) u_tkd_fft_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .dropped(bf_re_s1[0] || bf_im_s1[0])
);
