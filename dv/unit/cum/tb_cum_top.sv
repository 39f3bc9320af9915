module tb_cum_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         sym_valid,
    input  logic [ 84:0] sym_token,
    input  logic         eqg_valid,
    input  logic [  2:0] eqg_lane,
    input  logic [  3:0] eqg_epoch,
    input  logic [ 15:0] eqg_mant,
    input  logic [  5:0] eqg_exp,
    input  logic [ 31:0] lane_epoch,
    input  logic [ 95:0] lane_floor,
    input  logic [ 23:0] lane_fcode,
    input  logic [127:0] lane_gain,
    input  logic [ 23:0] lane_dcode,
    input  logic [255:0] lane_rate,
    input  logic [ 15:0] lane_ncode,
    output logic [  7:0] block_done,
    input  logic         job_valid,
    output logic         job_ready,
    input  logic [  2:0] job_lane,
    input  logic [  3:0] job_epoch,
    input  logic         job_bank,
    input  logic         job_abort,
    output logic         result_valid,
    output logic [ 55:0] result,
    input  logic         node_we,
    input  logic [  5:0] node_waddr,
    input  logic [ 31:0] node_wdata,
    input  logic [  1:0] other_req
);

  logic [ 5:0] node_addr;
  logic [31:0] node_q;
  logic [31:0] nodes[64];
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
  logic        cum_req;
  logic [23:0] cum_x;

  tkd_cum u_cum (
      .clk               (clk),
      .rst_n             (rst_n),
      .car_sym_valid     (sym_valid),
      .car_sym_token     (sym_token),
      .car_cum_eqg_valid (eqg_valid),
      .car_cum_eqg_lane  (eqg_lane),
      .car_cum_eqg_epoch (eqg_epoch),
      .car_cum_eqg_mant  (eqg_mant),
      .car_cum_eqg_exp   (eqg_exp),
      .sch_cum_epoch     (lane_epoch),
      .sch_cum_floor     (lane_floor),
      .sch_cum_fcode     (lane_fcode),
      .sch_cum_gain      (lane_gain),
      .sch_cum_dcode     (lane_dcode),
      .sch_cum_rate      (lane_rate),
      .sch_cum_ncode     (lane_ncode),
      .cum_sch_block_done(block_done),
      .sch_cum_job_valid (job_valid),
      .cum_sch_job_ready (job_ready),
      .sch_cum_job       ({job_bank, job_epoch, job_lane}),
      .sch_cum_abort     (job_abort),
      .cum_sch_valid     (result_valid),
      .cum_sch_result    (result),
      .cum_reg_node_addr (node_addr),
      .reg_cum_node      (node_q),
      .cum_recip_req     (cum_req),
      .cum_recip_x       (cum_x),
      .recip_cum_ack     (recip_ack[1]),
      .recip_cum_valid   (recip_valid && recip_port == 2'd1),
      .recip_cum_mant    (recip_mant),
      .recip_cum_exp     (recip_exp)
  );

  // tree node registers, the node is valid in the cycle after its address
  always_ff @(posedge clk) begin
    if (node_we) nodes[node_waddr] <= node_wdata;
    node_q <= nodes[node_addr];
  end

  // the unit shares the reciprocal with two other requesters
  assign recip_req = {other_req[1], cum_req, other_req[0]};
  assign recip_x   = {24'h00_1234, cum_x, 24'h00_0777};
  assign recip_tag = {8'h5a, 8'h00, 8'ha5};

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
