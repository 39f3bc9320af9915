module tkd_tim_cover_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       sch_tim_cal_we,
    input logic [5:0] sch_tim_cal_slot,
    input logic [5:0] cal_slot_next,
    input logic       instant_valid,
    input logic [1:0] instants,
    input logic       filter_valid,
    input logic [2:0] filter_bank
);

  // symbol instants of one input sample
  c_tim_instants_0 :
  cover property (@(posedge clk) disable iff (!rst_n) instant_valid && instants == 2'd0);
  c_tim_instants_1 :
  cover property (@(posedge clk) disable iff (!rst_n) instant_valid && instants == 2'd1);
  c_tim_instants_2 :
  cover property (@(posedge clk) disable iff (!rst_n) instant_valid && instants == 2'd2);

  // calendar bypass
  c_tim_cal_write_in_use :
  cover property (@(posedge clk) disable iff (!rst_n) sch_tim_cal_we && sch_tim_cal_slot == cal_slot_next);

  // matched filter bank
  c_tim_bank_0 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd0);
  c_tim_bank_1 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd1);
  c_tim_bank_2 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd2);
  c_tim_bank_3 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd3);
  c_tim_bank_4 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd4);
  c_tim_bank_5 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd5);
  c_tim_bank_6 :
  cover property (@(posedge clk) disable iff (!rst_n) filter_valid && filter_bank == 3'd6);

endmodule

bind tkd_tim tkd_tim_cover_chk u_tkd_tim_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_tim_cal_we(sch_tim_cal_we),
    .sch_tim_cal_slot(sch_tim_cal_slot),
    .cal_slot_next(cal_slot_next),
    .instant_valid(tag_valid[5]),
    .instants(nco_count_s5),
    .filter_valid(tag_valid[14]),
    .filter_bank(tag_bank[14])
);
