module tkd_dma_write (
    clk,
    rst_n,
    wr_req,
    wr_kind,
    wr_addr,
    wr_beats,
    wr_fifo_ptr,
    wr_rec_slot,
    wr_rec_part,
    wr_word,
    wr_weight,
    wr_grant,
    b_done,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wlast,
    fifo_re,
    fifo_raddr,
    fifo_rdata,
    rec_re,
    rec_raddr,
    rec_rdata,
    rec_port_free,
    free_valid,
    rec_free,
    issue_valid,
    issue_lane,
    issue_kind,
    outstanding
);
  `include "tkd_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  parameter LANES = TKD_LANES;
  localparam LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam SW = TKD_DMA_SLOT_W;
  localparam KW = TKD_DMA_BEATS_W;
  localparam AW = TKD_AXI_ADDR_W;
  localparam DW = TKD_AXI_DATA_W;
  localparam WW = TKD_DMA_WEIGHT_W;
  localparam FA = TKD_DMA_FIFO_AW;
  localparam OW = TKD_DMA_OUT_W;
  localparam QUEUE_LOG2 = 3;
  localparam QW = QUEUE_LOG2 + 1;
  localparam [QW-1:0] QUEUE_DEPTH = 1 << QUEUE_LOG2;
  localparam [QW-1:0] REC_SPACE = QUEUE_DEPTH - TKD_DMA_REC_BEATS;
  localparam [OW-1:0] OUT_MAX = TKD_DMA_OUTSTANDING;

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] wr_req;
  input wire [LANES*TKD_DMA_KIND_W-1:0] wr_kind;
  input wire [LANES*AW-1:0] wr_addr;
  input wire [LANES*KW-1:0] wr_beats;
  input wire [LANES*FA-1:0] wr_fifo_ptr;
  input wire [LANES*SW-1:0] wr_rec_slot;
  input wire [LANES*TKD_DMA_PART_W-1:0] wr_rec_part;
  input wire [LANES*DW-1:0] wr_word;
  input wire [LANES*WW-1:0] wr_weight;
  output reg [LANES-1:0] wr_grant;
  input wire b_done;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [TKD_AXI_ID_W-1:0] m_axi_awid;
  output reg [AW-1:0] m_axi_awaddr;
  output reg [TKD_AXI_LEN_W-1:0] m_axi_awlen;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  output reg [DW-1:0] m_axi_wdata;
  output reg m_axi_wlast;
  output wire fifo_re;
  output wire [LANE_W+FA-1:0] fifo_raddr;
  input wire [DW-1:0] fifo_rdata;
  output wire rec_re;
  output wire [LANE_W+SW-1:0] rec_raddr;
  input wire [TKD_REC_W-1:0] rec_rdata;
  input wire rec_port_free;
  output wire [LANES-1:0] free_valid;
  output wire [LANES-1:0] rec_free;
  output wire issue_valid;
  output wire [LANE_W-1:0] issue_lane;
  output wire [TKD_DMA_KIND_W-1:0] issue_kind;
  output wire [OW-1:0] outstanding;

  // weighted round robin
  reg [LANE_W-1:0] arb_lane;
  reg [WW-1:0] arb_credit;
  reg [OW-1:0] out_count;
  reg job_active;
  reg pick_valid;
  reg [LANE_W-1:0] pick;
  reg [LANE_W-1:0] pick_index;
  integer step;

  wire can_issue = !m_axi_awvalid && !job_active && out_count < OUT_MAX;
  wire stay = wr_req[arb_lane] && arb_credit != {WW{1'b0}};

  always @(*) begin
    pick_valid = 1'b0;
    pick = arb_lane;
    for (step = LANES; step >= 1; step = step - 1) begin
      pick_index = arb_lane + step[LANE_W-1:0];
      if (wr_req[pick_index]) begin
        pick_valid = 1'b1;
        pick = pick_index;
      end
    end
    if (stay) begin
      pick_valid = 1'b1;
      pick = arb_lane;
    end
  end

  wire grant = can_issue && pick_valid;
  wire [WW-1:0] pick_weight = wr_weight[pick*WW+:WW];
  wire [TKD_DMA_KIND_W-1:0] pick_kind = wr_kind[pick*TKD_DMA_KIND_W+:TKD_DMA_KIND_W];
  wire [KW-1:0] pick_beats = wr_beats[pick*KW+:KW];

  integer lane;
  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      wr_grant[lane] = grant && pick == lane[LANE_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_lane   <= {LANE_W{1'b0}};
      arb_credit <= {WW{1'b0}};
    end else if (grant) begin
      arb_lane <= pick;
      if (stay) begin
        arb_credit <= arb_credit - 1'b1;
      end else if (pick_weight != {WW{1'b0}}) begin
        arb_credit <= pick_weight - 1'b1;
      end else begin
        arb_credit <= {WW{1'b0}};
      end
    end
  end

  // writes outstanding from the address to the response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= {OW{1'b0}};
    end else begin
      out_count <= out_count + {{(OW - 1) {1'b0}}, grant} - {{(OW - 1) {1'b0}}, b_done};
    end
  end

  // address channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
    end else if (grant) begin
      m_axi_awvalid <= 1'b1;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      m_axi_awid   <= {{(TKD_AXI_ID_W - LANE_W) {1'b0}}, pick};
      m_axi_awaddr <= wr_addr[pick*AW+:AW];
      m_axi_awlen  <= {{(TKD_AXI_LEN_W - KW) {1'b0}}, pick_beats - 1'b1};
    end
  end

  // beat job of the burst just issued
  reg [TKD_DMA_KIND_W-1:0] job_kind;
  reg [LANE_W-1:0] job_lane;
  reg [FA-1:0] job_ptr;
  reg [KW-1:0] job_left;
  reg [SW-1:0] job_slot;
  reg [TKD_DMA_PART_W-1:0] job_part;
  reg [DW-1:0] job_word;
  reg job_read;

  // two-cycle ram read pipeline and record beats
  reg pipe_s1;
  reg pipe_s2;
  reg [TKD_DMA_KIND_W-1:0] pipe_kind_s1;
  reg [TKD_DMA_KIND_W-1:0] pipe_kind_s2;
  reg pipe_last_s1;
  reg pipe_last_s2;
  reg [DW-1:0] pipe_word_s1;
  reg [DW-1:0] pipe_word_s2;
  reg [1:0] rec_rest;
  reg rec_final;
  reg [TKD_REC_W-1:0] rec_hold;
  reg [LANE_W-1:0] pipe_lane_s1;
  reg [LANE_W-1:0] pipe_lane_s2;
  reg [LANE_W-1:0] rec_lane;

  wire wq_empty;
  wire wq_full;
  wire [QW-1:0] wq_count;
  localparam TAG_W = LANE_W + 2;
  localparam WQ_W = TAG_W + DW + 1;
  wire [WQ_W-1:0] wq_head;
  wire wq_pop = !wq_empty && (!m_axi_wvalid || m_axi_wready);
  wire [QW-1:0] wq_used = wq_count + {{(QW - 1) {1'b0}}, pipe_s1} +
      {{(QW - 1) {1'b0}}, pipe_s2} + {{(QW - 2) {1'b0}}, rec_rest};

  wire [1:0] job_beats_rec = job_left[1:0];
  wire job_data = job_active && job_kind == TKD_DMA_KIND_DATA;
  wire job_rec = job_active && job_kind == TKD_DMA_KIND_RECORD;
  wire job_done_kind = job_active && job_kind == TKD_DMA_KIND_DONE;
  wire step_data = job_data && wq_used < QUEUE_DEPTH;
  wire step_word = job_done_kind && wq_used < QUEUE_DEPTH;
  wire step_rec = job_rec && !job_read && rec_port_free && wq_used <= REC_SPACE;
  wire step_any = step_data || step_word || step_rec;
  wire data_end = step_data && job_left == 1;
  wire rec_end = job_rec && job_read && !pipe_s1 && !pipe_s2 && rec_rest == 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_read   <= 1'b0;
    end else if (grant) begin
      job_active <= 1'b1;
      job_read   <= 1'b0;
    end else if (data_end || step_word || rec_end) begin
      job_active <= 1'b0;
    end else if (step_rec) begin
      job_read <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      job_kind <= pick_kind;
      job_lane <= pick;
      job_ptr  <= wr_fifo_ptr[pick*FA+:FA];
      job_left <= pick_beats;
      job_slot <= wr_rec_slot[pick*SW+:SW];
      job_part <= wr_rec_part[pick*TKD_DMA_PART_W+:TKD_DMA_PART_W];
      job_word <= wr_word[pick*DW+:DW];
    end else if (step_data) begin
      job_ptr  <= job_ptr + 1'b1;
      job_left <= job_left - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_s1  <= 1'b0;
      pipe_s2  <= 1'b0;
      rec_rest <= 2'd0;
    end else begin
      pipe_s1 <= step_any;
      pipe_s2 <= pipe_s1;
      if (pipe_s2 && pipe_kind_s2 == TKD_DMA_KIND_RECORD) begin
        rec_rest <= job_beats_rec;
      end else if (rec_rest != 2'd0) begin
        rec_rest <= rec_rest - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    pipe_kind_s1 <= job_kind;
    pipe_lane_s1 <= job_lane;
    pipe_lane_s2 <= pipe_lane_s1;
    pipe_last_s1 <= data_end || step_word;
    pipe_word_s1 <= job_word;
    pipe_kind_s2 <= pipe_kind_s1;
    pipe_last_s2 <= pipe_last_s1;
    pipe_word_s2 <= pipe_word_s1;
    if (pipe_s2 && pipe_kind_s2 == TKD_DMA_KIND_RECORD) begin
      rec_hold  <= rec_rdata >> (DW * job_part[1:0]);
      rec_final <= job_part[2];
      rec_lane  <= pipe_lane_s2;
    end else if (rec_rest != 2'd0) begin
      rec_hold <= {{DW{1'b0}}, rec_hold[TKD_REC_W-1:DW]};
    end
  end

  // write data queue
  // each queued beat carries its lane and what its handshake frees
  reg wq_push;
  reg [WQ_W-1:0] wq_push_data;

  always @(*) begin
    wq_push = 1'b0;
    wq_push_data = {pipe_lane_s2, 2'b00, 1'b1, pipe_word_s2};
    if (rec_rest != 2'd0) begin
      wq_push = 1'b1;
      wq_push_data = {
        rec_lane, 1'b0, rec_final && rec_rest == 2'd1, rec_rest == 2'd1, rec_hold[DW-1:0]
      };
    end else if (pipe_s2 && pipe_kind_s2 == TKD_DMA_KIND_DATA) begin
      wq_push = 1'b1;
      wq_push_data = {pipe_lane_s2, 1'b1, 1'b0, pipe_last_s2, fifo_rdata};
    end else if (pipe_s2 && pipe_kind_s2 == TKD_DMA_KIND_DONE) begin
      wq_push = 1'b1;
    end
  end

  tkd_fifo #(
      .WIDTH     (WQ_W),
      .DEPTH_LOG2(QUEUE_LOG2)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .clr      (1'b0),
      .push     (wq_push),
      .push_data(wq_push_data),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .full     (wq_full),
      .count    (wq_count)
  );

  // data channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
    end else if (!m_axi_wvalid || m_axi_wready) begin
      m_axi_wvalid <= !wq_empty;
    end
  end

  reg [LANE_W-1:0] w_lane;
  reg w_frees_beat;
  reg w_frees_record;

  always @(posedge clk) begin
    if (wq_pop) begin
      m_axi_wdata    <= wq_head[DW-1:0];
      m_axi_wlast    <= wq_head[DW];
      w_frees_record <= wq_head[DW+1];
      w_frees_beat   <= wq_head[DW+2];
      w_lane         <= wq_head[DW+3+:LANE_W];
    end
  end

  wire w_handshake = m_axi_wvalid && m_axi_wready;

  assign fifo_re = step_data;
  assign fifo_raddr = {job_lane, job_ptr};
  assign rec_re = step_rec;
  assign rec_raddr = {job_lane, job_slot};
  assign free_valid = {{(LANES - 1) {1'b0}}, w_handshake && w_frees_beat} << w_lane;
  assign rec_free = {{(LANES - 1) {1'b0}}, w_handshake && w_frees_record} << w_lane;
  assign issue_valid = grant;
  assign issue_lane = pick;
  assign issue_kind = pick_kind;
  assign outstanding = out_count;

  wire write_unused = wq_full;

endmodule
