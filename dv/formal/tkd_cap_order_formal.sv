// The capture SRAM holds one tracked 32-bit sample slot of one word, the rest reads back free.
// Latency and read-first order are those of the array model of tkd_ram_sp.
module tkd_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata
);
  localparam SLOTS = WIDTH / 32;

  // the tracked place is taken from free inputs in the first cycle and then held
  (* anyseq *) wire [$clog2(DEPTH)-1:0] any_addr;
  (* anyseq *) wire [$clog2(SLOTS)-1:0] any_slot;
  reg loaded = 1'b0;
  reg [$clog2(DEPTH)-1:0] tracked_addr;
  reg [$clog2(SLOTS)-1:0] tracked_slot;
  (* anyseq *) wire [WIDTH-1:0] any_word;
  reg [31:0] tracked_value;
  reg [WIDTH-1:0] read_word;
  reg [WIDTH-1:0] ram_q_s1;
  reg ram_read_s1;

  always @(*) begin
    read_word = any_word;
    if (addr == tracked_addr) read_word[tracked_slot*32+:32] = tracked_value;
  end

  always @(posedge clk) begin
    loaded <= 1'b1;
    if (!loaded) begin
      tracked_addr <= any_addr;
      tracked_slot <= any_slot;
    end
    if (en && we && addr == tracked_addr) tracked_value <= wdata[tracked_slot*32+:32];
    if (en && !we) ram_q_s1 <= read_word;
    ram_read_s1 <= en && !we;
    if (ram_read_s1) rdata <= ram_q_s1;
  end

endmodule

