module tkd_lane_flow_chk (
    input logic           clk,
    input logic           rst_n,
    input logic [    7:0] ddc_cap_valid,
    input logic [  543:0] ddc_cap_data,
    input logic [    7:0] sch_ddc_commit,
    input logic           sch_cap_cmd_valid,
    input logic [    2:0] sch_cap_cmd_op,
    input logic [    2:0] sch_cap_cmd_lane,
    input logic [    3:0] sch_cap_cmd_epoch,
    input logic [    3:0] sch_cap_cmd_tune_epoch,
    input logic [   31:0] sch_cap_cmd_anchor,
    input logic           cap_tim_valid,
    input logic [    2:0] cap_tim_lane,
    input logic [   69:0] cap_tim_sample,
    input logic [    7:0] cap_tim_ready,
    input logic           tim_cap_pop,
    input logic [    2:0] tim_cap_lane,
    input logic [    7:0] sch_tim_replay,
    input logic           sch_tim_cal_we,
    input logic [    5:0] sch_tim_cal_slot,
    input logic           sch_tim_cal_valid,
    input logic [    2:0] sch_tim_cal_lane,
    input logic           tim_car_valid,
    input logic [   78:0] tim_car_token
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam int SB_DEPTH = 32768;

  // lane sample tags as tkd_ddc writes them
  logic [ 7:0] ddc_seen;
  logic [ 7:0] ddc_fresh;
  logic [31:0] ddc_next_seq  [8];
  logic [ 3:0] ddc_last_epoch[8];

  // every sample tkd_ddc produced, by lane and sequence number modulo the largest ring
  logic [31:0] sb_data [8][SB_DEPTH];
  logic [31:0] sb_seq  [8][SB_DEPTH];
  logic [ 3:0] sb_epoch[8][SB_DEPTH];

  // per lane and demodulator epoch: anchor and tuning epoch of the RESTART that opened it
  logic [15:0] opened      [8];
  logic [31:0] open_anchor [8][16];
  logic [ 3:0] open_tune   [8][16];

  // next sample due at tkd_tim, by lane and epoch
  logic [15:0] started     [8];
  logic [31:0] out_next_seq[8][16];

  // symbol tokens of tkd_tim, by lane and epoch
  logic [15:0] token_seen [8];
  logic [31:0] token_last [8][16];

  wire [ 2:0] token_lane = tim_car_token[70:68];
  wire [ 3:0] token_epoch = tim_car_token[67:64];
  wire [31:0] token_seq = tim_car_token[63:32];
  wire        token_later = !token_seen[token_lane][token_epoch]
      || $signed(token_seq - token_last[token_lane][token_epoch]) > 0;
  wire        token_delivered = started[token_lane][token_epoch]
      && $signed(out_next_seq[token_lane][token_epoch] - token_seq) > 0;

  // calendar as tkd_sch writes it, slot s in force while the slot counter is s
  logic [63:0] cal_valid;
  logic [ 2:0] cal_lane [64];
  logic [ 5:0] slot;

  // ring to tkd_tim
  wire [ 3:0] out_sample_epoch = cap_tim_sample[67:64];
  wire [31:0] out_sample_seq = cap_tim_sample[63:32];
  wire [14:0] out_index = out_sample_seq[14:0];
  wire        out_opened = opened[cap_tim_lane][out_sample_epoch];
  wire        out_first = !started[cap_tim_lane][out_sample_epoch];
  wire [31:0] out_want_seq = out_first ? open_anchor[cap_tim_lane][out_sample_epoch]
                                       : out_next_seq[cap_tim_lane][out_sample_epoch];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_seen <= '0;
      ddc_fresh <= '0;
      opened <= '{default: '0};
      started <= '{default: '0};
      token_seen <= '{default: '0};
      cal_valid <= '0;
      slot <= '0;
    end else begin
      slot <= slot + 6'd1;
      for (int lane = 0; lane < 8; lane++) begin
        if (sch_ddc_commit[lane]) ddc_fresh[lane] <= 1'b1;
        if (ddc_cap_valid[lane]) begin
          if (ddc_cap_data[lane*68+32+:32] == 32'd0) ddc_fresh[lane] <= 1'b0;
          ddc_seen[lane] <= 1'b1;
          ddc_last_epoch[lane] <= ddc_cap_data[lane*68+64+:4];
          ddc_next_seq[lane] <= ddc_cap_data[lane*68+32+:32] + 32'd1;
          sb_data[lane][ddc_cap_data[lane*68+32+:15]] <= ddc_cap_data[lane*68+:32];
          sb_seq[lane][ddc_cap_data[lane*68+32+:15]] <= ddc_cap_data[lane*68+32+:32];
          sb_epoch[lane][ddc_cap_data[lane*68+32+:15]] <= ddc_cap_data[lane*68+64+:4];
        end
      end

      if (sch_cap_cmd_valid && sch_cap_cmd_op == OP_RESTART) begin
        opened[sch_cap_cmd_lane][sch_cap_cmd_epoch] <= 1'b1;
        started[sch_cap_cmd_lane][sch_cap_cmd_epoch] <= 1'b0;
        open_anchor[sch_cap_cmd_lane][sch_cap_cmd_epoch] <= sch_cap_cmd_anchor;
        open_tune[sch_cap_cmd_lane][sch_cap_cmd_epoch] <= sch_cap_cmd_tune_epoch;
      end

      if (cap_tim_valid) begin
        started[cap_tim_lane][out_sample_epoch] <= 1'b1;
        out_next_seq[cap_tim_lane][out_sample_epoch] <= out_sample_seq + 32'd1;
      end

      if (sch_cap_cmd_valid && sch_cap_cmd_op == OP_RESTART) begin
        token_seen[sch_cap_cmd_lane][sch_cap_cmd_epoch] <= 1'b0;
      end
      if (tim_car_valid) begin
        token_seen[token_lane][token_epoch] <= 1'b1;
        token_last[token_lane][token_epoch] <= token_seq;
      end

      if (sch_tim_cal_we) begin
        cal_valid[sch_tim_cal_slot] <= sch_tim_cal_valid;
        cal_lane[sch_tim_cal_slot] <= sch_tim_cal_lane;
      end
    end
  end

  // adc to ring. A tuning restarts the sequence at zero, also when the epoch number has come round.
  logic [7:0] ddc_order_ok;
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      ddc_order_ok[lane] = !ddc_cap_valid[lane] || !ddc_seen[lane]
          || (ddc_cap_data[lane*68+64+:4] == ddc_last_epoch[lane]
              && ddc_cap_data[lane*68+32+:32] == ddc_next_seq[lane])
          || ((ddc_cap_data[lane*68+64+:4] != ddc_last_epoch[lane] || ddc_fresh[lane])
              && ddc_cap_data[lane*68+32+:32] == 32'd0);
    end
  end

  a_ddc_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) &ddc_order_ok)
  else begin
    $error("tkd_lane_flow: tkd_ddc lane samples out of sequence (lanes 0x%02x)", ~ddc_order_ok);
    tkd_invariant_stop();
  end

  a_demod_epoch_opened :
  assert property (@(posedge clk) disable iff (!rst_n) cap_tim_valid |-> out_opened)
  else begin
    $error("tkd_lane_flow: lane %0d sample %0d of epoch %0d, which no RESTART opened", cap_tim_lane,
              out_sample_seq, out_sample_epoch);
    tkd_invariant_stop();
  end

  a_demod_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) cap_tim_valid && out_opened |-> out_sample_seq == out_want_seq)
  else begin
    $error("tkd_lane_flow: lane %0d epoch %0d delivers sample %0d, expected %0d (%s)", cap_tim_lane,
              out_sample_epoch, out_sample_seq, out_want_seq, out_first ? "anchor" : "next");
    tkd_invariant_stop();
  end

  // the assertion reads a registered result, because Verilator keeps a sampled copy of every array an
  // assertion names and would copy the whole scoreboard each cycle
  logic        sample_due;
  logic        sample_match;
  logic [ 2:0] sample_lane;
  logic [31:0] sample_seq;
  logic [31:0] sample_seen;
  logic [31:0] sample_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_due <= 1'b0;
    end else begin
      sample_due <= cap_tim_valid && out_opened;
      sample_match <= sb_seq[cap_tim_lane][out_index] == out_sample_seq
          && sb_data[cap_tim_lane][out_index] == cap_tim_sample[31:0]
          && sb_epoch[cap_tim_lane][out_index] == open_tune[cap_tim_lane][out_sample_epoch];
      sample_lane <= cap_tim_lane;
      sample_seq <= out_sample_seq;
      sample_seen <= cap_tim_sample[31:0];
      sample_written <= sb_data[cap_tim_lane][out_index];
    end
  end

  a_demod_sample :
  assert property (@(posedge clk) disable iff (!rst_n) sample_due |-> sample_match)
  else begin
    $error("tkd_lane_flow: lane %0d sample %0d reached tkd_tim as 0x%08x, tkd_ddc wrote 0x%08x for it", sample_lane,
           sample_seq, sample_seen, sample_written);
    tkd_invariant_stop();
  end

  // A token carries the tags of the lane sample it came from, so it belongs to an opened epoch, follows
  // the earlier tokens of its lane and epoch and names a sample that tkd_cap has already delivered.
  a_token_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_car_valid |-> opened[token_lane][token_epoch] && token_delivered)
  else begin
    $error("tkd_lane_flow: token of lane %0d epoch %0d names sample %0d, which tkd_cap did not deliver", token_lane,
           token_epoch, token_seq);
    tkd_invariant_stop();
  end

  a_token_order :
  assert property (@(posedge clk) disable iff (!rst_n) tim_car_valid |-> token_later)
  else begin
    $error("tkd_lane_flow: token of lane %0d epoch %0d for sample %0d after one for sample %0d", token_lane,
           token_epoch, token_seq, token_last[token_lane][token_epoch]);
    tkd_invariant_stop();
  end

  // slots as tkd_sch wrote them. tkd_tim_chk checks the same rule against the calendar that tkd_tim received.
  wire       slot_held = cal_valid[slot];
  wire [2:0] slot_owner = cal_lane[slot];
  wire       owner_ready = slot_held && cap_tim_ready[slot_owner];

  a_slot_owner :
  assert property (@(posedge clk) disable iff (!rst_n) owner_ready |-> tim_cap_pop && tim_cap_lane == slot_owner)
  else begin
    $error("tkd_lane_flow: slot %0d of lane %0d taken by %s while its owner is ready", slot, slot_owner,
              tim_cap_pop ? "another lane" : "no lane");
    tkd_invariant_stop();
  end

  a_slot_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      tim_cap_pop && !(slot_held && tim_cap_lane == slot_owner) |-> sch_tim_replay[tim_cap_lane])
  else begin
    $error("tkd_lane_flow: lane %0d read in slot %0d of %s without being in replay", tim_cap_lane, slot,
              slot_held ? "another lane" : "no lane");
    tkd_invariant_stop();
  end

