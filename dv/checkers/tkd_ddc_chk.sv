module tkd_ddc_chk #(
    parameter LANES   = 8,
    parameter DCODE_W = 3,
    parameter EPOCH_W = 4,
    parameter LS_W    = 68,
    parameter TS_W    = 64
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     adc_tvalid,
    input logic [        LANES-1:0] sch_ddc_commit,
    input logic [        LANES-1:0] sch_ddc_enable,
    input logic [LANES*DCODE_W-1:0] sch_ddc_dcode,
    input logic [LANES*EPOCH_W-1:0] sch_ddc_epoch,
    input logic [        LANES-1:0] reg_ddc_lane_reset,
    input logic [        LANES-1:0] ddc_cap_valid,
    input logic [   LANES*LS_W-1:0] ddc_cap_data,
    input logic [         TS_W-1:0] ddc_sch_adc_count
);
  `include "tkd_defs.vh"

  localparam int RATIO_W = 10;
  localparam logic [RATIO_W-1:0] RATIO_MIN = RATIO_W'(4);

  // beat count from the port alone, two cycles behind
  logic [TS_W-1:0] chk_beats;
  logic [TS_W-1:0] chk_beats_d;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beats   <= '0;
      chk_beats_d <= '0;
    end else begin
      chk_beats   <= chk_beats + TS_W'(adc_tvalid);
      chk_beats_d <= chk_beats;
    end
  end

  a_adc_count :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_sch_adc_count == chk_beats_d)
  else $error("tkd_ddc: adc count %0d, port beats give %0d", ddc_sch_adc_count, chk_beats_d);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ddc_cap_valid))
  else $error("tkd_ddc: ddc_cap_valid unknown");

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic                 restart_q;
    logic                 next_enable;
    logic [  EPOCH_W-1:0] next_epoch;
    logic [  RATIO_W-1:0] next_ratio;
    logic                 lane_enable;
    logic [  EPOCH_W-1:0] lane_epoch;
    logic [  RATIO_W-1:0] lane_ratio;
    logic [TKD_SEQ_W-1:0] next_seq;
    logic [  RATIO_W-1:0] gap;
    logic                 seen;
    logic [  DCODE_W-1:0] dcode_in;
    logic [  DCODE_W-1:0] dcode_clamped;

    wire                  valid = ddc_cap_valid[l];
    wire  [TKD_SEQ_W-1:0] seq = ddc_cap_data[l*LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W];
    wire  [  EPOCH_W-1:0] epoch = ddc_cap_data[l*LS_W+TKD_LS_EPOCH_LSB+:EPOCH_W];

    assign dcode_in = sch_ddc_dcode[l*DCODE_W+:DCODE_W];
    assign dcode_clamped = (dcode_in > DCODE_W'(TKD_DCODE_MAX)) ? DCODE_W'(TKD_DCODE_MAX) : dcode_in;

    // settings taken at the port, in force for outputs two cycles later
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restart_q   <= 1'b0;
        next_enable <= 1'b0;
        next_epoch  <= '0;
        next_ratio  <= RATIO_MIN;
        lane_enable <= 1'b0;
        lane_epoch  <= '0;
        lane_ratio  <= RATIO_MIN;
        next_seq    <= '0;
        gap         <= '0;
        seen        <= 1'b0;
      end else begin
        restart_q <= sch_ddc_commit[l] || reg_ddc_lane_reset[l];
        if (reg_ddc_lane_reset[l]) begin
          next_enable <= 1'b0;
          next_epoch  <= '0;
          next_ratio  <= RATIO_MIN;
        end else if (sch_ddc_commit[l]) begin
          next_enable <= sch_ddc_enable[l];
          next_epoch  <= sch_ddc_epoch[l*EPOCH_W+:EPOCH_W];
          next_ratio  <= RATIO_MIN << dcode_clamped;
        end
        if (restart_q) begin
          lane_enable <= next_enable;
          lane_epoch  <= next_epoch;
          lane_ratio  <= next_ratio;
          next_seq    <= '0;
          seen        <= 1'b0;
          gap         <= '0;
        end else begin
          if (valid) begin
            next_seq <= seq + TKD_SEQ_W'(1);
            seen     <= 1'b1;
            gap      <= RATIO_W'(1);
          end else if (gap != '1) begin
            gap <= gap + RATIO_W'(1);
          end
        end
      end
    end

    a_commit_flush :
    assert property (@(posedge clk) disable iff (!rst_n)
        sch_ddc_commit[l] || reg_ddc_lane_reset[l] |-> ##2 !ddc_cap_valid[l])
    else $error("tkd_ddc: lane %0d output two cycles after a commit or reset", l);

    a_disabled_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) !lane_enable |-> !valid)
    else $error("tkd_ddc: lane %0d output while disabled", l);

    a_sequence :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> seq == next_seq)
    else $error("tkd_ddc: lane %0d sequence %0d, expected %0d", l, seq, next_seq);

    a_epoch :
    assert property (@(posedge clk) disable iff (!rst_n) valid |-> epoch == lane_epoch)
    else $error("tkd_ddc: lane %0d epoch %0d, committed %0d", l, epoch, lane_epoch);

    a_rate :
    assert property (@(posedge clk) disable iff (!rst_n) valid && seen |-> gap >= lane_ratio)
    else $error("tkd_ddc: lane %0d outputs %0d cycles apart at D = %0d", l, gap, lane_ratio);
  end

endmodule

bind tkd_ddc tkd_ddc_chk #(
    .LANES(LANES)
) u_tkd_ddc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .adc_tvalid(adc_tvalid),
    .sch_ddc_commit(sch_ddc_commit),
    .sch_ddc_enable(sch_ddc_enable),
    .sch_ddc_dcode(sch_ddc_dcode),
    .sch_ddc_epoch(sch_ddc_epoch),
    .reg_ddc_lane_reset(reg_ddc_lane_reset),
    .ddc_cap_valid(ddc_cap_valid),
    .ddc_cap_data(ddc_cap_data),
    .ddc_sch_adc_count(ddc_sch_adc_count)
);
