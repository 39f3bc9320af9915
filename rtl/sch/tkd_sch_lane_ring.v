module tkd_sch_lane_ring (
    clk,
    rst_n,
    in_ring,
    ring_answer,
    ans_accept,
    ring_drop,
    act_base,
    act_quota,
    ring_known,
    ring_idle,
    ring_exhausted
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_ring;
  input wire ring_answer;
  input wire ans_accept;
  input wire ring_drop;
  input wire [SCH_BASE_W-1:0] act_base;
  input wire [SCH_QUOTA_W-1:0] act_quota;
  output wire ring_known;
  output wire ring_idle;
  output wire ring_exhausted;

  // ring known to tkd_cap
  reg ring_valid;
  reg [SCH_BASE_W-1:0] ring_base;
  reg [SCH_QUOTA_W-1:0] ring_quota;
  reg [4:0] retry_wait;
  reg [SCH_RING_TRIES_W-1:0] ring_refusals;

  assign ring_known = ring_valid && (ring_base == act_base) && (ring_quota == act_quota);
  assign ring_idle = retry_wait == 5'd0;
  assign ring_exhausted = &ring_refusals;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_valid <= 1'b0;
      ring_base <= {SCH_BASE_W{1'b0}};
      ring_quota <= {SCH_QUOTA_W{1'b0}};
      retry_wait <= 5'd0;
      ring_refusals <= {SCH_RING_TRIES_W{1'b0}};
    end else begin
      if (retry_wait != 5'd0) begin
        retry_wait <= retry_wait - 1'b1;
      end
      if (!in_ring) begin
        ring_refusals <= {SCH_RING_TRIES_W{1'b0}};
      end

      // a refused RING is sent again after 32 cycles
      if (ring_answer && ans_accept) begin
        ring_valid <= 1'b1;
        ring_base  <= act_base;
        ring_quota <= act_quota;
      end else if (ring_answer && !ring_exhausted) begin
        ring_refusals <= ring_refusals + 1'b1;
        retry_wait <= 5'd31;
      end
      if (ring_drop) begin
        ring_valid <= 1'b0;
      end
    end
  end

endmodule
