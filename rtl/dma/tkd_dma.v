module tkd_dma (
    clk,
    rst_n,
    llr_dma_valid,
    llr_dma_beat,
    sch_dma_epoch,
    sch_dma_rec_valid,
    sch_dma_rec,
    dma_sch_idle,
    dma_sch_error,
    dma_sch_error_epoch,
    reg_dma_lane_reset,
    reg_dma_ring_base,
    reg_dma_ring_log2_size,
    reg_dma_ring_enable,
    reg_dma_ring_tail,
    reg_dma_ring_start,
    reg_dma_ring_weight,
    dma_reg_head,
    dma_reg_desc,
    dma_reg_record,
    dma_reg_drop,
    dma_reg_error,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast
);
  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_regmap.vh"
  `include "tkd_dma_defs.vh"
  parameter LANES = TKD_LANES;
  localparam LANE_W = LANES > 1 ? $clog2(LANES) : 1;
  localparam AW = TKD_AXI_ADDR_W;
  localparam DW = TKD_AXI_DATA_W;
  localparam IDW = TKD_AXI_ID_W;
  localparam RW = TKD_AXI_RESP_W;
  localparam PW = TKD_DMA_FIFO_PTR_W;
  localparam FA = TKD_DMA_FIFO_AW;
  localparam SW = TKD_DMA_SLOT_W;
  localparam KW = TKD_DMA_BEATS_W;
  localparam KINDW = TKD_DMA_KIND_W;
  localparam IW = TKD_DMA_INDEX_W;
  localparam LOG2_W = TKD_DMA_LOG2_W;
  localparam WW = TKD_DMA_WEIGHT_W;
  localparam TOKEN_W = TKD_RT_FLAG_LSB + TKD_RT_FLAG_W;
  localparam COUNT_W = 32;
  localparam FETCH_W = 3;
  localparam STRB_W = DW / 8;
  localparam FIFO_DEPTH = LANES * TKD_DMA_FIFO_DEPTH;
  localparam REC_DEPTH = LANES * TKD_DMA_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire llr_dma_valid;
  input wire [TKD_LB_W-1:0] llr_dma_beat;
  input wire [LANES*TKD_EPOCH_W-1:0] sch_dma_epoch;
  input wire sch_dma_rec_valid;
  input wire [TKD_DR_W-1:0] sch_dma_rec;
  output wire [LANES-1:0] dma_sch_idle;
  output wire [LANES-1:0] dma_sch_error;
  output wire [LANES*TKD_EPOCH_W-1:0] dma_sch_error_epoch;
  input wire [LANES-1:0] reg_dma_lane_reset;
  input wire [LANES*AW-1:0] reg_dma_ring_base;
  input wire [LANES*LOG2_W-1:0] reg_dma_ring_log2_size;
  input wire [LANES-1:0] reg_dma_ring_enable;
  input wire [LANES*IW-1:0] reg_dma_ring_tail;
  input wire [LANES-1:0] reg_dma_ring_start;
  input wire [LANES*WW-1:0] reg_dma_ring_weight;
  output wire [LANES*IW-1:0] dma_reg_head;
  output wire [LANES-1:0] dma_reg_desc;
  output wire [LANES-1:0] dma_reg_record;
  output wire [LANES-1:0] dma_reg_drop;
  output wire [LANES-1:0] dma_reg_error;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [IDW-1:0] m_axi_awid;
  output wire [AW-1:0] m_axi_awaddr;
  output wire [TKD_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [DW-1:0] m_axi_wdata;
  output wire [STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [IDW-1:0] m_axi_bid;
  input wire [RW-1:0] m_axi_bresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [IDW-1:0] m_axi_arid;
  output wire [AW-1:0] m_axi_araddr;
  output wire [TKD_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [IDW-1:0] m_axi_rid;
  input wire [DW-1:0] m_axi_rdata;
  input wire [RW-1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // port registers
  reg ready_q;
  reg beat_valid_q;
  reg [TKD_LB_W-1:0] beat_q;
  reg [LANES*TKD_EPOCH_W-1:0] beat_epoch_q;
  reg [LANES-1:0] beat_reset_q;
  reg fields_valid_q;
  reg [TKD_DR_W-1:0] fields_q;
  reg b_valid_q;
  reg [IDW-1:0] b_id_q;
  reg [RW-1:0] b_resp_q;
  reg r_valid_q;
  reg [IDW-1:0] r_id_q;
  reg [DW-1:0] r_data_q;
  reg [RW-1:0] r_resp_q;
  reg r_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      beat_valid_q   <= 1'b0;
      beat_reset_q   <= {LANES{1'b0}};
      fields_valid_q <= 1'b0;
      b_valid_q      <= 1'b0;
      r_valid_q      <= 1'b0;
    end else begin
      ready_q        <= 1'b1;
      beat_valid_q   <= llr_dma_valid;
      beat_reset_q   <= reg_dma_lane_reset;
      fields_valid_q <= sch_dma_rec_valid;
      b_valid_q      <= m_axi_bvalid && ready_q;
      r_valid_q      <= m_axi_rvalid && ready_q;
    end
  end

  always @(posedge clk) begin
    beat_q <= llr_dma_beat;
    beat_epoch_q <= sch_dma_epoch;
    fields_q <= sch_dma_rec;
    b_id_q <= m_axi_bid;
    b_resp_q <= m_axi_bresp;
    r_id_q <= m_axi_rid;
    r_data_q <= m_axi_rdata;
    r_resp_q <= m_axi_rresp;
    r_last_q <= m_axi_rlast;
  end

  assign m_axi_bready  = ready_q;
  assign m_axi_rready  = ready_q;
  assign m_axi_awsize  = TKD_AXI_SIZE_16;
  assign m_axi_awburst = TKD_AXI_BURST_INCR;
  assign m_axi_awcache = TKD_AXI_CACHE_NORMAL;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = {STRB_W{1'b1}};
  assign m_axi_arsize  = TKD_AXI_SIZE_16;
  assign m_axi_arburst = TKD_AXI_BURST_INCR;
  assign m_axi_arcache = TKD_AXI_CACHE_NORMAL;
  assign m_axi_arprot  = 3'b000;

  wire [LANE_W-1:0] beat_lane = beat_q[TKD_LB_LANE_LSB+:LANE_W];
  wire [LANE_W-1:0] fields_lane = fields_q[TKD_DR_LANE_LSB+:LANE_W];

  // per-lane buses
  wire [LANES-1:0] lane_fifo_we;
  wire [LANES*FA-1:0] lane_fifo_waddr;
  wire [LANES*PW-1:0] lane_wr_ptr;
  wire [LANES*PW-1:0] lane_free_ptr;
  wire [LANES*PW-1:0] lane_issue_ptr;
  wire [LANES-1:0] lane_pend_valid;
  wire [LANES*PW-1:0] lane_pend_mark;
  wire [LANES-1:0] lane_pend_truncated;
  wire [LANES*TKD_BURST_W-1:0] lane_pend_burst;
  wire [LANES*TKD_EPOCH_W-1:0] lane_pend_epoch;
  wire [LANES-1:0] lane_stop;
  wire [LANES-1:0] join_req;
  wire [LANES-1:0] join_pop;
  wire [LANES*TKD_DR_W-1:0] join_fields;
  wire [LANES*TOKEN_W-1:0] join_token;
  wire [LANES*COUNT_W-1:0] join_first_drop;
  wire [LANES*COUNT_W-1:0] join_drops;
  wire [LANES-1:0] join_truncated;
  wire [LANES*PW-1:0] join_mark;
  wire [LANES*COUNT_W-1:0] join_symbol;
  wire [LANES*SW-1:0] store_tail;
  wire [LANES*TKD_DMA_HELD_W-1:0] store_count;
  wire [LANES-1:0] store_open;
  wire [LANES-1:0] join_busy;
  wire [LANES-1:0] join_held;
  wire join_mismatch;
  wire [LANES-1:0] commit_valid;
  wire commit_merge;
  wire [PW-1:0] commit_mark;
  wire commit_truncated;
  wire [TKD_BURST_W-1:0] commit_burst;
  wire [TKD_BURST_W-1:0] commit_new_burst;
  wire [TKD_EPOCH_W-1:0] commit_epoch;
  wire [LANES-1:0] fetch_req;
  wire [LANES*FETCH_W-1:0] fetch_beats;
  wire [LANES*AW-1:0] fetch_addr;
  wire [LANES-1:0] fetch_grant;
  wire [LANES-1:0] wr_req;
  wire [LANES*KINDW-1:0] wr_kind;
  wire [LANES*AW-1:0] wr_addr;
  wire [LANES*KW-1:0] wr_beats;
  wire [LANES*FA-1:0] wr_fifo_ptr;
  wire [LANES*SW-1:0] wr_rec_slot;
  wire [LANES*DW-1:0] wr_word;
  wire [LANES-1:0] wr_grant;
  wire [LANES-1:0] free_valid;
  wire [LANES-1:0] rec_free;
  wire [LANES*TKD_DMA_PART_W-1:0] wr_rec_part;
  wire issue_valid;
  wire [LANE_W-1:0] issue_lane;
  wire [KINDW-1:0] issue_kind;
  wire [TKD_DMA_OUT_W-1:0] outstanding;

  // lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      tkd_dma_input #(
          .LANE(lane)
      ) u_input (
          .clk            (clk),
          .rst_n          (rst_n),
          .lane_epoch     (sch_dma_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .beat_epoch     (beat_epoch_q[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .beat_reset     (beat_reset_q[lane]),
          .discard        (lane_stop[lane] || reg_dma_lane_reset[lane]),
          .beat_valid     (beat_valid_q && beat_lane == lane),
          .beat           (beat_q),
          .fields_valid   (fields_valid_q && fields_lane == lane),
          .fields         (fields_q),
          .fifo_issue_ptr (lane_issue_ptr[lane*PW+:PW]),
          .fifo_free_valid(free_valid[lane]),
          .fifo_we        (lane_fifo_we[lane]),
          .fifo_waddr     (lane_fifo_waddr[lane*FA+:FA]),
          .fifo_wr_ptr    (lane_wr_ptr[lane*PW+:PW]),
          .fifo_free_ptr  (lane_free_ptr[lane*PW+:PW]),
          .drop_pulse     (dma_reg_drop[lane]),
          .pend_mark_valid(lane_pend_valid[lane]),
          .pend_mark      (lane_pend_mark[lane*PW+:PW]),
          .pend_truncated (lane_pend_truncated[lane]),
          .pend_burst     (lane_pend_burst[lane*TKD_BURST_W+:TKD_BURST_W]),
          .pend_epoch     (lane_pend_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .join_req       (join_req[lane]),
          .join_pop       (join_pop[lane]),
          .join_fields    (join_fields[lane*TKD_DR_W+:TKD_DR_W]),
          .join_token     (join_token[lane*TOKEN_W+:TOKEN_W]),
          .join_first_drop(join_first_drop[lane*COUNT_W+:COUNT_W]),
          .join_drops     (join_drops[lane*COUNT_W+:COUNT_W]),
          .join_truncated (join_truncated[lane]),
          .join_mark      (join_mark[lane*PW+:PW]),
          .join_symbol    (join_symbol[lane*COUNT_W+:COUNT_W])
      );

      tkd_dma_lane #(
          .LANE(lane)
      ) u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .lane_epoch      (sch_dma_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .resp_epoch      (beat_epoch_q[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .lane_reset      (reg_dma_lane_reset[lane]),
          .ring_base       (reg_dma_ring_base[lane*AW+:AW]),
          .ring_log2_size  (reg_dma_ring_log2_size[lane*LOG2_W+:LOG2_W]),
          .ring_enable     (reg_dma_ring_enable[lane]),
          .ring_tail       (reg_dma_ring_tail[lane*IW+:IW]),
          .ring_start      (reg_dma_ring_start[lane]),
          .fifo_wr_ptr     (lane_wr_ptr[lane*PW+:PW]),
          .fifo_issue_ptr  (lane_issue_ptr[lane*PW+:PW]),
          .pend_mark_valid (lane_pend_valid[lane]),
          .pend_mark       (lane_pend_mark[lane*PW+:PW]),
          .pend_truncated  (lane_pend_truncated[lane]),
          .pend_burst      (lane_pend_burst[lane*TKD_BURST_W+:TKD_BURST_W]),
          .pend_epoch      (lane_pend_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .lane_stop       (lane_stop[lane]),
          .commit_valid    (commit_valid[lane]),
          .commit_merge    (commit_merge),
          .commit_mark     (commit_mark),
          .commit_truncated(commit_truncated),
          .commit_burst    (commit_burst),
          .commit_new_burst(commit_new_burst),
          .commit_epoch    (commit_epoch),
          .join_busy       (join_busy[lane]),
          .join_held       (join_held[lane]),
          .store_tail      (store_tail[lane*SW+:SW]),
          .store_count     (store_count[lane*TKD_DMA_HELD_W+:TKD_DMA_HELD_W]),
          .store_open      (store_open[lane]),
          .rec_read_done   (rec_free[lane]),
          .fetch_req       (fetch_req[lane]),
          .fetch_beats     (fetch_beats[lane*FETCH_W+:FETCH_W]),
          .fetch_addr      (fetch_addr[lane*AW+:AW]),
          .fetch_grant     (fetch_grant[lane]),
          .r_valid         (r_valid_q && r_id_q == lane),
          .r_data          (r_data_q),
          .r_resp          (r_resp_q),
          .r_last          (r_last_q),
          .b_valid         (b_valid_q && b_id_q == lane),
          .b_resp          (b_resp_q),
          .wr_req          (wr_req[lane]),
          .wr_kind         (wr_kind[lane*KINDW+:KINDW]),
          .wr_addr         (wr_addr[lane*AW+:AW]),
          .wr_beats        (wr_beats[lane*KW+:KW]),
          .wr_fifo_ptr     (wr_fifo_ptr[lane*FA+:FA]),
          .wr_rec_slot     (wr_rec_slot[lane*SW+:SW]),
          .wr_rec_part     (wr_rec_part[lane*TKD_DMA_PART_W+:TKD_DMA_PART_W]),
          .wr_word         (wr_word[lane*DW+:DW]),
          .wr_grant        (wr_grant[lane]),
          .head            (dma_reg_head[lane*IW+:IW]),
          .desc_pulse      (dma_reg_desc[lane]),
          .record_pulse    (dma_reg_record[lane]),
          .error_pulse     (dma_reg_error[lane]),
          .error_epoch     (dma_sch_error_epoch[lane*TKD_EPOCH_W+:TKD_EPOCH_W]),
          .idle            (dma_sch_idle[lane])
      );
    end
  endgenerate

  assign dma_sch_error = dma_reg_error;

  // output fifo storage, one region of 64 beats per lane
  wire fifo_re;
  wire [LANE_W+FA-1:0] fifo_raddr;
  wire [DW-1:0] fifo_rdata;
  reg [FA-1:0] fifo_waddr;
  integer index;

  always @(*) begin
    fifo_waddr = {FA{1'b0}};
    for (index = 0; index < LANES; index = index + 1) begin
      if (beat_lane == index[LANE_W-1:0]) begin
        fifo_waddr = lane_fifo_waddr[index*FA+:FA];
      end
    end
  end

  tkd_ram_1r1w #(
      .WIDTH(DW),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo_ram (
      .clk  (clk),
      .we   (|lane_fifo_we),
      .waddr({beat_lane, fifo_waddr}),
      .wdata(beat_q[TKD_LB_DATA_LSB+:DW]),
      .re   (fifo_re),
      .raddr(fifo_raddr),
      .rdata(fifo_rdata)
  );

  // record store, four entries per lane
  wire join_rec_we;
  wire [LANE_W+SW-1:0] join_rec_waddr;
  wire [TKD_REC_W-1:0] join_rec_wdata;
  wire join_rec_re;
  wire [LANE_W+SW-1:0] join_rec_raddr;
  wire write_rec_re;
  wire [LANE_W+SW-1:0] write_rec_raddr;
  wire [TKD_REC_W-1:0] rec_rdata;

  tkd_ram_1r1w #(
      .WIDTH(TKD_REC_W),
      .DEPTH(REC_DEPTH)
  ) u_record_ram (
      .clk  (clk),
      .we   (join_rec_we),
      .waddr(join_rec_waddr),
      .wdata(join_rec_wdata),
      .re   (join_rec_re || write_rec_re),
      .raddr(join_rec_re ? join_rec_raddr : write_rec_raddr),
      .rdata(rec_rdata)
  );

  tkd_dma_join #(
      .LANES(LANES)
  ) u_join (
      .clk             (clk),
      .rst_n           (rst_n),
      .join_req        (join_req),
      .join_pop        (join_pop),
      .join_fields     (join_fields),
      .join_token      (join_token),
      .join_first_drop (join_first_drop),
      .join_drops      (join_drops),
      .join_truncated  (join_truncated),
      .join_mark       (join_mark),
      .join_symbol     (join_symbol),
      .store_tail      (store_tail),
      .store_count     (store_count),
      .store_open      (store_open),
      .join_busy       (join_busy),
      .join_held       (join_held),
      .join_mismatch   (join_mismatch),
      .commit_valid    (commit_valid),
      .commit_merge    (commit_merge),
      .commit_mark     (commit_mark),
      .commit_truncated(commit_truncated),
      .commit_burst    (commit_burst),
      .commit_new_burst(commit_new_burst),
      .commit_epoch    (commit_epoch),
      .rec_we          (join_rec_we),
      .rec_waddr       (join_rec_waddr),
      .rec_wdata       (join_rec_wdata),
      .rec_re          (join_rec_re),
      .rec_raddr       (join_rec_raddr),
      .rec_rdata       (rec_rdata)
  );

  tkd_dma_write #(
      .LANES(LANES)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_req       (wr_req),
      .wr_kind      (wr_kind),
      .wr_addr      (wr_addr),
      .wr_beats     (wr_beats),
      .wr_fifo_ptr  (wr_fifo_ptr),
      .wr_rec_slot  (wr_rec_slot),
      .wr_rec_part  (wr_rec_part),
      .wr_word      (wr_word),
      .wr_weight    (reg_dma_ring_weight),
      .wr_grant     (wr_grant),
      .b_done       (b_valid_q),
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
      .fifo_rdata   (fifo_rdata),
      .rec_re       (write_rec_re),
      .rec_raddr    (write_rec_raddr),
      .rec_rdata    (rec_rdata),
      .rec_port_free(!join_rec_re),
      .free_valid   (free_valid),
      .rec_free     (rec_free),
      .issue_valid  (issue_valid),
      .issue_lane   (issue_lane),
      .issue_kind   (issue_kind),
      .outstanding  (outstanding)
  );

  tkd_dma_read #(
      .LANES(LANES)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_req    (fetch_req),
      .fetch_beats  (fetch_beats),
      .fetch_addr   (fetch_addr),
      .fetch_grant  (fetch_grant),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen)
  );

  wire dma_unused = ^{lane_free_ptr, join_mismatch, issue_valid, issue_lane, issue_kind, outstanding};

endmodule
