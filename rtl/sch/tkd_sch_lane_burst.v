module tkd_sch_lane_burst (
    clk,
    rst_n,
    cfg_max_burst,
    demod_start,
    capture_start,
    decide_open,
    block_end,
    commit_open,
    bnd_out_index,
    overflow_move,
    ovf_end,
    burst_first,
    burst_limit,
    burst_open,
    burst_trigger
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire [SCH_MAX_BURST_W-1:0] cfg_max_burst;
  input wire demod_start;
  input wire [S-1:0] capture_start;
  input wire decide_open;
  input wire [S-1:0] block_end;
  input wire commit_open;
  input wire [S-1:0] bnd_out_index;
  input wire overflow_move;
  input wire [S-1:0] ovf_end;
  output reg [S-1:0] burst_first;
  output reg [S-1:0] burst_limit;
  output reg burst_open;
  output reg [S-1:0] burst_trigger;

  // a burst opened at a class or at a commit lock ends at its first sample plus the maximum burst length
  wire opening = decide_open || commit_open;
  wire [S-1:0] open_first = decide_open ? block_end : bnd_out_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_first <= {S{1'b0}};
      burst_limit <= {S{1'b0}};
      burst_open <= 1'b0;
      burst_trigger <= {S{1'b0}};
    end else begin
      if (demod_start) begin
        burst_first <= capture_start;
      end
      if (opening) begin
        burst_first <= open_first;
        burst_limit <= open_first + {6'd0, cfg_max_burst, 10'd0};
        burst_open <= cfg_max_burst != {SCH_MAX_BURST_W{1'b0}};
        burst_trigger <= open_first + {6'd0, cfg_max_burst, 10'd0} - SCH_BURST_LEAD;
      end
      if (overflow_move) begin
        burst_first <= ovf_end;
      end
    end
  end

endmodule
