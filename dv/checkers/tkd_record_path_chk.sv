module tkd_record_rate_chk #(
    parameter string SOURCE = "record",
    parameter int LANES = 8,
    parameter int LANE_W = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              record_valid,
    input logic [LANE_W-1:0] record_lane
);

  `include "tkd_defs.vh"
  `include "tkd_dma_defs.vh"

  localparam int REFILL_W = $clog2(TKD_DMA_JOIN_DRAIN);

  // credits per lane: three back to back, then one more per drain period
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [2:0] credits;
    logic [REFILL_W-1:0] refill;
    wire sent = record_valid && record_lane == LANE_W'(lane);
    wire grow = credits < 3'(TKD_DMA_JOIN_RECORDS) && refill == REFILL_W'(TKD_DMA_JOIN_DRAIN - 1);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credits <= 3'(TKD_DMA_JOIN_RECORDS);
        refill  <= '0;
      end else begin
        credits <= credits + 3'(grow) - 3'(sent && credits != 0);
        refill  <= (credits == 3'(TKD_DMA_JOIN_RECORDS) && !sent) || grow ? '0 : refill + 1'b1;
      end
    end

    a_record_rate :
    assert property (@(posedge clk) disable iff (!rst_n) sent |-> credits != 0)
    else
      $error(
          "tkd_record_path: %s of lane %0d beyond %0d back to back and one per %0d cycles",
          SOURCE,
          lane,
          TKD_DMA_JOIN_RECORDS,
          TKD_DMA_JOIN_DRAIN
      );
  end

endmodule

module tkd_record_join_chk #(
    parameter int LANES = 8,
    parameter int LANE_W = 3,
    parameter int EPOCH_W = 4,
    parameter int BEAT_W = 138,
    parameter int FIELDS_W = 226
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     llr_dma_valid,
    input logic [       BEAT_W-1:0] llr_dma_beat,
    input logic [LANES*EPOCH_W-1:0] sch_dma_epoch,
    input logic                     sch_dma_rec_valid,
    input logic [     FIELDS_W-1:0] sch_dma_rec,
    input logic [        LANES-1:0] reg_dma_lane_reset
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_dma_defs.vh"

  localparam int BURST_W = 16;
  localparam int FIELDS_MAX = 3;

  wire [LANE_W-1:0] token_lane = llr_dma_beat[TKD_LB_LANE_LSB+:LANE_W];
  wire [EPOCH_W-1:0] token_epoch = llr_dma_beat[TKD_LB_EPOCH_LSB+:EPOCH_W];
  wire [BURST_W-1:0] token_burst = llr_dma_beat[TKD_LB_DATA_LSB+TKD_RT_BURST_LSB+:BURST_W];
  wire token_record = llr_dma_valid && llr_dma_beat[TKD_LB_KIND_LSB] == TKD_LB_KIND_RECORD;
  wire [LANE_W-1:0] fields_lane = sch_dma_rec[TKD_DR_LANE_LSB+:LANE_W];
  wire [EPOCH_W-1:0] fields_epoch = sch_dma_rec[TKD_DR_EPOCH_LSB+:EPOCH_W];
  wire [BURST_W-1:0] fields_burst = sch_dma_rec[TKD_DR_BURST_LSB+:BURST_W];
  wire fields_owed = sch_dma_rec_valid && sch_dma_rec[TKD_DR_TOKEN];

  // tokens and fields that tkd_dma keeps, keyed by epoch and burst
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire [EPOCH_W-1:0] epoch = sch_dma_epoch[lane*EPOCH_W+:EPOCH_W];
    wire token_kept = token_record && token_lane == LANE_W'(lane) && token_epoch == epoch &&
        !reg_dma_lane_reset[lane];
    wire fields_kept = fields_owed && fields_lane == LANE_W'(lane) && !reg_dma_lane_reset[lane];
    wire [EPOCH_W+BURST_W-1:0] token_key = {token_epoch, token_burst};
    wire [EPOCH_W+BURST_W-1:0] fields_key = {fields_epoch, fields_burst};

    logic [EPOCH_W+BURST_W-1:0] owed[$];
    longint owed_cycle[$];
    logic [EPOCH_W+BURST_W-1:0] waiting[$];
    longint cycle;
    longint longest;
    longint shortest;
    logic token_matched;
    logic fields_matched;
    logic token_late;

    always_comb begin
      token_matched  = owed.size() == 0 || owed[0] == token_key;
      fields_matched = waiting.size() == 0 || waiting[0] == fields_key;
      token_late     = owed.size() != 0 && cycle - owed_cycle[0] > TKD_DMA_JOIN_DELAY;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed.delete();
        owed_cycle.delete();
        waiting.delete();
        cycle    <= 0;
        longest  <= 0;
        shortest <= 0;
      end else begin
        cycle <= cycle + 1;
        if (reg_dma_lane_reset[lane]) begin
          owed.delete();
          owed_cycle.delete();
          waiting.delete();
        end else begin
          if (token_kept) begin
            if (owed.size() > 0) begin
              if (cycle - owed_cycle[0] > longest) longest <= cycle - owed_cycle[0];
              if (shortest == 0 || cycle - owed_cycle[0] < shortest) shortest <= cycle - owed_cycle[0];
              owed.pop_front();
              owed_cycle.pop_front();
            end else begin
              waiting.push_back(token_key);
            end
          end
          if (fields_kept) begin
            if (waiting.size() > 0) begin
              waiting.pop_front();
            end else begin
              owed.push_back(fields_key);
              owed_cycle.push_back(cycle);
            end
          end
        end
      end
    end

    // a token takes the oldest fields still owed, or waits for its own
    a_token_order :
    assert property (@(posedge clk) disable iff (!rst_n) token_kept |-> token_matched)
    else
      $error(
          "tkd_record_path: lane %0d record token of epoch %0d burst %0d, fields of epoch %0d burst %0d owed",
          lane,
          token_epoch,
          token_burst,
          owed[0][BURST_W+:EPOCH_W],
          owed[0][BURST_W-1:0]
      );

    a_fields_order :
    assert property (@(posedge clk) disable iff (!rst_n) fields_kept |-> fields_matched)
    else
      $error(
          "tkd_record_path: lane %0d fields of epoch %0d burst %0d, a token of epoch %0d burst %0d waits",
          lane,
          fields_epoch,
          fields_burst,
          waiting[0][BURST_W+:EPOCH_W],
          waiting[0][BURST_W-1:0]
      );

    a_same_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        token_kept && fields_kept && owed.size() == 0 && waiting.size() == 0 |-> token_key == fields_key)
    else
      $error("tkd_record_path: lane %0d token and fields of different bursts in one cycle", lane);

    a_token_delay :
    assert property (@(posedge clk) disable iff (!rst_n) !token_late)
    else
      $error(
          "tkd_record_path: lane %0d fields of epoch %0d burst %0d without their token for over %0d cycles",
          lane,
          owed[0][BURST_W+:EPOCH_W],
          owed[0][BURST_W-1:0],
          TKD_DMA_JOIN_DELAY
      );

    // only the token of a paused block end waits for its fields
    a_token_wait :
    assert property (@(posedge clk) disable iff (!rst_n) waiting.size() <= 1)
    else
      $error(
          "tkd_record_path: lane %0d has %0d record tokens waiting for fields", lane, waiting.size()
      );

    a_fields_wait :
    assert property (@(posedge clk) disable iff (!rst_n) owed.size() <= FIELDS_MAX)
    else
      $error(
          "tkd_record_path: lane %0d has %0d record fields waiting for tokens", lane, owed.size()
      );

    final begin
      if (longest > 0)
        $display(
            "tkd_record_path: lane %0d wait from fields to token %0d to %0d cycles",
            lane,
            shortest,
            longest
        );
    end
  end

