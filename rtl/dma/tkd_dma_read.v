module tkd_dma_read (
    clk,
    rst_n,
    fetch_req,
    fetch_beats,
    fetch_addr,
    fetch_grant,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen
);
  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"
  parameter LANES = TKD_LANES;
  localparam LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam AW = TKD_AXI_ADDR_W;
  localparam FETCH_W = 3;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] fetch_req;
  input wire [LANES*FETCH_W-1:0] fetch_beats;
  input wire [LANES*AW-1:0] fetch_addr;
  output reg [LANES-1:0] fetch_grant;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [TKD_AXI_ID_W-1:0] m_axi_arid;
  output reg [AW-1:0] m_axi_araddr;
  output reg [TKD_AXI_LEN_W-1:0] m_axi_arlen;

  reg [LANE_W-1:0] rd_last;
  reg pick_valid;
  reg [LANE_W-1:0] pick;
  reg [LANE_W-1:0] pick_index;
  integer step;
  integer lane;

  // round robin in lane order after the lane served last
  always @(*) begin
    pick_valid = 1'b0;
    pick = rd_last;
    for (step = LANES; step >= 1; step = step - 1) begin
      pick_index = rd_last + step[LANE_W-1:0];
      if (fetch_req[pick_index]) begin
        pick_valid = 1'b1;
        pick = pick_index;
      end
    end
  end

  wire grant = !m_axi_arvalid && pick_valid;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      fetch_grant[lane] = grant && pick == lane[LANE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      rd_last <= {LANE_W{1'b0}};
    end else if (grant) begin
      m_axi_arvalid <= 1'b1;
      rd_last <= pick;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      m_axi_arid <= {{(TKD_AXI_ID_W - LANE_W) {1'b0}}, pick};
      m_axi_araddr <= fetch_addr[pick*AW+:AW];
      m_axi_arlen <= {
        {(TKD_AXI_LEN_W - FETCH_W) {1'b0}}, fetch_beats[pick*FETCH_W+:FETCH_W] - 1'b1
      };
    end
  end

endmodule
