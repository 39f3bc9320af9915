module tkd_cap_lane_own_formal (
    clk,
    in_valid,
    in_data,
    cmd_valid,
    cmd_op,
    cmd_lane,
    cmd_epoch,
    cmd_tune_epoch,
    cmd_index,
    cmd_anchor,
    cmd_clen,
    cmd_kind,
    cmd_base,
    cmd_quota,
    wr_grant,
    rd_grant,
    ana_release,
    ret_valid,
    ret_n,
    ret_bnd,
    ret_blk,
    ret_blk_pos,
    pop,
    lane_busy
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  localparam int LANES = TKD_LANES;
  localparam int UNIT_LOG2 = TKD_RING_UNIT_LOG2;
  localparam int ADDR_W = TKD_CAP_BASE_W + UNIT_LOG2;
  localparam int LAG_W = TKD_CAP_QUOTA_W + UNIT_LOG2;
  localparam int BASE_W = TKD_CAP_BASE_W;
  localparam int QUOTA_W = TKD_CAP_QUOTA_W;

  input logic clk;
  input logic in_valid;
  input logic [TKD_LS_W-1:0] in_data;
  input logic cmd_valid;
  input logic [TKD_CAP_OP_W-1:0] cmd_op;
  input logic [TKD_LANE_W-1:0] cmd_lane;
  input logic [TKD_EPOCH_W-1:0] cmd_epoch;
  input logic [TKD_EPOCH_W-1:0] cmd_tune_epoch;
  input logic [TKD_SEQ_W-1:0] cmd_index;
  input logic [TKD_SEQ_W-1:0] cmd_anchor;
  input logic [TKD_CLEN_W-1:0] cmd_clen;
  input logic [TKD_CAP_KIND_W-1:0] cmd_kind;
  input logic [BASE_W-1:0] cmd_base;
  input logic [QUOTA_W-1:0] cmd_quota;
  input logic wr_grant;
  input logic rd_grant;
  input logic ana_release;
  input logic ret_valid;
  input logic [3:0] ret_n;
  input logic ret_bnd;
  input logic ret_blk;
  input logic [2:0] ret_blk_pos;
  input logic pop;
  input logic [LANES-1:0] lane_busy;

  logic started = 1'b0;
  logic rst_n;

  assign rst_n = started;

  always_ff @(posedge clk) started <= 1'b1;

  // lane 0 of tkd_cap with the ring table, the other lane only sends commands
  wire lane_cmd = cmd_valid && cmd_lane == 0;
  logic restart_ok;
  logic cmd_accept;
  logic wr_req;
  logic wr_overflow;
  logic [ADDR_W-1:0] wr_addr;
  logic [TKD_CAP_WORD_W-1:0] wr_data;
  logic rd_req;
  logic [ADDR_W-1:0] rd_addr;
  logic [3:0] rd_n;
  logic rd_bnd;
  logic rd_blk;
  logic [2:0] rd_blk_pos;
  logic [TKD_CPX_W-1:0] head_sample;
  logic [TKD_DS_FLAG_W-1:0] head_flags;
  logic [TKD_SEQ_W-1:0] out_seq;
  logic ready;
  logic [TKD_EPOCH_W-1:0] epoch;
  logic [TKD_SEQ_W-1:0] wr_seq;
  logic [TKD_CAP_BACKLOG_W-1:0] backlog;
  logic capture_done;
  logic overflow;
  logic drained;
  logic capture_valid;
  logic [ADDR_W-1:0] ring_first;
  logic [UNIT_LOG2+3:0] cap_last_word;
  logic ring_accept;
  logic [LANES*BASE_W-1:0] active_base;
  logic [LANES*QUOTA_W-1:0] active_quota;
  logic [LANES-1:0] ring_free;
  logic [LANES-1:0] restart_take;
  logic [LANES-1:0] reset_take;

  tkd_cap_lane #(
      .UNIT_LOG2     (UNIT_LOG2),
      .CAP_WORDS_LOG2(UNIT_LOG2 + 1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_data       (in_data),
      .cmd_valid     (lane_cmd),
      .cmd_op        (cmd_op),
      .cmd_epoch     (cmd_epoch),
      .cmd_tune_epoch(cmd_tune_epoch),
      .cmd_index     (cmd_index),
      .cmd_anchor    (cmd_anchor),
      .cmd_clen      (cmd_clen),
      .cmd_kind      (cmd_kind),
      .ring_base     (active_base[0+:BASE_W]),
      .ring_quota    (active_quota[0+:QUOTA_W]),
      .wr_grant      (wr_grant),
      .rd_grant      (rd_grant),
      .ana_release   (ana_release),
      .ret_valid     (ret_valid),
      .ret_epoch     (epoch),
      .ret_data      ('0),
      .ret_n         (ret_n),
      .ret_bnd       (ret_bnd),
      .ret_blk       (ret_blk),
      .ret_blk_pos   (ret_blk_pos),
      .pop           (pop),
      .restart_ok    (restart_ok),
      .cmd_accept    (cmd_accept),
      .wr_req        (wr_req),
      .wr_overflow   (wr_overflow),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .rd_req        (rd_req),
      .rd_addr       (rd_addr),
      .rd_n          (rd_n),
      .rd_bnd        (rd_bnd),
      .rd_blk        (rd_blk),
      .rd_blk_pos    (rd_blk_pos),
      .head_sample   (head_sample),
      .head_flags    (head_flags),
      .out_seq       (out_seq),
      .ready         (ready),
      .epoch         (epoch),
      .wr_seq        (wr_seq),
      .backlog       (backlog),
      .capture_done  (capture_done),
      .overflow      (overflow),
      .drained       (drained),
      .capture_valid (capture_valid),
      .ring_first    (ring_first),
      .cap_last_word (cap_last_word)
  );

  // lane 1 takes its commands whenever the rules below allow them
  always_comb begin
    restart_take = '0;
    reset_take = '0;
    restart_take[0] = lane_cmd && cmd_op == TKD_CAP_OP_RESTART && restart_ok;
    reset_take[0] = lane_cmd && cmd_op == TKD_CAP_OP_RESET;
    for (int l = 1; l < LANES; l++) begin
      restart_take[l] = cmd_valid && cmd_lane == l && cmd_op == TKD_CAP_OP_RESTART;
      reset_take[l] = cmd_valid && cmd_lane == l && cmd_op == TKD_CAP_OP_RESET;
    end
  end

  tkd_cap_ring #(
      .LANES (LANES),
      .LANE_W(TKD_LANE_W)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_op      (cmd_op),
      .cmd_lane    (cmd_lane),
      .cmd_base    (cmd_base),
      .cmd_quota   (cmd_quota),
      .restart_take(restart_take),
      .reset_take  (reset_take),
      .lane_busy   (lane_busy),
      .ring_accept (ring_accept),
      .active_base (active_base),
      .active_quota(active_quota),
      .ring_free   (ring_free)
  );

  // The arbiter of tkd_cap grants only a requesting lane. Returned reads, sample tags and data are
  // left free, since no address depends on them.
  wire [2:0] phase = dut.phase;
  wire [TKD_SEQ_W-1:0] anchor_lead = cmd_anchor - cmd_index;
  wire [TKD_SEQ_W-1:0] capture_length = TKD_SEQ_W'(TKD_CAPTURE_MIN) << cmd_clen;
  wire [QUOTA_W-1:0] restart_quota = u_ring.pend_valid[0] ? u_ring.pend_quota[0] : active_quota[0+:QUOTA_W];

  always_comb begin
    if (started) begin
      if (wr_grant) assume (wr_req);
      if (rd_grant) assume (rd_req);
      if (pop) assume (ready);
      if (lane_cmd) begin
        if (cmd_op == TKD_CAP_OP_RESTART) begin
          assume (restart_ok && (u_ring.act_valid[0] || u_ring.pend_valid[0]));
          assume (anchor_lead >= capture_length && anchor_lead < (1 << 24));
          assume (restart_quota >= (2 << cmd_clen) + TKD_RING_MIN_UNITS);
        end
        if (cmd_op == TKD_CAP_OP_DEMOD)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_SKIP || phase == TKD_CAP_PHASE_RUN) &&
                   dut.capture_valid && !dut.cap_held));
        if (cmd_op == TKD_CAP_OP_RESUME) assume (dut.paused || phase == TKD_CAP_PHASE_STOP);
        if (cmd_op == TKD_CAP_OP_END)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_CAPTURE || phase == TKD_CAP_PHASE_SKIP ||
                    phase == TKD_CAP_PHASE_RUN) && !dut.rd_en));
        if (cmd_op == TKD_CAP_OP_RESET) assume (cmd_epoch != epoch);
      end
    end
  end

  // ring of the lane in words
  wire [ADDR_W:0] ring_lo = (ADDR_W + 1)'(active_base[0+:BASE_W]) << UNIT_LOG2;
  wire [ADDR_W:0] ring_hi = ((ADDR_W + 1)'(active_base[0+:BASE_W]) + (ADDR_W + 1)'(active_quota[0+:QUOTA_W])) << UNIT_LOG2;

  // Induction invariants: a started capture keeps its write pointer in the ring, a lane between
  // RESTART and reset has a ring that meets the quota rule, and the reader stays in the ring from
  // the anchor on.
  wire in_ring_wr = (ADDR_W + 1)'(wr_addr) >= ring_lo && (ADDR_W + 1)'(wr_addr) < ring_hi;
  wire in_ring_rd = (ADDR_W + 1)'(rd_addr) >= ring_lo && (ADDR_W + 1)'(rd_addr) < ring_hi;

  always_comb begin
    if (started) begin
      assert (phase <= TKD_CAP_PHASE_RESET);
      for (int l = 0; l < LANES; l++) begin
        if (u_ring.act_valid[l])
          assert (int'(u_ring.act_base[l]) + int'(u_ring.act_quota[l]) <= TKD_CAP_UNITS &&
                  u_ring.act_quota[l] >= TKD_RING_MIN_UNITS);
        if (u_ring.pend_valid[l])
          assert (int'(u_ring.pend_base[l]) + int'(u_ring.pend_quota[l]) <= TKD_CAP_UNITS &&
                  u_ring.pend_quota[l] >= TKD_RING_MIN_UNITS);
      end
      if (phase == TKD_CAP_PHASE_IDLE || phase == TKD_CAP_PHASE_RESET)
        assert (!dut.rd_en && !dut.wbuf_valid && !dut.cap_started);
      if (dut.cap_started) assert (u_ring.act_valid[0] && in_ring_wr);
      if (dut.wbuf_valid) assert (dut.cap_started);
      if (phase != TKD_CAP_PHASE_IDLE && phase != TKD_CAP_PHASE_RESET) begin
        assert (u_ring.act_valid[0]);
        assert (cap_last_word == 1 || cap_last_word == 3 || cap_last_word == 7);
        assert ((ADDR_W + 1)'(active_quota[0+:QUOTA_W]) >= (ADDR_W + 1)'(cap_last_word) + 3);
      end
      if (phase == TKD_CAP_PHASE_RUN || (dut.rd_en && phase == TKD_CAP_PHASE_STOP)) assert (in_ring_rd);
      if (phase == TKD_CAP_PHASE_SKIP || phase == TKD_CAP_PHASE_RUN) assert (dut.cap_started);
      if (phase == TKD_CAP_PHASE_CAPTURE) assert (!dut.rd_en);
      if (phase == TKD_CAP_PHASE_CAPTURE || phase == TKD_CAP_PHASE_SKIP)
        assert (!dut.wbuf_valid || dut.wbuf_cap);
    end
  end

  // every sram access of the lane stays inside its own active ring
  always_comb begin
    if (started) begin
      if (wr_grant && !wr_overflow) assert (u_ring.act_valid[0] && in_ring_wr);
      if (rd_grant) assert (u_ring.act_valid[0] && in_ring_rd);
    end
  end

endmodule
