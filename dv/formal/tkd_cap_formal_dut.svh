    clk,
    ddc_cap_valid,
    ddc_cap_data,
    tim_cap_pop,
    tim_cap_lane,
    sch_cap_ana_start,
    sch_cap_ana_lane,
    cyc_cap_next,
    sch_cap_ana_abort,
    sch_cap_cmd_valid,
    sch_cap_cmd_op,
    sch_cap_cmd_lane,
    sch_cap_cmd_epoch,
    sch_cap_cmd_tune_epoch,
    sch_cap_cmd_index,
    sch_cap_cmd_anchor,
    sch_cap_cmd_clen,
    sch_cap_cmd_kind,
    sch_cap_cmd_base,
    sch_cap_cmd_quota
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  localparam int LANES = TKD_LANES;
  localparam int UNIT_LOG2 = TKD_RING_UNIT_LOG2;
  localparam int ADDR_W = TKD_CAP_ADDR_W;

  input logic clk;
  input logic [LANES-1:0] ddc_cap_valid;
  input logic [LANES*TKD_LS_W-1:0] ddc_cap_data;
  input logic tim_cap_pop;
  input logic [TKD_LANE_W-1:0] tim_cap_lane;
  input logic sch_cap_ana_start;
  input logic [TKD_LANE_W-1:0] sch_cap_ana_lane;
  input logic cyc_cap_next;
  input logic sch_cap_ana_abort;
  input logic sch_cap_cmd_valid;
  input logic [TKD_CAP_OP_W-1:0] sch_cap_cmd_op;
  input logic [TKD_LANE_W-1:0] sch_cap_cmd_lane;
  input logic [TKD_EPOCH_W-1:0] sch_cap_cmd_epoch;
  input logic [TKD_EPOCH_W-1:0] sch_cap_cmd_tune_epoch;
  input logic [TKD_SEQ_W-1:0] sch_cap_cmd_index;
  input logic [TKD_SEQ_W-1:0] sch_cap_cmd_anchor;
  input logic [TKD_CLEN_W-1:0] sch_cap_cmd_clen;
  input logic [TKD_CAP_KIND_W-1:0] sch_cap_cmd_kind;
  input logic [TKD_CAP_BASE_W-1:0] sch_cap_cmd_base;
  input logic [TKD_CAP_QUOTA_W-1:0] sch_cap_cmd_quota;

  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  logic [LANES-1:0] cap_tim_ready;
  logic cap_tim_valid;
  logic [TKD_LANE_W-1:0] cap_tim_lane;
  logic [TKD_DS_W-1:0] cap_tim_sample;
  logic cap_cyc_valid;
  logic [2*TKD_CPX_W-1:0] cap_cyc_data;
  logic cap_cyc_first;
  logic cap_cyc_last;
  logic [TKD_LANE_W-1:0] cap_cyc_lane;
  logic [TKD_EPOCH_W-1:0] cap_cyc_epoch;
  logic cap_sch_ana_busy;
  logic cap_sch_cmd_done;
  logic cap_sch_cmd_accept;
  logic [LANES*TKD_EPOCH_W-1:0] cap_sch_epoch;
  logic [LANES-1:0] cap_sch_capture_done;
  logic [LANES-1:0] cap_sch_boundary;
  logic [LANES-1:0] cap_sch_overflow;
  logic [LANES*TKD_SEQ_W-1:0] cap_sch_wr_seq;
  logic [LANES-1:0] cap_sch_drained;
  logic [LANES*TKD_CAP_BACKLOG_W-1:0] cap_sch_backlog;
  logic [LANES-1:0] cap_reg_overflow;
  logic [LANES-1:0] cap_reg_release;

  tkd_cap dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ddc_cap_valid         (ddc_cap_valid),
      .ddc_cap_data          (ddc_cap_data),
      .cap_tim_ready         (cap_tim_ready),
      .tim_cap_pop           (tim_cap_pop),
      .tim_cap_lane          (tim_cap_lane),
      .cap_tim_valid         (cap_tim_valid),
      .cap_tim_lane          (cap_tim_lane),
      .cap_tim_sample        (cap_tim_sample),
      .cap_cyc_valid         (cap_cyc_valid),
      .cap_cyc_data          (cap_cyc_data),
      .cap_cyc_first         (cap_cyc_first),
      .cap_cyc_last          (cap_cyc_last),
      .cap_cyc_lane          (cap_cyc_lane),
      .cap_cyc_epoch         (cap_cyc_epoch),
      .sch_cap_ana_start     (sch_cap_ana_start),
      .sch_cap_ana_lane      (sch_cap_ana_lane),
      .cyc_cap_next          (cyc_cap_next),
      .sch_cap_ana_abort     (sch_cap_ana_abort),
      .cap_sch_ana_busy      (cap_sch_ana_busy),
      .sch_cap_cmd_valid     (sch_cap_cmd_valid),
      .sch_cap_cmd_op        (sch_cap_cmd_op),
      .sch_cap_cmd_lane      (sch_cap_cmd_lane),
      .sch_cap_cmd_epoch     (sch_cap_cmd_epoch),
      .sch_cap_cmd_tune_epoch(sch_cap_cmd_tune_epoch),
      .sch_cap_cmd_index     (sch_cap_cmd_index),
      .sch_cap_cmd_anchor    (sch_cap_cmd_anchor),
      .sch_cap_cmd_clen      (sch_cap_cmd_clen),
      .sch_cap_cmd_kind      (sch_cap_cmd_kind),
      .sch_cap_cmd_base      (sch_cap_cmd_base),
      .sch_cap_cmd_quota     (sch_cap_cmd_quota),
      .cap_sch_cmd_done      (cap_sch_cmd_done),
      .cap_sch_cmd_accept    (cap_sch_cmd_accept),
      .cap_sch_epoch         (cap_sch_epoch),
      .cap_sch_capture_done  (cap_sch_capture_done),
      .cap_sch_boundary      (cap_sch_boundary),
      .cap_sch_overflow      (cap_sch_overflow),
      .cap_sch_wr_seq        (cap_sch_wr_seq),
      .cap_sch_drained       (cap_sch_drained),
      .cap_sch_backlog       (cap_sch_backlog),
      .cap_reg_overflow      (cap_reg_overflow),
      .cap_reg_release       (cap_reg_release)
  );

