module tkd_dma_cover_chk #(
    parameter int LANES = 8,
    parameter int BEAT_W = 138
) (
    input logic              clk,
    input logic              rst_n,
    input logic              llr_dma_valid,
    input logic [BEAT_W-1:0] llr_dma_beat,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready
);

  localparam int LANE_W = $clog2(LANES);
  localparam int BEAT_KIND_LSB = 130;
  localparam int BEAT_LANE_LSB = 135;
  localparam int OUTSTANDING = 8;

  logic [LANE_W-1:0] lane;
  logic              record;
  logic [LANES-1:0]  data_seen;
  logic [       4:0] outstanding;

  assign lane   = llr_dma_beat[BEAT_LANE_LSB+:LANE_W];
  assign record = llr_dma_beat[BEAT_KIND_LSB];

  // write bursts from the address handshake to the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      data_seen <= '0;
    end else begin
      outstanding <= outstanding + 5'(m_axi_awvalid && m_axi_awready) - 5'(m_axi_bvalid && m_axi_bready);
      if (llr_dma_valid) data_seen[lane] <= !record;
    end
  end

  c_dma_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 5'(OUTSTANDING));

  c_dma_record_no_data :
  cover property (@(posedge clk) disable iff (!rst_n) llr_dma_valid && record && !data_seen[lane]);

endmodule

// short record descriptors are found by the lane
module tkd_dma_lane_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic step_short
);

  c_dma_record_desc_short :
  cover property (@(posedge clk) disable iff (!rst_n) step_short);

endmodule

// a closed buffer whose writes still wait for their responses
module tkd_dma_complete_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic waiting
);

  c_dma_completion_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting);

endmodule

bind tkd_dma tkd_dma_cover_chk #(
    .LANES(LANES),
    .BEAT_W(TKD_LB_W)
) u_tkd_dma_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_dma_valid(llr_dma_valid),
    .llr_dma_beat(llr_dma_beat),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready)
);

bind tkd_dma_lane tkd_dma_lane_cover_chk u_tkd_dma_lane_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .step_short(step_short)
);

bind tkd_dma_complete tkd_dma_complete_cover_chk u_tkd_dma_complete_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .waiting(slot_valid[ci] && slot_closed[ci] && !slot_done[ci] && !slot_idle[ci])
);
