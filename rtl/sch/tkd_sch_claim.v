module tkd_sch_claim (
    clk,
    rst_n,
    psd_det_pulse,
    psd_det_count,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    lane_claim_want,
    lane_claimed,
    lane_claimed_centre,
    lane_claim_grant,
    claim_centre,
    claim_width,
    claim_power,
    sch_reg_claim
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam L = TKD_LANES;
  localparam D = TKD_DET_MAX;

  input wire clk;
  input wire rst_n;
  input wire psd_det_pulse;
  input wire [SCH_DET_COUNT_W-1:0] psd_det_count;
  input wire [D*SCH_DET_CENTRE_W-1:0] psd_det_center;
  input wire [D*SCH_DET_WIDTH_W-1:0] psd_det_width;
  input wire [D*SCH_DET_POWER_W-1:0] psd_det_power;
  input wire [L-1:0] lane_claim_want;
  input wire [L-1:0] lane_claimed;
  input wire [L*SCH_DET_CENTRE_W-1:0] lane_claimed_centre;
  output reg [L-1:0] lane_claim_grant;
  output reg [SCH_DET_CENTRE_W-1:0] claim_centre;
  output reg [SCH_DET_WIDTH_W-1:0] claim_width;
  output reg [SCH_DET_POWER_W-1:0] claim_power;
  output reg [D*SCH_CLAIM_W-1:0] sch_reg_claim;

  // an entry is claimed while an auto lane is tuned within half its width of its centre
  reg [D-1:0] claim_taken;
  reg [D*SCH_CLAIM_W-1:0] claim_next;
  integer ce;
  integer cl;

  function claim_near;
    input [SCH_DET_CENTRE_W-1:0] tuned;
    input [SCH_DET_CENTRE_W-1:0] centre;
    input [SCH_DET_WIDTH_W-2:0] half;
    reg signed [SCH_DET_CENTRE_W:0] offset;
    reg [SCH_DET_CENTRE_W:0] distance;
    begin
      offset = $signed({tuned[SCH_DET_CENTRE_W-1], tuned}) - $signed({centre[SCH_DET_CENTRE_W-1], centre});
      distance = offset[SCH_DET_CENTRE_W] ? -offset : offset;
      claim_near = distance <= {1'b0, half};
    end
  endfunction

  always @(*) begin
    claim_next = {D * SCH_CLAIM_W{1'b0}};
    for (ce = 0; ce < D; ce = ce + 1) begin
      for (cl = L - 1; cl >= 0; cl = cl - 1) begin
        if (lane_claimed[cl] && (ce < psd_det_count)
            && claim_near(lane_claimed_centre[cl*SCH_DET_CENTRE_W+:SCH_DET_CENTRE_W],
                          psd_det_center[ce*SCH_DET_CENTRE_W+:SCH_DET_CENTRE_W],
                          psd_det_width[ce*SCH_DET_WIDTH_W+1+:SCH_DET_WIDTH_W-1])) begin
          claim_next[ce*SCH_CLAIM_W+:SCH_CLAIM_W] = {
            {(SCH_CLAIM_W - 1 - TKD_LANE_W) {1'b0}}, cl[TKD_LANE_W-1:0], 1'b1
          };
        end
      end
    end
  end

  always @(*) begin
    for (ce = 0; ce < D; ce = ce + 1) begin
      claim_taken[ce] = sch_reg_claim[ce*SCH_CLAIM_W];
    end
  end

  // strongest free entry in two stages, four groups of four then the groups
  reg [1:0] claim_step;
  reg [2:0] claim_hold;
  reg [TKD_LANE_W-1:0] claim_lane;
  reg [3:0] group_found;
  reg [SCH_DET_IDX_W-1:0] group_index[0:3];
  reg [SCH_DET_POWER_W-1:0] group_power[0:3];
  reg best_found;
  reg [SCH_DET_IDX_W-1:0] best_index;
  reg [SCH_DET_POWER_W-1:0] best_power;
  reg [TKD_LANE_W-1:0] claim_pick;
  reg [3:0] stage_found;
  reg [SCH_DET_IDX_W-1:0] stage_index[0:3];
  reg [SCH_DET_POWER_W-1:0] stage_power[0:3];
  reg [31:0] stage_slot;
  integer gi;
  integer gj;
  integer z;

  always @(*) begin
    stage_slot = 32'd0;
    for (gi = 0; gi < 4; gi = gi + 1) begin
      stage_found[gi] = 1'b0;
      stage_index[gi] = {SCH_DET_IDX_W{1'b0}};
      stage_power[gi] = {SCH_DET_POWER_W{1'b0}};
      for (gj = 0; gj < 4; gj = gj + 1) begin
        if ((gi * 4 + gj < psd_det_count) && !claim_taken[gi*4+gj]
            && (!stage_found[gi] || (psd_det_power[(gi*4+gj)*SCH_DET_POWER_W+:SCH_DET_POWER_W] > stage_power[gi]))) begin
          stage_found[gi] = 1'b1;
          stage_slot = gi * 4 + gj;
          stage_index[gi] = stage_slot[SCH_DET_IDX_W-1:0];
          stage_power[gi] = psd_det_power[(gi*4+gj)*SCH_DET_POWER_W+:SCH_DET_POWER_W];
        end
      end
    end
    best_found = 1'b0;
    best_index = {SCH_DET_IDX_W{1'b0}};
    best_power = {SCH_DET_POWER_W{1'b0}};
    for (gi = 0; gi < 4; gi = gi + 1) begin
      if (group_found[gi] && (!best_found || (group_power[gi] > best_power))) begin
        best_found = 1'b1;
        best_index = group_index[gi];
        best_power = group_power[gi];
      end
    end
    claim_pick = {TKD_LANE_W{1'b0}};
    for (z = L - 1; z >= 0; z = z - 1) begin
      if (lane_claim_want[z]) claim_pick = z[TKD_LANE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sch_reg_claim <= {D * SCH_CLAIM_W{1'b0}};
      claim_step <= 2'd0;
      claim_hold <= 3'd0;
      claim_lane <= {TKD_LANE_W{1'b0}};
      group_found <= 4'd0;
      for (gi = 0; gi < 4; gi = gi + 1) begin
        group_index[gi] <= {SCH_DET_IDX_W{1'b0}};
        group_power[gi] <= {SCH_DET_POWER_W{1'b0}};
      end
      lane_claim_grant <= {L{1'b0}};
      claim_centre <= {SCH_DET_CENTRE_W{1'b0}};
      claim_width <= {SCH_DET_WIDTH_W{1'b0}};
      claim_power <= {SCH_DET_POWER_W{1'b0}};
    end else begin
      sch_reg_claim <= claim_next;
      lane_claim_grant <= {L{1'b0}};
      case (claim_step)
        2'd0: begin
          if (|lane_claim_want && !psd_det_pulse) begin
            claim_lane <= claim_pick;
            claim_step <= 2'd1;
          end
        end
        2'd1: begin
          group_found <= stage_found;
          for (gi = 0; gi < 4; gi = gi + 1) begin
            group_index[gi] <= stage_index[gi];
            group_power[gi] <= stage_power[gi];
          end
          claim_step <= 2'd2;
        end
        2'd2: begin
          if (best_found && lane_claim_want[claim_lane] && !psd_det_pulse) begin
            lane_claim_grant[claim_lane] <= 1'b1;
            claim_centre <= psd_det_center[best_index*SCH_DET_CENTRE_W+:SCH_DET_CENTRE_W];
            claim_width <= psd_det_width[best_index*SCH_DET_WIDTH_W+:SCH_DET_WIDTH_W];
            claim_power <= best_power;
          end
          claim_hold <= 3'd4;
          claim_step <= 2'd3;
        end
        default: begin
          // wait until the grant shows in the claim flags
          if (claim_hold == 3'd0) claim_step <= 2'd0;
          else claim_hold <= claim_hold - 1'b1;
        end
      endcase
    end
  end

  wire claim_unused = ^stage_slot[31:SCH_DET_IDX_W];

endmodule