module tkd_cap_order_formal (
`include "tkd_cap_formal_dut.svh"

  // tkd_ddc numbers the samples of a lane from 0 after reset and after every retune, which also
  // steps the tuning epoch
  logic [LANES-1:0] ddc_seen;
  logic [TKD_SEQ_W-1:0] ddc_next[LANES];
  logic [TKD_EPOCH_W-1:0] ddc_epoch[LANES];

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (!rst_n) begin
        ddc_seen[l] <= 1'b0;
      end else if (ddc_cap_valid[l]) begin
        ddc_seen[l] <= 1'b1;
        ddc_next[l] <= ddc_cap_data[l*TKD_LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W] + 1'b1;
        ddc_epoch[l] <= ddc_cap_data[l*TKD_LS_W+TKD_LS_EPOCH_LSB+:TKD_EPOCH_W];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      if (ddc_cap_valid[l]) begin
        if (ddc_seen[l] && ddc_cap_data[l*TKD_LS_W+TKD_LS_EPOCH_LSB+:TKD_EPOCH_W] == ddc_epoch[l])
          assume (ddc_cap_data[l*TKD_LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W] == ddc_next[l]);
        else assume (ddc_cap_data[l*TKD_LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W] == 0);
        if (ddc_seen[l] && ddc_cap_data[l*TKD_LS_W+TKD_LS_EPOCH_LSB+:TKD_EPOCH_W] != ddc_epoch[l])
          assume (ddc_cap_data[l*TKD_LS_W+TKD_LS_EPOCH_LSB+:TKD_EPOCH_W] == ddc_epoch[l] + 1'b1);
      end
    end
  end

  // the command rules of tkd_sch, per lane
  always_comb begin
    if (started) begin
      if (tim_cap_pop) assume (cap_tim_ready[tim_cap_lane]);
      if (sch_cap_ana_start) assume (dut.lane_capture_valid[sch_cap_ana_lane] && !cap_sch_ana_busy);
    end
  end

  // the anchor follows the capture start by A >= C
  wire [TKD_SEQ_W-1:0] anchor_lead = sch_cap_cmd_anchor - sch_cap_cmd_index;
  wire [TKD_SEQ_W-1:0] capture_length = TKD_SEQ_W'(TKD_CAPTURE_MIN) << sch_cap_cmd_clen;

  for (genvar l = 0; l < LANES; l++) begin : g_rules
    wire cmd = sch_cap_cmd_valid && sch_cap_cmd_lane == l;
    wire [2:0] phase = dut.g_lane[l].u_lane.phase;

    // tkd_reg refuses a commit that breaks the quota rule, so the ring a RESTART uses holds C + 2 units
    wire [TKD_CAP_QUOTA_W-1:0] restart_quota = dut.u_ring.pend_valid[l] ? dut.u_ring.pend_quota[l] :
        dut.ring_active_quota[l*TKD_CAP_QUOTA_W+:TKD_CAP_QUOTA_W];

    always_comb begin
      if (started && cmd) begin
        if (sch_cap_cmd_op == TKD_CAP_OP_RESTART) begin
          assume (dut.g_lane[l].u_lane.restart_ok && (dut.u_ring.act_valid[l] || dut.u_ring.pend_valid[l]));
          assume (anchor_lead >= capture_length && anchor_lead < (1 << 24));
          assume (restart_quota >= (2 << sch_cap_cmd_clen) + TKD_RING_MIN_UNITS);
        end
        if (sch_cap_cmd_op == TKD_CAP_OP_DEMOD)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_SKIP || phase == TKD_CAP_PHASE_RUN) &&
                   dut.g_lane[l].u_lane.capture_valid && !dut.g_lane[l].u_lane.cap_held));
        if (sch_cap_cmd_op == TKD_CAP_OP_RESUME)
          assume (dut.g_lane[l].u_lane.paused || phase == TKD_CAP_PHASE_STOP);
        if (sch_cap_cmd_op == TKD_CAP_OP_END)
          assume (phase == TKD_CAP_PHASE_STOP ||
                  ((phase == TKD_CAP_PHASE_CAPTURE || phase == TKD_CAP_PHASE_SKIP ||
                    phase == TKD_CAP_PHASE_RUN) && !dut.g_lane[l].u_lane.rd_en));
        if (sch_cap_cmd_op == TKD_CAP_OP_RESET)
          assume (sch_cap_cmd_epoch != dut.g_lane[l].u_lane.epoch);
      end
    end
  end

  // one tracked sample, chosen by the solver by lane, tuning epoch and number in the first cycle
  (* anyseq *) wire [TKD_LANE_W-1:0] any_lane;
  (* anyseq *) wire [TKD_EPOCH_W-1:0] any_tune;
  (* anyseq *) wire [TKD_SEQ_W-1:0] any_seq;
  logic [TKD_LANE_W-1:0] tracked_lane;
  logic [TKD_EPOCH_W-1:0] tracked_tune;
  logic [TKD_SEQ_W-1:0] tracked_seq;

  always_ff @(posedge clk) begin
    if (!started) begin
      tracked_lane <= any_lane;
      tracked_tune <= any_tune;
      tracked_seq <= any_seq;
    end
  end

  logic [LANES-1:0] lane_take;
  logic [LANES-1:0] lane_word;
  logic [LANES-1:0] lane_write;
  logic [LANES-1:0] lane_drop;
  logic [LANES-1:0] lane_new;
  logic [2:0] lane_stage[LANES];
  logic [TKD_EPOCH_W-1:0] lane_tune[LANES];

  for (genvar l = 0; l < LANES; l++) begin : g_probe
    assign lane_take[l] = dut.g_lane[l].u_lane.in_take;
    assign lane_word[l] = dut.g_lane[l].u_lane.in_word;
    assign lane_write[l] = dut.g_lane[l].u_lane.wr_write;
    assign lane_drop[l] = dut.g_lane[l].u_lane.wr_ovf_now;
    assign lane_new[l] = dut.g_lane[l].u_lane.lane_new;
    assign lane_stage[l] = dut.g_lane[l].u_lane.stage_count;
    assign lane_tune[l] = dut.g_lane[l].u_lane.tune_epoch;
  end

  wire tracked_in = ddc_cap_valid[tracked_lane] &&
      ddc_cap_data[tracked_lane*TKD_LS_W+TKD_LS_EPOCH_LSB+:TKD_EPOCH_W] == tracked_tune &&
      ddc_cap_data[tracked_lane*TKD_LS_W+TKD_LS_SEQ_LSB+:TKD_SEQ_W] == tracked_seq;
  wire tracked_take = tracked_in && lane_take[tracked_lane] && lane_tune[tracked_lane] == tracked_tune;

  // the sample leaves toward tkd_tim one cycle after its pop
  logic [TKD_EPOCH_W-1:0] pop_tune;
  logic [TKD_SEQ_W-1:0] last_seq;
  logic [TKD_EPOCH_W-1:0] last_epoch;
  logic last_valid;

  always_ff @(posedge clk) begin
    pop_tune <= lane_tune[tim_cap_lane];
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else if (cap_tim_valid && cap_tim_lane == tracked_lane) begin
      last_valid <= 1'b1;
      last_seq <= cap_tim_sample[TKD_LS_SEQ_LSB+:TKD_SEQ_W];
      last_epoch <= cap_tim_sample[TKD_LS_EPOCH_LSB+:TKD_EPOCH_W];
    end
  end

  wire [TKD_SEQ_W-1:0] out_seq = cap_tim_sample[TKD_LS_SEQ_LSB+:TKD_SEQ_W];
  wire [TKD_EPOCH_W-1:0] out_epoch = cap_tim_sample[TKD_LS_EPOCH_LSB+:TKD_EPOCH_W];
  wire out_lane = cap_tim_valid && cap_tim_lane == tracked_lane;
  wire out_tracked = out_lane && out_seq == tracked_seq && pop_tune == tracked_tune;

  // its life in the lane: staged, in the write buffer, written to the sram or dropped
  logic taken;
  logic staged;
  logic buffered;
  logic written;
  logic dropped;
  logic popped;
  logic [2:0] slot;
  logic [31:0] value;
  logic [TKD_EPOCH_W-1:0] take_epoch;
  logic [TKD_CAP_ADDR_W-1:0] write_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= 1'b0;
      staged <= 1'b0;
      buffered <= 1'b0;
      written <= 1'b0;
      dropped <= 1'b0;
      popped <= 1'b0;
    end else begin
      if (tracked_take) begin
        taken <= 1'b1;
        slot <= lane_stage[tracked_lane];
        value <= ddc_cap_data[tracked_lane*TKD_LS_W+TKD_LS_I_LSB+:TKD_CPX_W];
        take_epoch <= cap_sch_epoch[tracked_lane*TKD_EPOCH_W+:TKD_EPOCH_W];
      end
      if ((tracked_take || staged) && lane_word[tracked_lane]) begin
        staged <= 1'b0;
        buffered <= 1'b1;
      end else if (tracked_take) begin
        staged <= 1'b1;
      end
      if (buffered && lane_write[tracked_lane]) begin
        buffered <= 1'b0;
        written <= 1'b1;
        write_addr <= dut.lane_wr_addr[tracked_lane];
      end
      if (buffered && lane_drop[tracked_lane]) begin
        buffered <= 1'b0;
        dropped <= 1'b1;
      end
      if (lane_new[tracked_lane] && !(buffered && lane_write[tracked_lane])) begin
        staged <= 1'b0;
        buffered <= 1'b0;
      end
      if (out_tracked) popped <= 1'b1;
    end
  end

  wire tracked_word = written && write_addr == dut.u_ram.tracked_addr && slot == dut.u_ram.tracked_slot;

  always_comb begin
    if (started) begin
      // written at most once, never both written and dropped
      if (buffered && lane_write[tracked_lane]) assert (!written);
      assert (!(written && dropped));

      // read once, in its own epoch, from the word it was written to, with its value
      if (out_tracked) begin
        assert (!popped);
        assert (taken && written);
        assert (out_epoch == take_epoch);
        if (tracked_word) assert (cap_tim_sample[TKD_LS_I_LSB+:TKD_CPX_W] == value);
      end

      // samples of a lane leave in order within an epoch
      if (out_lane && last_valid && out_epoch == last_epoch) assert (out_seq == last_seq + 1'b1);
    end
  end

`ifdef TKD_FORMAL_COVER
  // reach of the depth, a tracked sample read back from the tracked word
  always_comb if (started) cover (out_tracked && tracked_word);
`endif

endmodule
