module tkd_cap (
    clk,
    rst_n,
    ddc_cap_valid,
    ddc_cap_data,
    cap_tim_ready,
    tim_cap_pop,
    tim_cap_lane,
    cap_tim_valid,
    cap_tim_lane,
    cap_tim_sample,
    cap_cyc_valid,
    cap_cyc_data,
    cap_cyc_first,
    cap_cyc_last,
    cap_cyc_lane,
    cap_cyc_epoch,
    sch_cap_ana_start,
    sch_cap_ana_lane,
    cyc_cap_next,
    sch_cap_ana_abort,
    cap_sch_ana_busy,
    sch_cap_cmd_valid,
    sch_cap_cmd_op,
    sch_cap_cmd_lane,
    sch_cap_cmd_epoch,
    sch_cap_cmd_tune_epoch,
    sch_cap_cmd_index,
    sch_cap_cmd_anchor,
    sch_cap_cmd_clen,
    sch_cap_cmd_kind,
    sch_cap_cmd_base,
    sch_cap_cmd_quota,
    cap_sch_cmd_done,
    cap_sch_cmd_accept,
    cap_sch_epoch,
    cap_sch_capture_done,
    cap_sch_boundary,
    cap_sch_overflow,
    cap_sch_wr_seq,
    cap_sch_drained,
    cap_sch_backlog,
    cap_reg_overflow,
    cap_reg_release
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  parameter LANES = TKD_LANES;
  parameter LANE_W = TKD_LANE_W;
  parameter UNIT_LOG2 = TKD_RING_UNIT_LOG2;
  parameter CAP_WORDS_LOG2 = UNIT_LOG2 + 1;
  localparam ADDR_W = TKD_CAP_BASE_W + UNIT_LOG2;
  localparam DEPTH = TKD_CAP_UNITS << UNIT_LOG2;
  localparam CAPW_W = CAP_WORDS_LOG2 + 2;
  localparam WORD_W = TKD_CAP_WORD_W;
  localparam SMP_W = TKD_CPX_W;
  localparam BASE_W = TKD_CAP_BASE_W;
  localparam QUOTA_W = TKD_CAP_QUOTA_W;
  localparam UNITS = TKD_CAP_UNITS;
  localparam FIFO_PTR_W = TKD_CAP_FIFO_LOG2;
  localparam BACKLOG_W = TKD_CAP_BACKLOG_W;
  localparam [31:0] LANE_LAST_INT = LANES - 1;
  localparam [LANE_W-1:0] LANE_LAST = LANE_LAST_INT[LANE_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [LANES-1:0] ddc_cap_valid;
  input wire [LANES*TKD_LS_W-1:0] ddc_cap_data;
  output wire [LANES-1:0] cap_tim_ready;
  input wire tim_cap_pop;
  input wire [LANE_W-1:0] tim_cap_lane;
  output reg cap_tim_valid;
  output reg [LANE_W-1:0] cap_tim_lane;
  output reg [TKD_DS_W-1:0] cap_tim_sample;
  output wire cap_cyc_valid;
  output wire [2*TKD_CPX_W-1:0] cap_cyc_data;
  output wire cap_cyc_first;
  output wire cap_cyc_last;
  output wire [LANE_W-1:0] cap_cyc_lane;
  output wire [TKD_EPOCH_W-1:0] cap_cyc_epoch;
  input wire sch_cap_ana_start;
  input wire [LANE_W-1:0] sch_cap_ana_lane;
  input wire cyc_cap_next;
  input wire sch_cap_ana_abort;
  output wire cap_sch_ana_busy;
  input wire sch_cap_cmd_valid;
  input wire [TKD_CAP_OP_W-1:0] sch_cap_cmd_op;
  input wire [LANE_W-1:0] sch_cap_cmd_lane;
  input wire [TKD_EPOCH_W-1:0] sch_cap_cmd_epoch;
  input wire [TKD_EPOCH_W-1:0] sch_cap_cmd_tune_epoch;
  input wire [TKD_SEQ_W-1:0] sch_cap_cmd_index;
  input wire [TKD_SEQ_W-1:0] sch_cap_cmd_anchor;
  input wire [TKD_CLEN_W-1:0] sch_cap_cmd_clen;
  input wire [TKD_CAP_KIND_W-1:0] sch_cap_cmd_kind;
  input wire [BASE_W-1:0] sch_cap_cmd_base;
  input wire [QUOTA_W-1:0] sch_cap_cmd_quota;
  output reg cap_sch_cmd_done;
  output reg cap_sch_cmd_accept;
  output wire [LANES*TKD_EPOCH_W-1:0] cap_sch_epoch;
  output wire [LANES-1:0] cap_sch_capture_done;
  output reg [LANES-1:0] cap_sch_boundary;
  output wire [LANES-1:0] cap_sch_overflow;
  output wire [LANES*TKD_SEQ_W-1:0] cap_sch_wr_seq;
  output wire [LANES-1:0] cap_sch_drained;
  output wire [LANES*BACKLOG_W-1:0] cap_sch_backlog;
  output wire [LANES-1:0] cap_reg_overflow;
  output wire [LANES-1:0] cap_reg_release;

  // lane interface vectors
  wire [LANES-1:0] lane_cmd_valid;
  wire [LANES-1:0] lane_restart_ok;
  wire [LANES-1:0] lane_accept;
  wire [LANES-1:0] lane_wr_req;
  wire [LANES-1:0] lane_wr_overflow;
  wire [ADDR_W-1:0] lane_wr_addr[0:LANES-1];
  wire [WORD_W-1:0] lane_wr_data[0:LANES-1];
  wire [LANES-1:0] lane_rd_req;
  wire [ADDR_W-1:0] lane_rd_addr[0:LANES-1];
  wire [3:0] lane_rd_n[0:LANES-1];
  wire [LANES-1:0] lane_rd_bnd;
  wire [LANES-1:0] lane_rd_blk;
  wire [2:0] lane_rd_blk_pos[0:LANES-1];
  wire [SMP_W-1:0] lane_head_sample[0:LANES-1];
  wire [TKD_DS_FLAG_W-1:0] lane_head_flags[0:LANES-1];
  wire [TKD_SEQ_W-1:0] lane_out_seq[0:LANES-1];
  wire [TKD_EPOCH_W-1:0] lane_epoch[0:LANES-1];
  wire [LANES-1:0] lane_capture_valid;
  wire [ADDR_W-1:0] lane_ring_first[0:LANES-1];
  wire [CAPW_W-1:0] lane_cap_last_word[0:LANES-1];
  wire [LANES-1:0] lane_wr_grant;
  wire [LANES-1:0] lane_rd_grant;
  wire [LANES-1:0] lane_ana_release;
  wire [LANES-1:0] lane_ret_valid;
  wire [LANES-1:0] lane_pop;
  wire [LANES-1:0] lane_restart_take;
  wire [LANES-1:0] lane_reset_take;
  wire [LANES-1:0] lane_busy;

  wire [LANES*BASE_W-1:0] ring_active_base;
  wire [LANES*QUOTA_W-1:0] ring_active_quota;
  wire ring_accept;

  wire ana_req;
  wire [ADDR_W-1:0] ana_addr;
  wire ana_release;
  wire ana_busy;
  wire [LANE_W-1:0] ana_lane;
  wire ana_kill;
  wire ana_start;

  // round robin pick, {found, lane}
  function [LANE_W:0] rr_pick;
    input [LANES-1:0] req;
    input [LANE_W-1:0] ptr;
    integer i;
    integer cand;
    begin
      rr_pick = {(LANE_W + 1) {1'b0}};
      for (i = LANES - 1; i >= 0; i = i - 1) begin
        cand = {{(32 - LANE_W) {1'b0}}, ptr} + i;
        if (cand >= LANES) begin
          cand = cand - LANES;
        end
        if (req[cand]) begin
          rr_pick = {1'b1, cand[LANE_W-1:0]};
        end
      end
    end
  endfunction

  function [LANE_W-1:0] lane_after;
    input [LANE_W-1:0] lane;
    begin
      lane_after = (lane == LANE_LAST) ? {LANE_W{1'b0}} : lane + 1'b1;
    end
  endfunction

  // sram arbitration: writes, demod reads, analysis reads
  reg [LANE_W-1:0] wr_ptr;
  reg [LANE_W-1:0] rd_ptr;
  wire [LANE_W:0] wr_pick = rr_pick(lane_wr_req, wr_ptr);
  wire [LANE_W:0] rd_pick = rr_pick(lane_rd_req, rd_ptr);
  wire wr_go = wr_pick[LANE_W];
  wire [LANE_W-1:0] wr_lane = wr_pick[LANE_W-1:0];
  wire wr_ovf = lane_wr_overflow[wr_lane];
  wire rd_go = !wr_go && rd_pick[LANE_W];
  wire [LANE_W-1:0] rd_lane = rd_pick[LANE_W-1:0];
  wire ana_stop = sch_cap_ana_abort || ana_kill || ana_start;
  wire ana_go = !wr_go && !rd_go && ana_req;

  wire ram_en = (wr_go && !wr_ovf) || rd_go || ana_go;
  wire ram_we = wr_go && !wr_ovf;
  wire [ADDR_W-1:0] ram_addr = wr_go ? lane_wr_addr[wr_lane] : rd_go ? lane_rd_addr[rd_lane] : ana_addr;
  wire [WORD_W-1:0] ram_wdata = lane_wr_data[wr_lane];
  wire [WORD_W-1:0] ram_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= {LANE_W{1'b0}};
      rd_ptr <= {LANE_W{1'b0}};
    end else begin
      if (wr_go) begin
        wr_ptr <= lane_after(wr_lane);
      end
      if (rd_go) begin
        rd_ptr <= lane_after(rd_lane);
      end
    end
  end

  tkd_ram_sp #(
      .WIDTH(WORD_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // read pipeline, data returns in s2
  reg read_valid_s1;
  reg read_ana_s1;
  reg [LANE_W-1:0] read_lane_s1;
  reg [TKD_EPOCH_W-1:0] read_epoch_s1;
  reg [3:0] read_n_s1;
  reg read_bnd_s1;
  reg read_blk_s1;
  reg [2:0] read_blk_pos_s1;
  reg read_valid_s2;
  reg read_ana_s2;
  reg [LANE_W-1:0] read_lane_s2;
  reg [TKD_EPOCH_W-1:0] read_epoch_s2;
  reg [3:0] read_n_s2;
  reg read_bnd_s2;
  reg read_blk_s2;
  reg [2:0] read_blk_pos_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_ana_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
      read_ana_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= rd_go || (ana_go && !ana_stop);
      read_ana_s1 <= ana_go;
      read_valid_s2 <= read_valid_s1 && !(read_ana_s1 && ana_stop);
      read_ana_s2 <= read_ana_s1;
    end
  end

  always @(posedge clk) begin
    read_lane_s1 <= rd_go ? rd_lane : ana_lane;
    read_epoch_s1 <= lane_epoch[rd_lane];
    read_n_s1 <= lane_rd_n[rd_lane];
    read_bnd_s1 <= lane_rd_bnd[rd_lane];
    read_blk_s1 <= lane_rd_blk[rd_lane];
    read_blk_pos_s1 <= lane_rd_blk_pos[rd_lane];
    read_lane_s2 <= read_lane_s1;
    read_epoch_s2 <= read_epoch_s1;
    read_n_s2 <= read_n_s1;
    read_bnd_s2 <= read_bnd_s1;
    read_blk_s2 <= read_blk_s1;
    read_blk_pos_s2 <= read_blk_pos_s1;
  end

  // The word goes to its lane unrotated, because a read of the lane's epoch starts at the word
  // offset that equals the lane's FIFO write slot modulo 8. Stale reads are dropped by the lane.
  wire demod_ret_s2 = read_valid_s2 && !read_ana_s2;

  // pops, sample out one cycle later
  wire pop_ok = tim_cap_pop && cap_tim_ready[tim_cap_lane];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_tim_valid <= 1'b0;
      cap_tim_lane <= {LANE_W{1'b0}};
      cap_sch_boundary <= {LANES{1'b0}};
    end else begin
      cap_tim_valid <= pop_ok;
      cap_tim_lane <= tim_cap_lane;
      cap_sch_boundary <= lane_pop & {LANES{lane_head_flags[tim_cap_lane][TKD_DS_FLAG_BOUNDARY]}};
    end
  end

  always @(posedge clk) begin
    if (pop_ok) begin
      cap_tim_sample <= {
        lane_head_flags[tim_cap_lane],
        lane_epoch[tim_cap_lane],
        lane_out_seq[tim_cap_lane],
        lane_head_sample[tim_cap_lane]
      };
    end
  end

  // command answers
  wire cmd_answer = sch_cap_cmd_valid &&
      (sch_cap_cmd_op == TKD_CAP_OP_BND || sch_cap_cmd_op == TKD_CAP_OP_BLOCK ||
       sch_cap_cmd_op == TKD_CAP_OP_RING);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_sch_cmd_done <= 1'b0;
      cap_sch_cmd_accept <= 1'b0;
    end else begin
      cap_sch_cmd_done <= cmd_answer;
      cap_sch_cmd_accept <= cmd_answer &&
          (sch_cap_cmd_op == TKD_CAP_OP_RING ? ring_accept : lane_accept[sch_cap_cmd_lane]);
    end
  end

  // lanes
  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      assign lane_cmd_valid[l] = sch_cap_cmd_valid && sch_cap_cmd_lane == l;
      assign lane_wr_grant[l] = wr_go && wr_lane == l;
      assign lane_rd_grant[l] = rd_go && rd_lane == l;
      assign lane_ana_release[l] = ana_release && ana_lane == l;
      assign lane_ret_valid[l] = demod_ret_s2 && read_lane_s2 == l;
      assign lane_pop[l] = pop_ok && tim_cap_lane == l;
      assign lane_restart_take[l] = lane_cmd_valid[l] && sch_cap_cmd_op == TKD_CAP_OP_RESTART &&
          lane_restart_ok[l];
      assign lane_reset_take[l] = lane_cmd_valid[l] && sch_cap_cmd_op == TKD_CAP_OP_RESET;
      assign lane_busy[l] = (read_valid_s1 && read_lane_s1 == l) ||
          (read_valid_s2 && read_lane_s2 == l) || lane_rd_grant[l] || (ana_busy && ana_lane == l);

      tkd_cap_lane #(
          .UNIT_LOG2(UNIT_LOG2),
          .CAP_WORDS_LOG2(CAP_WORDS_LOG2)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .in_valid      (ddc_cap_valid[l]),
          .in_data       (ddc_cap_data[l*TKD_LS_W+:TKD_LS_W]),
          .cmd_valid     (lane_cmd_valid[l]),
          .cmd_op        (sch_cap_cmd_op),
          .cmd_epoch     (sch_cap_cmd_epoch),
          .cmd_tune_epoch(sch_cap_cmd_tune_epoch),
          .cmd_index     (sch_cap_cmd_index),
          .cmd_anchor    (sch_cap_cmd_anchor),
          .cmd_clen      (sch_cap_cmd_clen),
          .cmd_kind      (sch_cap_cmd_kind),
          .ring_base     (ring_active_base[l*BASE_W+:BASE_W]),
          .ring_quota    (ring_active_quota[l*QUOTA_W+:QUOTA_W]),
          .wr_grant      (lane_wr_grant[l]),
          .rd_grant      (lane_rd_grant[l]),
          .ana_release   (lane_ana_release[l]),
          .ret_valid     (lane_ret_valid[l]),
          .ret_epoch     (read_epoch_s2),
          .ret_data      (ram_rdata),
          .ret_n         (read_n_s2),
          .ret_bnd       (read_bnd_s2),
          .ret_blk       (read_blk_s2),
          .ret_blk_pos   (read_blk_pos_s2),
          .pop           (lane_pop[l]),
          .restart_ok    (lane_restart_ok[l]),
          .cmd_accept    (lane_accept[l]),
          .wr_req        (lane_wr_req[l]),
          .wr_overflow   (lane_wr_overflow[l]),
          .wr_addr       (lane_wr_addr[l]),
          .wr_data       (lane_wr_data[l]),
          .rd_req        (lane_rd_req[l]),
          .rd_addr       (lane_rd_addr[l]),
          .rd_n          (lane_rd_n[l]),
          .rd_bnd        (lane_rd_bnd[l]),
          .rd_blk        (lane_rd_blk[l]),
          .rd_blk_pos    (lane_rd_blk_pos[l]),
          .head_sample   (lane_head_sample[l]),
          .head_flags    (lane_head_flags[l]),
          .out_seq       (lane_out_seq[l]),
          .ready         (cap_tim_ready[l]),
          .epoch         (lane_epoch[l]),
          .wr_seq        (cap_sch_wr_seq[l*TKD_SEQ_W+:TKD_SEQ_W]),
          .backlog       (cap_sch_backlog[l*BACKLOG_W+:BACKLOG_W]),
          .capture_done  (cap_sch_capture_done[l]),
          .overflow      (cap_sch_overflow[l]),
          .drained       (cap_sch_drained[l]),
          .capture_valid (lane_capture_valid[l]),
          .ring_first    (lane_ring_first[l]),
          .cap_last_word (lane_cap_last_word[l])
      );

      assign cap_sch_epoch[l*TKD_EPOCH_W+:TKD_EPOCH_W] = lane_epoch[l];
    end
  endgenerate

  assign cap_reg_overflow = cap_sch_overflow;

  // ring table
  tkd_cap_ring #(
      .LANES (LANES),
      .LANE_W(LANE_W)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (sch_cap_cmd_valid),
      .cmd_op      (sch_cap_cmd_op),
      .cmd_lane    (sch_cap_cmd_lane),
      .cmd_base    (sch_cap_cmd_base),
      .cmd_quota   (sch_cap_cmd_quota),
      .restart_take(lane_restart_take),
      .reset_take  (lane_reset_take),
      .lane_busy   (lane_busy),
      .ring_accept (ring_accept),
      .active_base (ring_active_base),
      .active_quota(ring_active_quota),
      .ring_free   (cap_reg_release)
  );

  // analysis port
  assign ana_kill = lane_restart_take[ana_lane] || lane_reset_take[ana_lane];
  assign ana_start = sch_cap_ana_start && lane_capture_valid[sch_cap_ana_lane];

  tkd_cap_ana #(
      .LANE_W(LANE_W),
      .ADDR_W(ADDR_W),
      .CAPW_W(CAPW_W)
  ) u_ana (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (ana_start),
      .start_lane     (sch_cap_ana_lane),
      .start_epoch    (lane_epoch[sch_cap_ana_lane]),
      .start_first    (lane_ring_first[sch_cap_ana_lane]),
      .start_last_word(lane_cap_last_word[sch_cap_ana_lane]),
      .next           (cyc_cap_next),
      .abort          (sch_cap_ana_abort),
      .kill           (ana_kill),
      .grant          (ana_go),
      .ret_valid      (read_valid_s2 && read_ana_s2),
      .ret_data       (ram_rdata),
      .req            (ana_req),
      .addr           (ana_addr),
      .cap_release    (ana_release),
      .busy           (ana_busy),
      .lane           (ana_lane),
      .out_valid      (cap_cyc_valid),
      .out_data       (cap_cyc_data),
      .out_first      (cap_cyc_first),
      .out_last       (cap_cyc_last),
      .out_epoch      (cap_cyc_epoch)
  );

  assign cap_cyc_lane = ana_lane;
  assign cap_sch_ana_busy = ana_busy;

endmodule