endmodule

module tkd_record_token_chk #(
    parameter int LANES = 8,
    parameter int LANE_W = 3,
    parameter int EPOCH_W = 4,
    parameter int SYM_W = 85,
    parameter int BEAT_W = 138
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     car_sym_valid,
    input logic [        SYM_W-1:0] car_sym_token,
    input logic [LANES*EPOCH_W-1:0] sch_llr_epoch,
    input logic                     sch_llr_close_valid,
    input logic [       LANE_W-1:0] sch_llr_close_lane,
    input logic                     llr_dma_valid,
    input logic [       BEAT_W-1:0] llr_dma_beat
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"

  localparam int BURST_W = 16;

  // record beat after its token: 24 cycles through empty queues, at most 7 more in the input
  // queue and 3 for each of the 47 items ahead of it in the beat queue
  localparam longint RECORD_FIRST = 24;
  localparam longint RECORD_LAST = 24 + 7 + 3 * 47;

  typedef struct packed {
    logic [LANE_W-1:0]  lane;
    logic [EPOCH_W-1:0] epoch;
    logic [BURST_W-1:0] burst;
  } record_t;

  wire [LANE_W-1:0] sym_lane = car_sym_token[TKD_SY_LANE_LSB+:LANE_W];
  wire [EPOCH_W-1:0] sym_epoch = car_sym_token[TKD_SY_EPOCH_LSB+:EPOCH_W];
  wire sym_boundary = car_sym_token[TKD_SY_FLAG_LSB+TKD_PF_BOUNDARY];
  wire sym_taken = car_sym_valid && sym_epoch == sch_llr_epoch[sym_lane*EPOCH_W+:EPOCH_W];
  wire beat_record = llr_dma_valid && llr_dma_beat[TKD_LB_KIND_LSB] == TKD_LB_KIND_RECORD;
  wire [BURST_W-1:0] beat_burst = llr_dma_beat[TKD_LB_DATA_LSB+TKD_RT_BURST_LSB+:BURST_W];
  record_t beat_key;
  assign beat_key = '{
          lane: llr_dma_beat[TKD_LB_LANE_LSB+:LANE_W],
          epoch: llr_dma_beat[TKD_LB_EPOCH_LSB+:EPOCH_W],
          burst: beat_burst
      };

  // lane contexts as the tkd_llr page keeps them
  logic [LANES-1:0] open;
  logic [EPOCH_W-1:0] open_epoch[LANES];
  logic [BURST_W-1:0] open_burst[LANES];

  // records owed in token order, which is also the beat order of every lane
  record_t owed[$];
  longint owed_cycle[$];
  longint cycle;
  longint shortest;
  longint longest;
  logic beat_expected;
  logic beat_matched;
  logic beat_in_time;
  logic record_late;

  always_comb begin
    beat_expected = owed.size() != 0;
    beat_matched  = beat_expected && owed[0] == beat_key;
    beat_in_time  = beat_expected && cycle - owed_cycle[0] >= RECORD_FIRST &&
        cycle - owed_cycle[0] <= RECORD_LAST;
    record_late   = beat_expected && cycle - owed_cycle[0] > RECORD_LAST;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed.delete();
      owed_cycle.delete();
      open     <= '0;
      cycle    <= 0;
      shortest <= 0;
      longest  <= 0;
    end else begin
      logic [LANES-1:0] open_next;
      logic [BURST_W-1:0] burst_next;
      logic [EPOCH_W-1:0] epoch_next;

      cycle <= cycle + 1;
      open_next = open;

      // token first, then a close of the same cycle
      if (sym_taken) begin
        burst_next = open[sym_lane] && open_epoch[sym_lane] == sym_epoch ? open_burst[sym_lane] : '0;
        open_next[sym_lane] = 1'b1;
        open_epoch[sym_lane] <= sym_epoch;
        if (sym_boundary) begin
          owed.push_back('{lane: sym_lane, epoch: sym_epoch, burst: burst_next});
          owed_cycle.push_back(cycle);
          burst_next = burst_next + 1'b1;
        end
        open_burst[sym_lane] <= burst_next;
      end
      if (sch_llr_close_valid && open_next[sch_llr_close_lane]) begin
        epoch_next = sym_taken && sym_lane == sch_llr_close_lane ? sym_epoch :
            open_epoch[sch_llr_close_lane];
        burst_next = sym_taken && sym_lane == sch_llr_close_lane ? burst_next :
            open_burst[sch_llr_close_lane];
        owed.push_back('{lane: sch_llr_close_lane, epoch: epoch_next, burst: burst_next});
        owed_cycle.push_back(cycle);
        open_next[sch_llr_close_lane] = 1'b0;
      end
      open <= open_next;

      if (beat_record && beat_expected) begin
        if (shortest == 0 || cycle - owed_cycle[0] < shortest) shortest <= cycle - owed_cycle[0];
        if (cycle - owed_cycle[0] > longest) longest <= cycle - owed_cycle[0];
        owed.pop_front();
        owed_cycle.pop_front();
      end
    end
  end

  a_record_owed :
  assert property (@(posedge clk) disable iff (!rst_n) beat_record |-> beat_expected)
  else
    $error(
        "tkd_record_path: record token of lane %0d epoch %0d burst %0d without a boundary or close",
        beat_key.lane,
        beat_key.epoch,
        beat_key.burst
    );

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n) beat_record && beat_expected |-> beat_matched)
  else
    $error(
        "tkd_record_path: record token of lane %0d epoch %0d burst %0d, lane %0d epoch %0d burst %0d owed",
        beat_key.lane,
        beat_key.epoch,
        beat_key.burst,
        owed[0].lane,
        owed[0].epoch,
        owed[0].burst
    );

  a_record_latency :
  assert property (@(posedge clk) disable iff (!rst_n) beat_record && beat_expected |-> beat_in_time)
  else
    $error(
        "tkd_record_path: record token of lane %0d %0d cycles after its token, outside %0d to %0d",
        beat_key.lane,
        cycle - owed_cycle[0],
        RECORD_FIRST,
        RECORD_LAST
    );

  a_record_late :
  assert property (@(posedge clk) disable iff (!rst_n) !record_late)
  else
    $error(
        "tkd_record_path: lane %0d epoch %0d burst %0d without its record token for over %0d cycles",
        owed[0].lane,
        owed[0].epoch,
        owed[0].burst,
        RECORD_LAST
    );

  final begin
    if (longest > 0)
      $display(
          "tkd_record_path: record token %0d to %0d cycles after its boundary or close",
          shortest,
          longest
      );
  end

