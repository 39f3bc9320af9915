module tkd_dma_chk #(
    parameter LANES = 8
) (
    input logic               clk,
    input logic               rst_n,
    input logic               m_axi_awvalid,
    input logic               m_axi_awready,
    input logic [        3:0] m_axi_awid,
    input logic [       39:0] m_axi_awaddr,
    input logic [        7:0] m_axi_awlen,
    input logic               m_axi_wvalid,
    input logic               m_axi_wready,
    input logic [      127:0] m_axi_wdata,
    input logic               m_axi_wlast,
    input logic               m_axi_bvalid,
    input logic               m_axi_bready,
    input logic [        3:0] m_axi_bid,
    input logic               m_axi_arvalid,
    input logic               m_axi_arready,
    input logic [        3:0] m_axi_arid,
    input logic [       39:0] m_axi_araddr,
    input logic [        7:0] m_axi_arlen,
    input logic               m_axi_rvalid,
    input logic               m_axi_rready,
    input logic [        3:0] m_axi_rid,
    input logic               m_axi_rlast,
    input logic [  LANES-1:0] reg_dma_lane_reset,
    input logic [  LANES-1:0] lane_stop,
    input logic               issue_valid,
    input logic [        2:0] issue_lane,
    input logic [        1:0] issue_kind,
    input logic [        3:0] outstanding,
    input logic               join_mismatch,
    input logic [LANES*7-1:0] lane_wr_ptr,
    input logic [LANES*7-1:0] lane_free_ptr,
    input logic [LANES*7-1:0] lane_issue_ptr
);

  localparam int IDS = 16;
  localparam int WRITES_MAX = 8;
  localparam int FIFO_DEPTH = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = 16;
  localparam logic [1:0] KIND_DONE = 2'd2;

  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic ar_hs;
  logic r_hs;
  logic aw_new;
  logic aw_wait;
  int writes_open;
  int write_ids[IDS];
  int read_ids[IDS];
  int aw_lens[$];
  int w_beat;
  int w_len;

  assign aw_hs  = m_axi_awvalid && m_axi_awready;
  assign w_hs   = m_axi_wvalid && m_axi_wready;
  assign b_hs   = m_axi_bvalid && m_axi_bready;
  assign ar_hs  = m_axi_arvalid && m_axi_arready;
  assign r_hs   = m_axi_rvalid && m_axi_rready;
  assign aw_new = m_axi_awvalid && !aw_wait;
  assign w_len  = aw_lens.size() > 0 ? aw_lens[0] : -1;

  // bookkeeping from the port handshakes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_wait     <= 1'b0;
      writes_open <= 0;
      w_beat      <= 0;
      aw_lens.delete();
      for (int id = 0; id < IDS; id++) begin
        write_ids[id] <= 0;
        read_ids[id]  <= 0;
      end
    end else begin
      aw_wait <= m_axi_awvalid && !m_axi_awready;
      writes_open <= writes_open + int'(aw_hs) - int'(b_hs);
      if (aw_new) begin
        aw_lens.push_back(int'(m_axi_awlen));
      end
      if (w_hs) begin
        if (m_axi_wlast) begin
          w_beat <= 0;
          if (aw_lens.size() > 0) begin
            aw_lens.pop_front();
          end
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      for (int id = 0; id < IDS; id++) begin
        write_ids[id] <= write_ids[id] + int'(aw_hs && m_axi_awid == id) -
            int'(b_hs && m_axi_bid == id);
        read_ids[id] <= read_ids[id] + int'(ar_hs && m_axi_arid == id) -
            int'(r_hs && m_axi_rlast && m_axi_rid == id);
      end
    end
  end

  // write address channel
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid)
  else $error("tkd_dma: awvalid dropped before awready");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=> $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else $error("tkd_dma: aw payload changed while waiting");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awlen < 16 && m_axi_awid < LANES && m_axi_awaddr[3:0] == 4'h0 &&
      int'(m_axi_awaddr[11:0]) + (int'(m_axi_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("tkd_dma: aw id %0d addr %h len %0d", m_axi_awid, m_axi_awaddr, m_axi_awlen);

  a_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= WRITES_MAX && outstanding <= WRITES_MAX)
  else $error("tkd_dma: %0d writes outstanding", writes_open);

  // write data channel
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid)
  else $error("tkd_dma: wvalid dropped before wready");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=> $stable(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $error("tkd_dma: w payload changed while waiting");

  a_w_gapless :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs && !m_axi_wlast |=> m_axi_wvalid)
  else $error("tkd_dma: wvalid fell inside a burst");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> w_len >= 0)
  else $error("tkd_dma: write data without an address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wlast == (w_beat == w_len))
  else $error("tkd_dma: wlast %0d on beat %0d of a %0d-beat burst", m_axi_wlast, w_beat, w_len + 1);

  // responses
  a_b_matched :
  assert property (@(posedge clk) disable iff (!rst_n) b_hs |-> write_ids[m_axi_bid] > 0)
  else $error("tkd_dma: write response for id %0d with nothing outstanding", m_axi_bid);

  a_r_matched :
  assert property (@(posedge clk) disable iff (!rst_n) r_hs |-> read_ids[m_axi_rid] > 0)
  else $error("tkd_dma: read data for id %0d with nothing outstanding", m_axi_rid);

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> m_axi_bready && m_axi_rready)
  else $error("tkd_dma: bready or rready low out of reset");

  // read address channel
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid)
  else $error("tkd_dma: arvalid dropped before arready");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=> $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("tkd_dma: ar payload changed while waiting");

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arlen < 4 && m_axi_arid < LANES && m_axi_araddr[3:0] == 4'h0 &&
      int'(m_axi_araddr[11:0]) + (int'(m_axi_arlen) + 1) * BEAT_BYTES <= PAGE_BYTES)
  else $error("tkd_dma: ar id %0d addr %h len %0d", m_axi_arid, m_axi_araddr, m_axi_arlen);

  a_ar_one :
  assert property (@(posedge clk) disable iff (!rst_n) ar_hs |-> read_ids[m_axi_arid] == 0)
  else $error("tkd_dma: second read of lane %0d", m_axi_arid);

  // lanes that stop issue only completions
  a_stop_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid && issue_kind != KIND_DONE |->
      !reg_dma_lane_reset[issue_lane] && !lane_stop[issue_lane])
  else $error("tkd_dma: burst of kind %0d issued for stopped lane %0d", issue_kind, issue_lane);

  a_join :
  assert property (@(posedge clk) disable iff (!rst_n) !join_mismatch)
  else $error("tkd_dma: record token and fields of different bursts");

  // output fifo pointers, free <= issue <= write
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fifo
    logic [6:0] used;
    logic [6:0] ahead;
    assign used  = lane_wr_ptr[lane*7+:7] - lane_free_ptr[lane*7+:7];
    assign ahead = lane_wr_ptr[lane*7+:7] - lane_issue_ptr[lane*7+:7];

    a_fifo_used :
    assert property (@(posedge clk) disable iff (!rst_n) used <= FIFO_DEPTH && ahead <= used)
    else $error("tkd_dma: lane %0d fifo holds %0d beats, %0d not issued", lane, used, ahead);
  end

