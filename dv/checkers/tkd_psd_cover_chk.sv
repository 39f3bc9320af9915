module tkd_psd_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       pass_start,
    input logic [2:0] pass_fcode,
    input logic       step_valid,
    input logic       det_flush,
    input logic       det_run,
    input logic       det_rise,
    input logic       det_above_off
);

  // detector
  c_psd_dip_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_valid && !det_flush && det_run && det_above_off && det_rise);

  c_psd_edge_run :
  cover property (@(posedge clk) disable iff (!rst_n) det_flush && det_run);

  // one pass per frame count
  c_psd_fcode_0 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd0);
  c_psd_fcode_1 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd1);
  c_psd_fcode_2 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd2);
  c_psd_fcode_3 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd3);
  c_psd_fcode_4 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd4);
  c_psd_fcode_5 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd5);
  c_psd_fcode_6 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd6);
  c_psd_fcode_7 :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && pass_fcode == 3'd7);

endmodule

// the width test sits at the end of the table pipeline
module tkd_psd_table_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic entry_valid,
    input logic entry_keep
);

  c_psd_narrow_run :
  cover property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_keep);

endmodule

bind tkd_psd tkd_psd_cover_chk u_tkd_psd_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .pass_start(pass_start),
    .pass_fcode(pass_fcode),
    .step_valid(u_detect.step_valid),
    .det_flush(u_detect.det_flush),
    .det_run(u_detect.det_run),
    .det_rise(u_detect.det_rise),
    .det_above_off(u_detect.det_above_off)
);

bind tkd_psd_table tkd_psd_table_cover_chk u_tkd_psd_table_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid(entry_valid_pipe[STAGES-1]),
    .entry_keep(entry_keep_s6)
);
