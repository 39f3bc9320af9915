module tkd_dma_read_formal (
    clk,
    fetch_req,
    m_axi_arready
);
  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"

  // four lanes, so that the round robin order is more than a swap
  localparam int LANES = 4;
  localparam int LANE_W = 2;
  localparam int AW = TKD_AXI_ADDR_W;

  input logic clk;
  input logic [LANES-1:0] fetch_req;
  input logic m_axi_arready;

  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  // descriptor reads
  logic [LANES-1:0] fetch_grant;
  logic m_axi_arvalid;
  logic [TKD_AXI_ID_W-1:0] m_axi_arid;
  logic [AW-1:0] m_axi_araddr;
  logic [TKD_AXI_LEN_W-1:0] m_axi_arlen;

  tkd_dma_read #(
      .LANES(LANES)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_req    (fetch_req),
      .fetch_beats  ({LANES{3'd1}}),
      .fetch_addr   ('0),
      .fetch_grant  (fetch_grant),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen)
  );

  // grants to other lanes while a lane keeps its request up
  logic [LANE_W:0] reads_waited[LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n || !fetch_req[l] || fetch_grant[l]) reads_waited[l] <= '0;
      else if (fetch_grant != 0 && reads_waited[l] != '1) reads_waited[l] <= reads_waited[l] + 1'b1;
    end
  end

  // a read address whenever the port is free and a lane asks, and round robin among the lanes
  // one grant at a time to a requesting lane, an address whenever the port is free, round robin
  always_comb begin
    if (started) begin
      assert ((fetch_grant & (fetch_grant - 1'b1)) == 0);
      assert ((fetch_grant & ~fetch_req) == 0);
      if (!m_axi_arvalid && fetch_req != 0) assert (fetch_grant != 0);
      for (int l = 0; l < LANES; l++) assert (reads_waited[l] <= LANES - 1);
    end
  end

endmodule
