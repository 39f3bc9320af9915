module tkd_fft_cover_chk #(
    parameter int STAGE = 0,
    parameter int SHIFT = 0
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic dropped
);

  // a halving stage that drops a set bit, one point per stage number
  generate
    if (SHIFT != 0) begin : g_shift
      if (STAGE == 0) begin : g_stage_0
        c_fft_halving_stage_0 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 1) begin : g_stage_1
        c_fft_halving_stage_1 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 2) begin : g_stage_2
        c_fft_halving_stage_2 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 3) begin : g_stage_3
        c_fft_halving_stage_3 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 4) begin : g_stage_4
        c_fft_halving_stage_4 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 5) begin : g_stage_5
        c_fft_halving_stage_5 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 6) begin : g_stage_6
        c_fft_halving_stage_6 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 7) begin : g_stage_7
        c_fft_halving_stage_7 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 8) begin : g_stage_8
        c_fft_halving_stage_8 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 9) begin : g_stage_9
        c_fft_halving_stage_9 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 10) begin : g_stage_10
        c_fft_halving_stage_10 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 11) begin : g_stage_11
        c_fft_halving_stage_11 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end else if (STAGE == 12) begin : g_stage_12
        c_fft_halving_stage_12 :
        cover property (@(posedge clk) disable iff (!rst_n) en && dropped);
      end
    end
  endgenerate

endmodule

bind tkd_fft_bf tkd_fft_cover_chk #(
    .STAGE(STAGE),
    .SHIFT(SHIFT)
) u_tkd_fft_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .dropped(bf_re_s1[0] || bf_im_s1[0])
);
