module tkd_cap_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic write_wanted,
    input logic demod_wanted,
    input logic analysis_wanted
);

  c_cap_three_wanted :
  cover property (@(posedge clk) disable iff (!rst_n) write_wanted && demod_wanted && analysis_wanted);

endmodule

// prefetch fill and ring wrap are lane state
module tkd_cap_lane_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic fifo_full,
    input logic wr_grant,
    input logic wr_wrap,
    input logic cap_held
);

  c_cap_prefetch_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full);

  c_cap_wrap_while_held :
  cover property (@(posedge clk) disable iff (!rst_n) wr_grant && wr_wrap && cap_held);

endmodule

bind tkd_cap tkd_cap_cover_chk u_tkd_cap_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .write_wanted(|lane_wr_req),
    .demod_wanted(|lane_rd_req),
    .analysis_wanted(ana_req)
);

bind tkd_cap_lane tkd_cap_lane_cover_chk u_tkd_cap_lane_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .fifo_full(fifo_count == TKD_CAP_FIFO_DEPTH),
    .wr_grant(wr_grant),
    .wr_wrap(wr_wrap),
    .cap_held(cap_held)
);