endmodule

bind tkd_sch tkd_record_rate_chk #(
    .SOURCE("record fields")
) u_tkd_record_fields_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .record_valid(sch_dma_rec_valid),
    .record_lane (sch_dma_rec[TKD_DR_LANE_LSB+:3])
);

bind tkd_llr tkd_record_rate_chk #(
    .SOURCE("record tokens")
) u_tkd_record_tokens_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .record_valid(llr_dma_valid && llr_dma_beat[TKD_LB_KIND_LSB] == TKD_LB_KIND_RECORD),
    .record_lane (llr_dma_beat[TKD_LB_LANE_LSB+:3])
);

bind tkd_dma tkd_record_join_chk #(
    .LANES(LANES)
) u_tkd_record_join_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .llr_dma_valid     (llr_dma_valid),
    .llr_dma_beat      (llr_dma_beat),
    .sch_dma_epoch     (sch_dma_epoch),
    .sch_dma_rec_valid (sch_dma_rec_valid),
    .sch_dma_rec       (sch_dma_rec),
    .reg_dma_lane_reset(reg_dma_lane_reset)
);

bind tkd_llr tkd_record_token_chk u_tkd_record_token_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .car_sym_valid      (car_sym_valid),
    .car_sym_token      (car_sym_token),
    .sch_llr_epoch      (sch_llr_epoch),
    .sch_llr_close_valid(sch_llr_close_valid),
    .sch_llr_close_lane (sch_llr_close_lane),
    .llr_dma_valid      (llr_dma_valid),
    .llr_dma_beat       (llr_dma_beat)
);
