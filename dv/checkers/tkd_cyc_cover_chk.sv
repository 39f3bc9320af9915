module tkd_cyc_cover_chk #(
    parameter int RESULT_W = 96
) (
    input logic                clk,
    input logic                rst_n,
    input logic                cyc_sch_valid,
    input logic [RESULT_W-1:0] cyc_sch_result
);

  // verilator lint_off UNUSEDPARAM
  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  // verilator lint_on UNUSEDPARAM

  logic [TKD_CYR_STATUS_W-1:0] status;
  logic [        TKD_HINT_W-1:0] hint;
  logic [  TKD_CYR_BANK_W-1:0] bank;

  assign status = cyc_sch_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W];
  assign hint   = cyc_sch_result[TKD_CYR_HINT_LSB+:TKD_HINT_W];
  assign bank   = cyc_sch_result[TKD_CYR_BANK_LSB+:TKD_CYR_BANK_W];

  // result status
  c_cyc_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK);
  c_cyc_status_low_quality :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_LOW_QUALITY);
  c_cyc_status_bandwidth :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_BANDWIDTH);
  c_cyc_status_low_sps :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_LOW_SPS);
  c_cyc_status_abort :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_ABORT);

  // hint of a result with a rate
  c_cyc_hint_none :
  cover property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid && status == TKD_CYS_OK && hint == TKD_HINT_NONE);
  c_cyc_hint_psk2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid && status == TKD_CYS_OK && hint == TKD_HINT_PSK2);
  c_cyc_hint_psk4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid && status == TKD_CYS_OK && hint == TKD_HINT_PSK4);
  c_cyc_hint_psk8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid && status == TKD_CYS_OK && hint == TKD_HINT_PSK8);

  // roll-off bank of a result with a rate
  c_cyc_bank_0 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd0);
  c_cyc_bank_1 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd1);
  c_cyc_bank_2 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd2);
  c_cyc_bank_3 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd3);
  c_cyc_bank_4 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd4);
  c_cyc_bank_5 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd5);
  c_cyc_bank_6 :
  cover property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid && status == TKD_CYS_OK && bank == 3'd6);

endmodule

bind tkd_cyc tkd_cyc_cover_chk #(
    .RESULT_W(TKD_CYR_W)
) u_tkd_cyc_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cyc_sch_valid(cyc_sch_valid),
    .cyc_sch_result(cyc_sch_result)
);
