module tkd_dma_write_formal (
    clk,
    wr_req,
    wr_kind,
    wr_beats,
    wr_weight,
    b_done,
    m_axi_awready,
    m_axi_wready,
    rec_port_free
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"

  // four lanes, so that the round robin order is more than a swap
  localparam int LANES = 4;
  localparam int LANE_W = 2;
  localparam int AW = TKD_AXI_ADDR_W;
  localparam int DW = TKD_AXI_DATA_W;
  localparam int WW = TKD_DMA_WEIGHT_W;
  localparam int KW = TKD_DMA_BEATS_W;

  input logic clk;
  input logic [LANES-1:0] wr_req;
  input logic [LANES*TKD_DMA_KIND_W-1:0] wr_kind;
  input logic [LANES*KW-1:0] wr_beats;
  input logic [LANES*WW-1:0] wr_weight;
  input logic b_done;
  input logic m_axi_awready;
  input logic m_axi_wready;
  input logic rec_port_free;

  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  // write bursts
  logic [LANES-1:0] wr_grant;
  logic m_axi_awvalid;
  logic [TKD_AXI_ID_W-1:0] m_axi_awid;
  logic [AW-1:0] m_axi_awaddr;
  logic [TKD_AXI_LEN_W-1:0] m_axi_awlen;
  logic m_axi_wvalid;
  logic [DW-1:0] m_axi_wdata;
  logic m_axi_wlast;
  logic fifo_re;
  logic [LANE_W+TKD_DMA_FIFO_AW-1:0] fifo_raddr;
  logic rec_re;
  logic [LANE_W+TKD_DMA_SLOT_W-1:0] rec_raddr;
  logic [LANES-1:0] free_valid;
  logic [LANES-1:0] rec_free;
  logic issue_valid;
  logic [LANE_W-1:0] issue_lane;
  logic [TKD_DMA_KIND_W-1:0] issue_kind;
  logic [TKD_DMA_OUT_W-1:0] outstanding;

  tkd_dma_write #(
      .LANES(LANES)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req       (wr_req),
      .wr_kind      (wr_kind),
      .wr_addr      ('0),
      .wr_beats     (wr_beats),
      .wr_fifo_ptr  ('0),
      .wr_rec_slot  ('0),
      .wr_rec_part  ('0),
      .wr_word      ('0),
      .wr_weight    (wr_weight),
      .wr_grant     (wr_grant),
      .b_done       (b_done),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wlast  (m_axi_wlast),
      .fifo_re      (fifo_re),
      .fifo_raddr   (fifo_raddr),
      .fifo_rdata   ('0),
      .rec_re       (rec_re),
      .rec_raddr    (rec_raddr),
      .rec_rdata    ('0),
      .rec_port_free(rec_port_free),
      .free_valid   (free_valid),
      .rec_free     (rec_free),
      .issue_valid  (issue_valid),
      .issue_lane   (issue_lane),
      .issue_kind   (issue_kind),
      .outstanding  (outstanding)
  );

  // WEIGHT.DMA is 1 to 15 and stays fixed, bursts of 1 to 16 beats of a known kind, and a
  // response only for a burst outstanding
  logic [LANES*WW-1:0] weight_q;

  always_ff @(posedge clk) weight_q <= wr_weight;

  always_comb begin
    if (started) assume (wr_weight == weight_q);
    if (b_done) assume (outstanding != 0);
    for (int l = 0; l < LANES; l++) begin
      assume (wr_weight[l*WW+:WW] != 0);
      assume (wr_beats[l*KW+:KW] >= 1 && wr_beats[l*KW+:KW] <= 16);
      assume (wr_kind[l*TKD_DMA_KIND_W+:TKD_DMA_KIND_W] <= TKD_DMA_KIND_DONE);
    end
  end

  // grants to each other lane while a lane keeps its request up
  logic [WW-1:0] writes_waited[LANES][LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < LANES; k++) begin
        if (!rst_n || !wr_req[l] || wr_grant[l]) writes_waited[l][k] <= '0;
        else if (wr_grant[k] && writes_waited[l][k] != '1) writes_waited[l][k] <= writes_waited[l][k] + 1'b1;
      end
    end
  end

  // one grant at a time, to a requesting lane, and at most WEIGHT.DMA bursts of every other lane while
  // a lane waits, so a waiting lane is served after at most the sum of the other weights
  always_comb begin
    if (started) begin
      assert ((wr_grant & (wr_grant - 1'b1)) == 0);
      assert ((wr_grant & ~wr_req) == 0);
      if (u_write.can_issue && wr_req != 0) assert (wr_grant != 0);
      for (int l = 0; l < LANES; l++) begin
        for (int k = 0; k < LANES; k++) if (k != l) assert (writes_waited[l][k] <= wr_weight[k*WW+:WW]);
      end
    end
  end

endmodule