endmodule

module tkd_dma_input_chk (
    input logic clk,
    input logic rst_n,
    input logic in_record,
    input logic tok_full,
    input logic tok_pop,
    input logic fields_valid,
    input logic fields_full,
    input logic join_pop,
    input logic discard
);

  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"

  wire token_push = in_record && !discard;
  wire fields_push = fields_valid && !discard;

  localparam int AGE_W = $clog2(TKD_DMA_JOIN_DRAIN);

  // records of the lane in a bucket of three that drains one record per drain period
  logic [2:0] token_level;
  logic [2:0] fields_level;
  logic [AGE_W-1:0] token_age;
  logic [AGE_W-1:0] fields_age;
  wire token_drain = token_level != 0 && token_age == TKD_DMA_JOIN_DRAIN - 1;
  wire fields_drain = fields_level != 0 && fields_age == TKD_DMA_JOIN_DRAIN - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_level  <= '0;
      fields_level <= '0;
      token_age    <= '0;
      fields_age   <= '0;
    end else begin
      token_level  <= token_level - 3'(token_drain) + 3'(token_push);
      fields_level <= fields_level - 3'(fields_drain) + 3'(fields_push);
      token_age    <= (token_level == 0 || token_drain) ? '0 : token_age + 1;
      fields_age   <= (fields_level == 0 || fields_drain) ? '0 : fields_age + 1;
    end
  end

  a_token_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_push |-> token_level - 3'(token_drain) < TKD_DMA_JOIN_RECORDS)
  else $error("tkd_dma: record tokens of one lane beyond %0d back to back and one per %0d cycles",
              TKD_DMA_JOIN_RECORDS, TKD_DMA_JOIN_DRAIN);

  a_fields_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      fields_push |-> fields_level - 3'(fields_drain) < TKD_DMA_JOIN_RECORDS)
  else $error("tkd_dma: record fields of one lane beyond %0d back to back and one per %0d cycles",
              TKD_DMA_JOIN_RECORDS, TKD_DMA_JOIN_DRAIN);

  a_token_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) token_push |-> !tok_full || tok_pop)
  else $error("tkd_dma: record token arrived with the token fifo full");

  a_fields_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) fields_push |-> !fields_full || join_pop)
  else $error("tkd_dma: record fields arrived with the fields fifo full");

endmodule

bind tkd_dma tkd_dma_chk #(
    .LANES(LANES)
) u_tkd_dma_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_awlen       (m_axi_awlen),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wlast       (m_axi_wlast),
    .m_axi_bvalid      (m_axi_bvalid),
    .m_axi_bready      (m_axi_bready),
    .m_axi_bid         (m_axi_bid),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_arlen       (m_axi_arlen),
    .m_axi_rvalid      (m_axi_rvalid),
    .m_axi_rready      (m_axi_rready),
    .m_axi_rid         (m_axi_rid),
    .m_axi_rlast       (m_axi_rlast),
    .reg_dma_lane_reset(reg_dma_lane_reset),
    .lane_stop         (lane_stop),
    .issue_valid       (issue_valid),
    .issue_lane        (3'(issue_lane)),
    .issue_kind        (issue_kind),
    .outstanding       (outstanding),
    .join_mismatch     (join_mismatch),
    .lane_wr_ptr       (lane_wr_ptr),
    .lane_free_ptr     (lane_free_ptr),
    .lane_issue_ptr    (lane_issue_ptr)
);

bind tkd_dma_input tkd_dma_input_chk u_tkd_dma_input_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_record   (in_record),
    .tok_full    (tok_full),
    .tok_pop     (tok_pop),
    .fields_valid(fields_valid),
    .fields_full (fields_full),
    .join_pop    (join_pop),
    .discard     (discard)
);
