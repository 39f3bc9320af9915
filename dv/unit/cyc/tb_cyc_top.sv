module tb_cyc_top (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        job_valid,
    output logic        job_ready,
    input  logic [ 2:0] job_lane,
    input  logic [ 3:0] job_epoch,
    input  logic [ 1:0] job_clen,
    input  logic [ 2:0] job_dcode,
    input  logic [12:0] job_bandwidth,
    input  logic        job_abort,
    output logic        result_valid,
    output logic [95:0] result,
    input  logic        cap_valid,
    input  logic [63:0] cap_data,
    input  logic        cap_first,
    input  logic        cap_last,
    input  logic [ 2:0] cap_lane,
    input  logic [ 3:0] cap_epoch,
    input  logic [15:0] rate_th,
    input  logic [15:0] hint_th,
    input  logic [ 1:0] other_req,
    output logic        cap_next
);

  logic [ 2:0] recip_req;
  logic [71:0] recip_x;
  logic [23:0] recip_tag;
  logic [ 2:0] recip_ack;
  logic        recip_valid;
  logic [ 1:0] recip_port;
  logic [ 7:0] recip_out_tag;
  logic        recip_zero;
  logic [15:0] recip_mant;
  logic [ 5:0] recip_exp;
  logic        cyc_req;
  logic [23:0] cyc_x;
  logic [ 7:0] cyc_tag;

  tkd_cyc u_cyc (
      .clk              (clk),
      .rst_n            (rst_n),
      .sch_cyc_job_valid(job_valid),
      .cyc_sch_job_ready(job_ready),
      .sch_cyc_job      ({job_bandwidth, job_dcode, job_clen, job_epoch, job_lane}),
      .sch_cyc_abort    (job_abort),
      .cyc_sch_valid    (result_valid),
      .cyc_sch_result   (result),
      .cap_cyc_valid    (cap_valid),
      .cap_cyc_data     (cap_data),
      .cap_cyc_first    (cap_first),
      .cap_cyc_last     (cap_last),
      .cap_cyc_lane     (cap_lane),
      .cap_cyc_epoch    (cap_epoch),
      .cyc_cap_next     (cap_next),
      .reg_cyc_rate_th  (rate_th),
      .reg_cyc_hint_th  (hint_th),
      .cyc_recip_req    (cyc_req),
      .cyc_recip_x      (cyc_x),
      .cyc_recip_tag    (cyc_tag),
      .recip_cyc_ack    (recip_ack[1]),
      .recip_cyc_valid  (recip_valid && recip_port == 2'd1),
      .recip_cyc_tag    (recip_out_tag),
      .recip_cyc_zero   (recip_zero),
      .recip_cyc_mant   (recip_mant),
      .recip_cyc_exp    (recip_exp)
  );

  // the unit shares the reciprocal with two other requesters
  assign recip_req = {other_req[1], cyc_req, other_req[0]};
  assign recip_x   = {24'h00_1234, cyc_x, 24'h00_0777};
  assign recip_tag = {8'h5a, cyc_tag, 8'ha5};

  tkd_recip_share #(
      .PORTS(3),
      .IN_W (24),
      .TAG_W(8)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .req      (recip_req),
      .req_x    (recip_x),
      .req_tag  (recip_tag),
      .ack      (recip_ack),
      .out_valid(recip_valid),
      .out_port (recip_port),
      .out_tag  (recip_out_tag),
      .out_zero (recip_zero),
      .out_mant (recip_mant),
      .out_exp  (recip_exp)
  );

  // protocol of the job and result ports
  logic busy;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) busy <= 1'b0;
    else if (result_valid) busy <= 1'b0;
    else if (job_valid && job_ready) busy <= 1'b1;
  end

  a_result_in_job : assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> busy);
  a_ready_idle : assert property (@(posedge clk) disable iff (!rst_n) busy && !result_valid |-> !job_ready);
  a_result_pulse : assert property (@(posedge clk) disable iff (!rst_n) result_valid |=> !result_valid);

endmodule