endmodule

module tkd_lane_wait_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 23:0] reg_sch_cfg_cyc_quantum,
    input logic [ 15:0] reg_sch_cfg_cum_quantum,
    input logic [ 23:0] reg_sch_cfg_cyc_budget,
    input logic [ 11:0] reg_sch_cfg_cum_budget,
    input logic [ 15:0] reg_sch_cfg_anchor_spacing,
    input logic [ 11:0] reg_sch_cfg_handover,
    input logic [  7:0] reg_sch_lane_reset,
    input logic [  7:0] sch_ddc_commit,
    input logic [  7:0] cap_sch_overflow,
    input logic [  7:0] dma_sch_error,
    input logic         sch_cap_cmd_valid,
    input logic [  2:0] sch_cap_cmd_op,
    input logic [  2:0] sch_cap_cmd_lane,
    input logic [  7:0] cap_sch_capture_done,
    input logic [ 31:0] cap_sch_epoch,
    input logic [ 31:0] sch_tim_epoch,
    input logic         sch_cyc_job_valid,
    input logic         cyc_sch_job_ready,
    input logic [ 24:0] sch_cyc_job,
    input logic [  7:0] cum_sch_block_done,
    input logic         sch_cum_job_valid,
    input logic         cum_sch_job_ready,
    input logic [  7:0] sch_cum_job,
    input logic [127:0] cap_sch_backlog,
    input logic [  7:0] sch_tim_replay
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam logic [2:0] OP_END = 3'd5;
  localparam logic [2:0] OP_RESET = 3'd6;
  localparam int CUM_GUARD = 512;
  localparam int CYC_COST = 12400;
  localparam int CUM_COST = 480;

  // cyclic budget and spacing as latched at the capture start
  logic [23:0] cyc_budget[8];
  logic [15:0] spacing   [8];

  logic [ 7:0] cyc_waiting;
  logic [31:0] cyc_wait  [8];
  logic [ 7:0] cum_waiting;
  logic [31:0] cum_wait  [8];
  logic [31:0] epoch_q;
  logic [ 7:0] draining;

  wire cyc_take = sch_cyc_job_valid && cyc_sch_job_ready;
  wire cum_take = sch_cum_job_valid && cum_sch_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc_waiting <= '0;
      cum_waiting <= '0;
      epoch_q <= '0;
      draining <= '0;
      cyc_budget <= '{default: '0};
      spacing <= '{default: '0};
    end else begin
      epoch_q <= sch_tim_epoch;
      if (sch_cap_cmd_valid && sch_cap_cmd_op == OP_RESTART) begin
        cyc_budget[sch_cap_cmd_lane] <= reg_sch_cfg_cyc_budget;
        spacing[sch_cap_cmd_lane] <= reg_sch_cfg_anchor_spacing;
      end
      for (int lane = 0; lane < 8; lane++) begin
        cyc_wait[lane] <= cyc_wait[lane] + 32'd1;
        cum_wait[lane] <= cum_wait[lane] + 32'd1;

        // a reset, a retune, a restart or the end of the attempt takes the queued item away
        if (reg_sch_lane_reset[lane] || sch_ddc_commit[lane] || cap_sch_overflow[lane] || dma_sch_error[lane]
            || sch_tim_epoch[lane*4+:4] != epoch_q[lane*4+:4]
            || (sch_cap_cmd_valid && sch_cap_cmd_lane == 3'(lane)
                && (sch_cap_cmd_op == OP_RESTART || sch_cap_cmd_op == OP_END || sch_cap_cmd_op == OP_RESET))) begin
          cyc_waiting[lane] <= 1'b0;
          cum_waiting[lane] <= 1'b0;
        end
        if (cyc_take && sch_cyc_job[2:0] == 3'(lane)) cyc_waiting[lane] <= 1'b0;
        if (cum_take && sch_cum_job[2:0] == 3'(lane)) cum_waiting[lane] <= 1'b0;

        if (cap_sch_capture_done[lane] && cap_sch_epoch[lane*4+:4] == sch_tim_epoch[lane*4+:4]) begin
          cyc_waiting[lane] <= 1'b1;
          cyc_wait[lane] <= 32'd0;
        end
        // the bound holds only while the base quantum covers an item, and counts from the last cycle it did not
        if (int'(reg_sch_cfg_cyc_quantum) < CYC_COST) cyc_wait[lane] <= 32'd0;
        // a block that closes while the lane drains after an overflow or an AXI error queues nothing
        if (cap_sch_overflow[lane] || dma_sch_error[lane]) draining[lane] <= 1'b1;
        if (reg_sch_lane_reset[lane] || sch_tim_epoch[lane*4+:4] != epoch_q[lane*4+:4]) draining[lane] <= 1'b0;
        if (cum_sch_block_done[lane] && !draining[lane]) begin
          cum_waiting[lane] <= 1'b1;
          cum_wait[lane] <= 32'd0;
        end
        if (int'(reg_sch_cfg_cum_quantum) < CUM_COST) cum_wait[lane] <= 32'd0;
      end
    end
  end

  // the spacing covers the arbitration cycles between the seven jobs
  logic [7:0] cyc_in_bound;
  logic [7:0] cum_in_bound;
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      cyc_in_bound[lane] = !cyc_waiting[lane]
          || 64'(cyc_wait[lane]) <= 64'(7) * 64'(cyc_budget[lane]) + 64'(spacing[lane]);
      cum_in_bound[lane] = !cum_waiting[lane]
          || 64'(cum_wait[lane]) <= 64'(7) * 64'(reg_sch_cfg_cum_budget) + 64'(CUM_GUARD);
    end
  end

  a_cyc_wait :
  assert property (@(posedge clk) disable iff (!rst_n) &cyc_in_bound)
  else begin
    $error("tkd_lane_wait: cyclic item of lanes 0x%02x queued beyond seven job budgets", ~cyc_in_bound);
    tkd_invariant_stop();
  end

  a_cum_wait :
  assert property (@(posedge clk) disable iff (!rst_n) &cum_in_bound)
  else begin
    $error("tkd_lane_wait: cumulant item of lanes 0x%02x queued beyond seven job budgets", ~cum_in_bound);
    tkd_invariant_stop();
  end

  // replay episodes, timed from the largest backlog. k counts every lane in replay since that peak,
  // and the threshold is the lowest one written since, because software may lower it mid-episode.
  logic [ 7:0] replay_q;
  logic [15:0] peak      [8];
  logic [31:0] since_peak[8];
  logic [ 7:0] sharing   [8];
  logic [11:0] threshold [8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= '0;
    end else begin
      replay_q <= sch_tim_replay;
      for (int lane = 0; lane < 8; lane++) begin
        if (sch_tim_replay[lane] && (!replay_q[lane] || cap_sch_backlog[lane*16+:16] > peak[lane])) begin
          peak[lane] <= cap_sch_backlog[lane*16+:16];
          since_peak[lane] <= 32'd0;
          sharing[lane] <= sch_tim_replay;
          threshold[lane] <= reg_sch_cfg_handover;
        end else begin
          since_peak[lane] <= since_peak[lane] + 32'd1;
          sharing[lane] <= sharing[lane] | sch_tim_replay;
          if (reg_sch_cfg_handover < threshold[lane]) threshold[lane] <= reg_sch_cfg_handover;
        end
      end
    end
  end

  function automatic logic [63:0] handover_bound(input logic [15:0] backlog, input logic [11:0] limit,
                                                 input logic [7:0] lanes);
    logic [63:0] excess;
    excess = backlog > 16'(limit) ? 64'(backlog - 16'(limit)) : 64'd0;
    return 64'd64 * ((64'($countones(lanes)) * excess + 64'd7) / 64'd8) + 64'd128;
  endfunction

  logic [7:0] replay_in_bound;
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      replay_in_bound[lane] = !sch_tim_replay[lane] || !replay_q[lane]
          || 64'(since_peak[lane]) < handover_bound(peak[lane], threshold[lane], sharing[lane]);
    end
  end

  a_replay_handover :
  assert property (@(posedge clk) disable iff (!rst_n) &replay_in_bound)
  else begin
    $error("tkd_lane_wait: replay of lanes 0x%02x not handed over within 64 ceil(k (B - THRESHOLD) / 8) + 128 cycles",
              ~replay_in_bound);
    tkd_invariant_stop();
  end

endmodule

module tkd_lane_ring_chk #(
    parameter int ADDR_W = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              sch_cap_cmd_valid,
    input logic [       2:0] sch_cap_cmd_op,
    input logic [       2:0] sch_cap_cmd_lane,
    input logic [       4:0] sch_cap_cmd_base,
    input logic [       5:0] sch_cap_cmd_quota,
    input logic              cap_sch_cmd_done,
    input logic              cap_sch_cmd_accept,
    input logic [       7:0] wr_grant,
    input logic [       7:0] wr_overflow,
    input logic [ADDR_W-1:0] wr_addr    [8],
    input logic [       7:0] rd_grant,
    input logic [ADDR_W-1:0] rd_addr    [8],
    input logic              ana_go,
    input logic [       2:0] ana_lane,
    input logic [ADDR_W-1:0] ana_addr
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam logic [2:0] OP_RESTART = 3'd0;
  localparam logic [2:0] OP_RING = 3'd7;
  localparam int UNIT_WORDS = 1 << (ADDR_W - 5);

  // rings that tkd_cap accepted, from the answer of the next cycle
  logic       ring_due;
  logic [2:0] ring_lane;
  logic [4:0] ring_base;
  logic [5:0] ring_quota;
  logic [7:0] has_ring;
  int unsigned ring_lo[8];
  int unsigned ring_hi[8];

  // ring in force at the last RESTART of each lane, which holds the capture that the analysis port reads
  logic [7:0] capture_ring;
  int unsigned capture_lo[8];
  int unsigned capture_hi[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_due <= 1'b0;
      has_ring <= '0;
      capture_ring <= '0;
    end else begin
      ring_due <= sch_cap_cmd_valid && sch_cap_cmd_op == OP_RING;
      ring_lane <= sch_cap_cmd_lane;
      ring_base <= sch_cap_cmd_base;
      ring_quota <= sch_cap_cmd_quota;
      if (ring_due && cap_sch_cmd_done && cap_sch_cmd_accept) begin
        has_ring[ring_lane] <= 1'b1;
        ring_lo[ring_lane] <= int'(ring_base) * UNIT_WORDS;
        ring_hi[ring_lane] <= (int'(ring_base) + int'(ring_quota)) * UNIT_WORDS;
      end
      if (sch_cap_cmd_valid && sch_cap_cmd_op == OP_RESTART) begin
        capture_ring[sch_cap_cmd_lane] <= has_ring[sch_cap_cmd_lane];
        capture_lo[sch_cap_cmd_lane] <= ring_lo[sch_cap_cmd_lane];
        capture_hi[sch_cap_cmd_lane] <= ring_hi[sch_cap_cmd_lane];
      end
    end
  end

  logic [7:0] access_ok;
  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      access_ok[lane] = 1'b1;
      if (wr_grant[lane] && !wr_overflow[lane]) begin
        access_ok[lane] = has_ring[lane] && int'(wr_addr[lane]) >= ring_lo[lane] && int'(wr_addr[lane]) < ring_hi[lane];
      end
      if (rd_grant[lane]) begin
        access_ok[lane] &= has_ring[lane] && int'(rd_addr[lane]) >= ring_lo[lane] && int'(rd_addr[lane]) < ring_hi[lane];
      end
    end
  end

  a_ring_owner :
  assert property (@(posedge clk) disable iff (!rst_n) &access_ok)
  else begin
    $error("tkd_lane_ring: lanes 0x%02x reached the sram outside the ring tkd_cap accepted for them", ~access_ok);
    tkd_invariant_stop();
  end

  wire ana_in_ring = capture_ring[ana_lane] && int'(ana_addr) >= capture_lo[ana_lane]
      && int'(ana_addr) < capture_hi[ana_lane];

  a_ana_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) ana_go |-> ana_in_ring)
  else begin
    $error("tkd_lane_ring: analysis read of lane %0d at word %0d outside the ring of its capture", ana_lane, ana_addr);
    tkd_invariant_stop();
  end

endmodule

bind tkd_top tkd_lane_flow_chk u_tkd_lane_flow_chk (
    .clk                   (clk),
    .rst_n                 (rst_n_sync),
    .ddc_cap_valid         (ddc_cap_valid),
    .ddc_cap_data          (ddc_cap_data),
    .sch_ddc_commit        (sch_ddc_commit),
    .sch_cap_cmd_valid     (sch_cap_cmd_valid),
    .sch_cap_cmd_op        (sch_cap_cmd_op),
    .sch_cap_cmd_lane      (sch_cap_cmd_lane),
    .sch_cap_cmd_epoch     (sch_cap_cmd_epoch),
    .sch_cap_cmd_tune_epoch(sch_cap_cmd_tune_epoch),
    .sch_cap_cmd_anchor    (sch_cap_cmd_anchor),
    .cap_tim_valid         (cap_tim_valid),
    .cap_tim_lane          (cap_tim_lane),
    .cap_tim_sample        (cap_tim_sample),
    .cap_tim_ready         (cap_tim_ready),
    .tim_cap_pop           (tim_cap_pop),
    .tim_cap_lane          (tim_cap_lane),
    .sch_tim_replay        (sch_tim_replay),
    .sch_tim_cal_we        (sch_tim_cal_we),
    .sch_tim_cal_slot      (sch_tim_cal_slot),
    .sch_tim_cal_valid     (sch_tim_cal_valid),
    .sch_tim_cal_lane      (sch_tim_cal_lane),
    .tim_car_valid         (tim_car_valid),
    .tim_car_token         (tim_car_token)
);

bind tkd_top tkd_lane_wait_chk u_tkd_lane_wait_chk (
    .clk                       (clk),
    .rst_n                     (rst_n_sync),
    .reg_sch_cfg_cyc_quantum   (reg_sch_cfg_cyc_quantum),
    .reg_sch_cfg_cum_quantum   (reg_sch_cfg_cum_quantum),
    .reg_sch_cfg_cyc_budget    (reg_sch_cfg_cyc_budget),
    .reg_sch_cfg_cum_budget    (reg_sch_cfg_cum_budget),
    .reg_sch_cfg_anchor_spacing(reg_sch_cfg_anchor_spacing),
    .reg_sch_cfg_handover      (reg_sch_cfg_handover),
    .reg_sch_lane_reset        (reg_sch_lane_reset),
    .sch_ddc_commit            (sch_ddc_commit),
    .cap_sch_overflow          (cap_sch_overflow),
    .dma_sch_error             (dma_sch_error),
    .sch_cap_cmd_valid         (sch_cap_cmd_valid),
    .sch_cap_cmd_op            (sch_cap_cmd_op),
    .sch_cap_cmd_lane          (sch_cap_cmd_lane),
    .cap_sch_capture_done      (cap_sch_capture_done),
    .cap_sch_epoch             (cap_sch_epoch),
    .sch_tim_epoch             (sch_tim_epoch),
    .sch_cyc_job_valid         (sch_cyc_job_valid),
    .cyc_sch_job_ready         (cyc_sch_job_ready),
    .sch_cyc_job               (sch_cyc_job),
    .cum_sch_block_done        (cum_sch_block_done),
    .sch_cum_job_valid         (sch_cum_job_valid),
    .cum_sch_job_ready         (cum_sch_job_ready),
    .sch_cum_job               (sch_cum_job),
    .cap_sch_backlog           (cap_sch_backlog),
    .sch_tim_replay            (sch_tim_replay)
);

bind tkd_cap tkd_lane_ring_chk #(
    .ADDR_W(ADDR_W)
) u_tkd_lane_ring_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sch_cap_cmd_valid (sch_cap_cmd_valid),
    .sch_cap_cmd_op    (sch_cap_cmd_op),
    .sch_cap_cmd_lane  (sch_cap_cmd_lane),
    .sch_cap_cmd_base  (sch_cap_cmd_base),
    .sch_cap_cmd_quota (sch_cap_cmd_quota),
    .cap_sch_cmd_done  (cap_sch_cmd_done),
    .cap_sch_cmd_accept(cap_sch_cmd_accept),
    .wr_grant          (lane_wr_grant),
    .wr_overflow       (lane_wr_overflow),
    .wr_addr           (lane_wr_addr),
    .rd_grant          (lane_rd_grant),
    .rd_addr           (lane_rd_addr),
    .ana_go            (ana_go),
    .ana_lane          (ana_lane),
    .ana_addr          (ana_addr)
);

module tkd_lane_share_chk #(
    parameter int PORTS = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        PORTS-1:0] req,
    input logic [        PORTS-1:0] ack,
    input logic                     share_ready,
    input logic                     out_valid,
    input logic [$clog2(PORTS)-1:0] out_port
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam int PORT_W = $clog2(PORTS);
  localparam int LATENCY = 11;

  // acknowledgements of other ports while a port waits, and the ports taken by cycle
  logic [      PORT_W:0] waited    [PORTS];
  logic [   LATENCY-1:0] taken_line;
  logic [    PORT_W-1:0] port_line [LATENCY];
  logic [    PORT_W-1:0] ack_port;

  always_comb begin
    ack_port = '0;
    for (int port = 0; port < PORTS; port++) if (ack[port]) ack_port = PORT_W'(port);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '{default: '0};
      taken_line <= '0;
    end else begin
      taken_line <= {taken_line[LATENCY-2:0], |ack};
      port_line[0] <= ack_port;
      for (int stage = 1; stage < LATENCY; stage++) port_line[stage] <= port_line[stage-1];
      for (int port = 0; port < PORTS; port++) begin
        if (!req[port] || ack[port]) waited[port] <= '0;
        else if (|ack && waited[port] != '1) waited[port] <= waited[port] + 1'b1;
      end
    end
  end

  a_share_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ack) && (ack & ~req) == '0)
  else begin
    $error("tkd_lane_share: acknowledgements 0x%0x for requests 0x%0x", ack, req);
    tkd_invariant_stop();
  end

  a_share_serves :
  assert property (@(posedge clk) disable iff (!rst_n) share_ready && |req |-> |ack)
  else begin
    $error("tkd_lane_share: requests 0x%0x left waiting in a free cycle", req);
    tkd_invariant_stop();
  end

  generate
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      a_share_bound :
      assert property (@(posedge clk) disable iff (!rst_n) waited[port] <= (PORT_W + 1)'(PORTS - 1))
      else begin
        $error("tkd_lane_share: port %0d waited for %0d other ports", port, waited[port]);
        tkd_invariant_stop();
      end
    end
  endgenerate

  a_share_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == taken_line[LATENCY-1] && (!out_valid || out_port == port_line[LATENCY-1]))
  else begin
    $error("tkd_lane_share: result of port %0d not 11 cycles after its acknowledgement", out_port);
    tkd_invariant_stop();
  end

endmodule

module tkd_lane_fetch_chk #(
    parameter int LANES = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [LANES-1:0] fetch_req,
    input logic [LANES-1:0] fetch_grant,
    input logic             m_axi_arvalid
);

  import "DPI-C" function void tkd_invariant_stop();

  localparam int LANE_W = $clog2(LANES);

  logic [LANE_W:0] waited[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '{default: '0};
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (!fetch_req[lane] || fetch_grant[lane]) waited[lane] <= '0;
        else if (|fetch_grant && waited[lane] != '1) waited[lane] <= waited[lane] + 1'b1;
      end
    end
  end

  a_fetch_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(fetch_grant) && (fetch_grant & ~fetch_req) == '0)
  else begin
    $error("tkd_lane_fetch: grants 0x%0x for requests 0x%0x", fetch_grant, fetch_req);
    tkd_invariant_stop();
  end

  a_fetch_serves :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_arvalid && |fetch_req |-> |fetch_grant)
  else begin
    $error("tkd_lane_fetch: fetches 0x%0x left waiting while the read port is free", fetch_req);
    tkd_invariant_stop();
  end

  generate
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_fetch_bound :
      assert property (@(posedge clk) disable iff (!rst_n) waited[lane] <= (LANE_W + 1)'(LANES - 1))
      else begin
        $error("tkd_lane_fetch: lane %0d waited for %0d reads of other lanes", lane, waited[lane]);
        tkd_invariant_stop();
      end
    end
  endgenerate

endmodule

module tkd_lane_burst_chk #(
    parameter int LANES = 8,
    parameter int WEIGHT_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [         LANES-1:0] wr_req,
    input logic [LANES*WEIGHT_W-1:0] wr_weight,
    input logic [         LANES-1:0] wr_grant,
    input logic                      can_issue
);

  import "DPI-C" function void tkd_invariant_stop();

  // bursts of each other lane while a lane waits, counted afresh when a weight changes
  logic [WEIGHT_W-1:0] waited[LANES][LANES];
  logic [LANES*WEIGHT_W-1:0] weight_q;
  logic [LANES-1:0] in_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited <= '{default: '0};
      weight_q <= '0;
    end else begin
      weight_q <= wr_weight;
      for (int lane = 0; lane < LANES; lane++) begin
        for (int other = 0; other < LANES; other++) begin
          if (!wr_req[lane] || wr_grant[lane] || wr_weight != weight_q) waited[lane][other] <= '0;
          else if (wr_grant[other] && waited[lane][other] != '1) waited[lane][other] <= waited[lane][other] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_bound[lane] = 1'b1;
      for (int other = 0; other < LANES; other++) begin
        if (other != lane && waited[lane][other] > wr_weight[other*WEIGHT_W+:WEIGHT_W]) in_bound[lane] = 1'b0;
      end
    end
  end

  a_burst_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant) && (wr_grant & ~wr_req) == '0)
  else begin
    $error("tkd_lane_burst: grants 0x%0x for requests 0x%0x", wr_grant, wr_req);
    tkd_invariant_stop();
  end

  a_burst_serves :
  assert property (@(posedge clk) disable iff (!rst_n) can_issue && |wr_req |-> |wr_grant)
  else begin
    $error("tkd_lane_burst: bursts 0x%0x left waiting while a burst can issue", wr_req);
    tkd_invariant_stop();
  end

  a_burst_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &in_bound)
  else begin
    $error("tkd_lane_burst: lanes 0x%02x saw another lane issue more than WEIGHT.DMA bursts", ~in_bound);
    tkd_invariant_stop();
  end

endmodule

bind tkd_recip_share tkd_lane_share_chk #(
    .PORTS(PORTS)
) u_tkd_lane_share_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .ack        (ack),
    .share_ready(share_ready),
    .out_valid  (out_valid),
    .out_port   (out_port)
);

bind tkd_dma_read tkd_lane_fetch_chk #(
    .LANES(LANES)
) u_tkd_lane_fetch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fetch_req    (fetch_req),
    .fetch_grant  (fetch_grant),
    .m_axi_arvalid(m_axi_arvalid)
);

bind tkd_dma_write tkd_lane_burst_chk #(
    .LANES   (LANES),
    .WEIGHT_W(WW)
) u_tkd_lane_burst_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_req   (wr_req),
    .wr_weight(wr_weight),
    .wr_grant (wr_grant),
    .can_issue(can_issue)
);
