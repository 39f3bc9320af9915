module tkd_sch_lane_ctl (
    clk,
    rst_n,
    cfg_cyc_budget,
    cfg_cum_budget,
    cfg_spacing,
    cfg_settle,
    floor_ready,
    reg_reset,
    reg_pending,
    reg_retune,
    pend_enable,
    pend_auto,
    take,
    reset_done,
    reset_start,
    pending_seen,
    events,
    claim_want,
    claim_grant,
    claimed,
    ddc_commit,
    ddc_enable,
    cmd_req,
    cmd_op,
    cmd_index,
    cmd_anchor,
    cmd_kind,
    cmd_epoch,
    cmd_tune_epoch,
    cmd_clen,
    cmd_base,
    cmd_quota,
    cmd_ack,
    ans_valid,
    ans_accept,
    cap_epoch,
    cap_capture_done,
    cap_boundary,
    cap_overflow,
    cap_drained,
    cap_wr_seq,
    pulse_boundary,
    pulse_overflow,
    pulse_drained,
    cyc_req,
    cyc_grant,
    cyc_cancel,
    cyc_mine,
    cyc_status,
    cyc_certain,
    rate_agrees,
    result_take,
    job_busy,
    recip_req,
    recip_req_next,
    recip_ack,
    recip_valid,
    alloc_req,
    alloc_release,
    alloc_grant,
    alloc_granted,
    dma_idle,
    dma_error,
    idx_start,
    idx_fail_seq,
    idx_fails,
    idx_settle,
    idx_cyc_budget,
    idx_spacing,
    idx_cum_budget,
    idx_confirm,
    idx_anchor,
    idx_next,
    idx_ready,
    anchor_written,
    restart_near,
    restart_late,
    state,
    epoch_cur,
    epoch_dem,
    ddc_epoch,
    clen,
    act_enable,
    capture_start,
    anchor,
    anchor_word,
    bnd_out,
    go,
    tune_now,
    tune_claim,
    tune_take,
    act_auto,
    ring_step,
    ring_known,
    ring_idle,
    ring_exhausted,
    ring_answer,
    ring_drop,
    fail_record,
    reset_end,
    run_code,
    run_done,
    run_next,
    run_take,
    run_centre,
    run_epoch_next,
    run_epoch_meet,
    run_req_clear,
    run_release,
    run_ring_drop,
    run_cmd_epoch_set,
    run_fail_set,
    run_fail_seq,
    run_fail_error,
    run_fails_clear,
    act_clen,
    act_base,
    act_quota,
    retune_seen,
    take_lock,
    take_step,
    centre_pend,
    centre_run,
    analysis_set,
    analysis_code,
    rate_take,
    recip_take
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  // steps up to the grant and after the stream
  localparam STEP_W = 5;
  localparam [4:0] ST_OFF = 5'd0;
  localparam [4:0] ST_TUNE = 5'd1;
  localparam [4:0] ST_TUNING = 5'd2;
  localparam [4:0] ST_RING = 5'd3;
  localparam [4:0] ST_START = 5'd4;
  localparam [4:0] ST_CAPTURE = 5'd5;
  localparam [4:0] ST_ANALYSE = 5'd6;
  localparam [4:0] ST_RECIP = 5'd7;
  localparam [4:0] ST_ADMIT = 5'd8;
  localparam [4:0] ST_STREAM = 5'd9;
  localparam [4:0] ST_STOP = 5'd10;
  localparam [4:0] ST_FAIL_END = 5'd11;
  localparam [4:0] ST_FAIL = 5'd12;
  localparam [4:0] ST_BACKOFF = 5'd13;
  localparam [4:0] ST_OFF_RESET = 5'd14;
  localparam [4:0] ST_RESET = 5'd15;
  localparam [4:0] ST_CONFIRM = 5'd16;

  // what follows a stop
  localparam [1:0] AFTER_TUNE = 2'd0;
  localparam [1:0] AFTER_OFF = 2'd1;

  // command sub-steps
  localparam [1:0] CS_IDLE = 2'd0;
  localparam [1:0] CS_SEND = 2'd1;
  localparam [1:0] CS_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [SCH_CYC_BUDGET_W-1:0] cfg_cyc_budget;
  input wire [SCH_CUM_BUDGET_W-1:0] cfg_cum_budget;
  input wire [SCH_SPACING_W-1:0] cfg_spacing;
  input wire [SCH_SETTLE_W-1:0] cfg_settle;
  input wire floor_ready;
  input wire reg_reset;
  input wire reg_pending;
  input wire reg_retune;
  input wire pend_enable;
  input wire pend_auto;
  input wire take;
  output reg reset_done;
  output wire reset_start;
  output wire pending_seen;
  output reg [SCH_EVENT_W-1:0] events;
  output wire claim_want;
  input wire claim_grant;
  output wire claimed;
  output reg ddc_commit;
  output reg ddc_enable;
  output reg cmd_req;
  output reg [TKD_CAP_OP_W-1:0] cmd_op;
  output reg [S-1:0] cmd_index;
  output reg [S-1:0] cmd_anchor;
  output reg [TKD_CAP_KIND_W-1:0] cmd_kind;
  output reg [TKD_EPOCH_W-1:0] cmd_epoch;
  output reg [TKD_EPOCH_W-1:0] cmd_tune_epoch;
  output reg [TKD_CLEN_W-1:0] cmd_clen;
  output reg [SCH_BASE_W-1:0] cmd_base;
  output reg [SCH_QUOTA_W-1:0] cmd_quota;
  input wire cmd_ack;
  input wire ans_valid;
  input wire ans_accept;
  input wire [TKD_EPOCH_W-1:0] cap_epoch;
  input wire cap_capture_done;
  input wire cap_boundary;
  input wire cap_overflow;
  input wire cap_drained;
  input wire [S-1:0] cap_wr_seq;
  output wire pulse_boundary;
  output wire pulse_overflow;
  output wire pulse_drained;
  output reg cyc_req;
  input wire cyc_grant;
  output reg cyc_cancel;
  input wire cyc_mine;
  input wire [TKD_CYR_STATUS_W-1:0] cyc_status;
  input wire cyc_certain;
  input wire rate_agrees;
  output wire result_take;
  input wire job_busy;
  output reg recip_req;
  output wire recip_req_next;
  input wire recip_ack;
  input wire recip_valid;
  output reg alloc_req;
  output reg alloc_release;
  input wire alloc_grant;
  input wire alloc_granted;
  input wire dma_idle;
  input wire dma_error;
  output reg [S-1:0] idx_start;
  output reg [S-1:0] idx_fail_seq;
  output reg [SCH_FAIL_W-1:0] idx_fails;
  output reg [SCH_SETTLE_W-1:0] idx_settle;
  output reg [SCH_CYC_BUDGET_W-1:0] idx_cyc_budget;
  output reg [SCH_SPACING_W-1:0] idx_spacing;
  output reg [SCH_CUM_BUDGET_W-1:0] idx_cum_budget;
  output reg idx_confirm;
  input wire [S-1:0] idx_anchor;
  input wire [S-1:0] idx_next;
  input wire idx_ready;
  input wire anchor_written;
  input wire restart_near;
  input wire restart_late;
  output reg [SCH_STATE_W-1:0] state;
  output reg [TKD_EPOCH_W-1:0] epoch_cur;
  output reg [TKD_EPOCH_W-1:0] epoch_dem;
  output reg [TKD_EPOCH_W-1:0] ddc_epoch;
  output reg [TKD_CLEN_W-1:0] clen;
  input wire act_enable;
  output reg [S-1:0] capture_start;
  output reg [S-1:0] anchor;
  output reg [S-1:0] anchor_word;
  input wire bnd_out;
  output wire go;
  output wire tune_now;
  output wire tune_claim;
  output wire tune_take;
  input wire act_auto;
  output wire ring_step;
  input wire ring_known;
  input wire ring_idle;
  input wire ring_exhausted;
  output wire ring_answer;
  output wire ring_drop;
  output wire fail_record;
  output wire reset_end;
  input wire [SCH_STATE_W-1:0] run_code;
  input wire run_done;
  input wire [2:0] run_next;
  input wire run_take;
  input wire run_centre;
  input wire run_epoch_next;
  input wire run_epoch_meet;
  input wire run_req_clear;
  input wire run_release;
  input wire run_ring_drop;
  input wire run_cmd_epoch_set;
  input wire run_fail_set;
  input wire [S-1:0] run_fail_seq;
  input wire run_fail_error;
  input wire run_fails_clear;
  input wire [TKD_CLEN_W-1:0] act_clen;
  input wire [SCH_BASE_W-1:0] act_base;
  input wire [SCH_QUOTA_W-1:0] act_quota;
  output wire retune_seen;
  output wire take_lock;
  output wire take_step;
  output wire centre_pend;
  output wire centre_run;
  output wire analysis_set;
  output wire [SCH_ANALYSIS_W-1:0] analysis_code;
  output wire rate_take;
  output wire recip_take;

  // step and sequence state
  reg [STEP_W-1:0] step;
  reg [1:0] cmd_step;
  reg [1:0] after_stop;
  reg reset_seen;
  reg drained;
  reg tuned_fresh;
  reg error_held;

  // lane pulses of the epoch shown by tkd_cap
  wire cap_current;
  wire pulse_capture;

  assign cap_current = (cap_epoch == epoch_dem);
  assign pulse_capture = cap_capture_done && cap_current;
  assign pulse_boundary = cap_boundary && cap_current;
  assign pulse_overflow = cap_overflow && cap_current;
  assign pulse_drained = cap_drained && cap_current;

  // an AXI error outside the stream is held until an epoch step lets tkd_dma leave its stopping state
  wire error_now = dma_error || error_held;

  // the take shows in tkd_reg a cycle later, so a bank is never taken twice
  assign pending_seen = reg_pending && !take;

  // reset request edge
  assign reset_start = reg_reset && !reset_seen;

  assign claim_want = (step == ST_TUNE) && !reg_reset;
  assign claimed = act_enable && act_auto && (step != ST_OFF) && (step != ST_TUNE) && (step != ST_RESET);

  // steps that tkd_sch_lane_run follows in the same cycle
  assign go = !reset_start && (step == ST_ADMIT) && !(pending_seen && reg_retune) && !pulse_overflow && !error_now
              && alloc_grant;
  assign tune_now = !reset_start && (step == ST_TUNING);
  // an attempt in which an AXI error was seen sends no failure record, because the fields would reach tkd_dma
  // after the epoch step that ends its stopping state and would be written
  assign fail_record = !reset_start && (step == ST_FAIL) && !idx_confirm && !error_now && (drained || pulse_drained);
  assign reset_end = !reset_start && (step == ST_RESET) && (cmd_step != CS_SEND) && dma_idle && !job_busy;

  // steps that the tuning, confirmation and ring registers follow
  assign tune_claim = !reset_start && (step == ST_TUNE) && !pending_seen && claim_grant;
  assign tune_take = tune_now && (act_auto || floor_ready);
  assign result_take = !reset_start && (step == ST_ANALYSE) && !(pending_seen && reg_retune) && !pulse_overflow
                       && !error_now && cyc_mine && (cyc_status == TKD_CYS_OK) && !anchor_written;
  assign ring_step = step == ST_RING;
  assign ring_answer = !reset_start && (step == ST_RING) && !ring_known && (cmd_step != CS_IDLE)
                       && (cmd_step != CS_SEND) && ans_valid;
  assign ring_drop = reset_start || ((step == ST_STREAM) && run_ring_drop)
                     || ((step == ST_OFF_RESET) && (cmd_step == CS_SEND) && cmd_ack);

  // bank takes and tuning centres of the steps, held in tkd_sch_lane_bank
  wire tune_wait = (step == ST_TUNING) && !act_auto && !floor_ready;
  wire retune_step = (step == ST_TUNE) || tune_wait || (step == ST_CAPTURE) || (step == ST_ANALYSE)
                     || (step == ST_ADMIT) || (step == ST_BACKOFF);

  assign retune_seen = pending_seen && reg_retune;
  // a commit pending at a boundary lock is taken, except a retune while the lane drains, which BACKOFF takes
  // after the drain so that the lane is tuned again
  assign take_lock = pulse_boundary && bnd_out && pending_seen && !(reg_retune && (run_code == SCH_DRAIN));
  assign take_step = !reset_start && ((pending_seen && ((step == ST_OFF) || retune_step))
                                      || (pending_seen && !reg_retune && ((step == ST_CONFIRM) || (step == ST_RECIP)))
                                      || ((step == ST_STREAM) && run_take));
  assign centre_pend = !reset_start && (((step == ST_OFF) && pending_seen) || (retune_seen && retune_step));
  assign centre_run = !reset_start && (step == ST_STREAM) && run_centre;

  // outcome of the cyclic results, held in tkd_sch_lane_outcome
  wire analyse_result = !reset_start && (step == ST_ANALYSE) && !retune_seen && !pulse_overflow && !error_now
                        && cyc_mine;
  wire confirm_check = !reset_start && (step == ST_CONFIRM) && !pulse_overflow && !error_now;

  assign analysis_set = confirm_check
                        || (analyse_result && ((cyc_status != TKD_CYS_OK) || anchor_written || (!idx_confirm && !cyc_certain)));
  assign analysis_code = confirm_check ? (rate_agrees ? SCH_AN_CONFIRMED : SCH_AN_MISMATCH)
                       : (cyc_status != TKD_CYS_OK) ? cyc_status
                       : anchor_written ? SCH_AN_ABORT : SCH_AN_CANDIDATE;
  assign rate_take = confirm_check && rate_agrees;
  assign recip_take = !reset_start && (step == ST_RECIP) && !pulse_overflow && !error_now && recip_valid && !recip_req;

  // reciprocal request, raised when the rates agree and held until acknowledged. tkd_sch registers the next
  // state of every lane once more to drive its port from a flip-flop
  assign recip_req_next = !reset_start && (((step == ST_CONFIRM) && !pulse_overflow && !error_now && rate_agrees)
                                           || (recip_req && !recip_ack));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_req <= 1'b0;
    end else begin
      recip_req <= recip_req_next;
    end
  end

  // command to tkd_cap
  task send_cmd;
    input [TKD_CAP_OP_W-1:0] op;
    input [S-1:0] index;
    input [TKD_CAP_KIND_W-1:0] kind;
    begin
      cmd_req <= 1'b1;
      cmd_op <= op;
      cmd_index <= index;
      cmd_kind <= kind;
      cmd_step <= CS_SEND;
    end
  endtask

  // stop of the attempt before the demod reader runs
  task fail_early;
    input [S-1:0] fail_at;
    input end_needed;
    begin
      idx_fail_seq <= fail_at;
      idx_confirm <= 1'b0;
      cyc_req <= 1'b0;
      cyc_cancel <= 1'b1;
      alloc_req <= 1'b0;
      alloc_release <= 1'b1;
      step <= end_needed ? ST_FAIL_END : ST_FAIL;
      cmd_step <= CS_IDLE;
    end
  endtask

  // retuning commit before the demod reader runs, the lane stops with END
  task stop_for_retune;
    input cancel_job;
    input release_slots;
    begin
      after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
      idx_confirm <= 1'b0;
      if (cancel_job) begin
        cyc_req <= 1'b0;
        cyc_cancel <= 1'b1;
      end
      if (release_slots) begin
        alloc_req <= 1'b0;
        alloc_release <= 1'b1;
      end
      step <= ST_STOP;
      cmd_step <= CS_IDLE;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SCH_OFF;
      step <= ST_OFF;
      cmd_step <= CS_IDLE;
      after_stop <= AFTER_OFF;
      reset_done <= 1'b0;
      reset_seen <= 1'b0;
      events <= {SCH_EVENT_W{1'b0}};
      ddc_commit <= 1'b0;
      ddc_enable <= 1'b0;
      cmd_req <= 1'b0;
      cmd_op <= TKD_CAP_OP_RESTART;
      cmd_index <= {S{1'b0}};
      cmd_anchor <= {S{1'b0}};
      cmd_kind <= TKD_CAP_KIND_COMMIT;
      cmd_epoch <= {TKD_EPOCH_W{1'b0}};
      cmd_tune_epoch <= {TKD_EPOCH_W{1'b0}};
      cmd_clen <= {TKD_CLEN_W{1'b0}};
      cmd_base <= {SCH_BASE_W{1'b0}};
      cmd_quota <= {SCH_QUOTA_W{1'b0}};
      cyc_req <= 1'b0;
      cyc_cancel <= 1'b0;
      alloc_req <= 1'b0;
      alloc_release <= 1'b0;
      idx_start <= {S{1'b0}};
      idx_fail_seq <= {S{1'b0}};
      idx_fails <= {SCH_FAIL_W{1'b0}};
      idx_settle <= {SCH_SETTLE_W{1'b0}};
      idx_cyc_budget <= {SCH_CYC_BUDGET_W{1'b0}};
      idx_spacing <= {SCH_SPACING_W{1'b0}};
      idx_cum_budget <= {SCH_CUM_BUDGET_W{1'b0}};
      idx_confirm <= 1'b0;
      epoch_cur <= {TKD_EPOCH_W{1'b0}};
      epoch_dem <= {TKD_EPOCH_W{1'b0}};
      ddc_epoch <= {TKD_EPOCH_W{1'b0}};
      clen <= {TKD_CLEN_W{1'b0}};
      drained <= 1'b0;
      tuned_fresh <= 1'b0;
      error_held <= 1'b0;
      capture_start <= {S{1'b0}};
      anchor <= {S{1'b0}};
      anchor_word <= {S{1'b0}};
    end else begin
      reset_done <= 1'b0;
      events <= {SCH_EVENT_W{1'b0}};
      ddc_commit <= 1'b0;
      cyc_cancel <= 1'b0;
      alloc_release <= 1'b0;

      // handshakes that run beside the steps
      if (cmd_req && cmd_ack) begin
        cmd_req <= 1'b0;
      end
      if (cyc_grant) begin
        cyc_req <= 1'b0;
      end
      if (pulse_drained) begin
        drained <= 1'b1;
      end
      if (dma_error && (step != ST_STREAM)) begin
        error_held <= 1'b1;
      end

      if (reset_start) begin
        // lane soft reset, wins over everything else
        reset_seen <= 1'b1;
        error_held <= 1'b0;
        step <= ST_RESET;
        state <= SCH_RESET;
        epoch_cur <= epoch_cur + 1'b1;
        epoch_dem <= epoch_cur + 1'b1;
        cyc_req <= 1'b0;
        cyc_cancel <= 1'b1;
        alloc_req <= 1'b0;
        alloc_release <= 1'b1;
        ddc_enable <= 1'b0;
        idx_fails <= {SCH_FAIL_W{1'b0}};
        idx_confirm <= 1'b0;
        cmd_req <= 1'b1;
        cmd_op <= TKD_CAP_OP_RESET;
        cmd_epoch <= epoch_cur + 1'b1;
        cmd_step <= CS_SEND;
      end else begin
        // a reset written in the cycle the last one ends keeps the level high
        if (!reg_reset || reset_done) reset_seen <= 1'b0;

        case (step)
          ST_OFF: begin
            state <= SCH_OFF;
            if (pending_seen && pend_enable) begin
              step <= pend_auto ? ST_TUNE : ST_TUNING;
            end
          end

          ST_TUNE: begin
            state <= SCH_TUNE;
            if (pending_seen) begin
              if (reg_retune) begin
                after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
                step <= pend_enable ? (pend_auto ? ST_TUNE : ST_TUNING) : ST_OFF_RESET;
              end
            end else if (claim_grant) begin
              step <= ST_TUNING;
            end
          end

          ST_TUNING: begin
            if (!act_auto && !floor_ready) begin
              // a fixed lane waits for the first floor, so that no decision runs on floor 0
              state <= SCH_TUNE;
              if (pending_seen && reg_retune) begin
                after_stop <= pend_enable ? AFTER_TUNE : AFTER_OFF;
                step <= pend_enable ? (pend_auto ? ST_TUNE : ST_TUNING) : ST_OFF_RESET;
              end
            end else begin
              // new epoch and lane sequence in tkd_ddc
              state <= SCH_CAPTURE;
              epoch_cur <= epoch_cur + 1'b1;
              epoch_dem <= epoch_cur + 1'b1;
              ddc_epoch <= epoch_cur + 1'b1;
              ddc_commit <= 1'b1;
              ddc_enable <= 1'b1;
              error_held <= 1'b0;
              idx_start <= {S{1'b0}};
              idx_fails <= {SCH_FAIL_W{1'b0}};
              idx_confirm <= 1'b0;
              tuned_fresh <= 1'b1;
              step <= ST_RING;
              cmd_step <= CS_IDLE;
            end
          end

          ST_RING: begin
            state <= SCH_CAPTURE;
            if (ring_known) begin
              step <= ST_START;
            end else begin
              case (cmd_step)
                CS_IDLE: begin
                  if (ring_idle) begin
                    cmd_base <= act_base;
                    cmd_quota <= act_quota;
                    send_cmd(TKD_CAP_OP_RING, {S{1'b0}}, TKD_CAP_KIND_COMMIT);
                  end
                end
                CS_SEND: begin
                  if (cmd_ack) cmd_step <= CS_WAIT;
                end
                default: begin
                  if (ans_valid) begin
                    cmd_step <= CS_IDLE;
                    if (ans_accept) begin
                      step <= ST_START;
                    end else if (ring_exhausted) begin
                      // a ring that tkd_cap keeps refusing ends the attempt, and BACKOFF takes a new bank
                      epoch_cur <= epoch_cur + 1'b1;
                      epoch_dem <= epoch_cur + 1'b1;
                      idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
                      idx_fail_seq <= idx_start;
                      idx_confirm <= 1'b0;
                      error_held <= 1'b0;
                      events[SCH_EV_RETRY] <= 1'b1;
                      events[SCH_EV_EXPIRE] <= 1'b1;
                      step <= ST_BACKOFF;
                    end
                  end
                end
              endcase
            end
          end

          ST_START: begin
            // settings of the capture, then RESTART once the anchor is known
            state <= SCH_CAPTURE;
            case (cmd_step)
              CS_IDLE: begin
                idx_cyc_budget <= cfg_cyc_budget;
                idx_spacing <= cfg_spacing;
                idx_cum_budget <= cfg_cum_budget;
                idx_settle <= cfg_settle;
                clen <= act_clen;
                if (idx_ready && (idx_cyc_budget == cfg_cyc_budget) && (idx_spacing == cfg_spacing)
                    && (idx_cum_budget == cfg_cum_budget) && (idx_settle == cfg_settle) && (clen == act_clen)) begin
                  capture_start <= idx_start;
                  anchor <= idx_anchor;
                  anchor_word <= idx_anchor - SCH_CAP_WORD;
                  cmd_anchor <= idx_anchor;
                  cmd_epoch <= epoch_dem;
                  cmd_tune_epoch <= ddc_epoch;
                  cmd_clen <= clen;
                  send_cmd(TKD_CAP_OP_RESTART, idx_start, TKD_CAP_KIND_COMMIT);
                end
              end
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  drained <= 1'b0;
                  step <= ST_CAPTURE;
                  tuned_fresh <= 1'b0;
                  events[SCH_EV_RESTART] <= !tuned_fresh && !idx_confirm;
                end
              end
            endcase
          end

          ST_CAPTURE: begin
            state <= SCH_CAPTURE;
            if (pending_seen && reg_retune) begin
              stop_for_retune(1'b0, 1'b0);
            end else begin
              if (pulse_overflow) begin
                fail_early(cap_wr_seq, 1'b0);
              end else if (error_now) begin
                fail_early(cap_wr_seq, 1'b1);
              end else if (pulse_capture) begin
                cyc_req <= 1'b1;
                step <= ST_ANALYSE;
              end
            end
          end

          ST_ANALYSE: begin
            state <= SCH_ANALYSE;
            if (pending_seen && reg_retune) begin
              stop_for_retune(1'b1, 1'b0);
            end else begin
              if (pulse_overflow) begin
                fail_early(cap_wr_seq, 1'b0);
              end else if (error_now) begin
                fail_early(cap_wr_seq, 1'b1);
              end else if (cyc_mine) begin
                if (cyc_status != TKD_CYS_OK) begin
                  fail_early(anchor, 1'b1);
                end else if (anchor_written) begin
                  fail_early(cap_wr_seq, 1'b1);
                end else if (!idx_confirm && !cyc_certain) begin
                  // first rate, ended like a failure but kept for the confirming capture
                  fail_early(anchor, 1'b1);
                  idx_confirm <= 1'b1;
                end else begin
                  step <= ST_CONFIRM;
                end
              end
            end
          end

          ST_CONFIRM: begin
            // the two rates are compared a cycle after the result, from registers
            state <= SCH_ANALYSE;
            if (pulse_overflow) begin
              fail_early(cap_wr_seq, 1'b0);
            end else if (error_now) begin
              fail_early(cap_wr_seq, 1'b1);
            end else if (rate_agrees) begin
              idx_confirm <= 1'b0;
              step <= ST_RECIP;
            end else begin
              fail_early(anchor, 1'b1);
            end
          end

          ST_RECIP: begin
            state <= SCH_ADMIT;
            if (pulse_overflow) begin
              fail_early(cap_wr_seq, 1'b0);
            end else if (error_now) begin
              fail_early(cap_wr_seq, 1'b1);
            end else if (recip_valid && !recip_req) begin
              alloc_req <= 1'b1;
              step <= ST_ADMIT;
            end
          end

          ST_ADMIT: begin
            state <= SCH_ADMIT;
            if (pending_seen && reg_retune) begin
              stop_for_retune(1'b0, 1'b1);
            end else begin
              if (pulse_overflow) begin
                fail_early(cap_wr_seq, 1'b0);
              end else if (error_now) begin
                fail_early(cap_wr_seq, 1'b1);
              end else if (alloc_grant) begin
                step <= ST_STREAM;
              end
            end
          end

          ST_STREAM: begin
            // acquisition block, decision, run and drain step in tkd_sch_lane_run
            state <= run_code;
            if (run_epoch_next) epoch_cur <= epoch_cur + 1'b1;
            if (run_epoch_meet) epoch_dem <= epoch_cur;
            if (run_req_clear) alloc_req <= 1'b0;
            if (run_release) alloc_release <= 1'b1;
            if (run_cmd_epoch_set) cmd_epoch <= epoch_cur;
            if (run_fail_set) idx_fail_seq <= run_fail_seq;
            if (run_done && run_fail_error) error_held <= 1'b1;
            if (run_fails_clear) idx_fails <= {SCH_FAIL_W{1'b0}};
            if (run_done) begin
              case (run_next)
                SCH_NEXT_FAIL: fail_early(run_fail_seq, 1'b0);
                SCH_NEXT_FAIL_END: fail_early(run_fail_seq, 1'b1);
                SCH_NEXT_TUNE: step <= act_auto ? ST_TUNE : ST_TUNING;
                SCH_NEXT_OFF: begin
                  ddc_enable <= 1'b0;
                  ddc_commit <= 1'b1;
                  step <= ST_OFF_RESET;
                end
                default: begin
                  idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
                  step <= ST_BACKOFF;
                  cmd_step <= CS_IDLE;
                end
              endcase
            end
          end

          ST_STOP: begin
            // retune before the demod reader runs
            state <= SCH_DRAIN;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_END, capture_start, TKD_CAP_KIND_END);
              CS_SEND: if (cmd_ack) cmd_step <= CS_WAIT;
              default: begin
                if (drained || pulse_drained) begin
                  cmd_step <= CS_IDLE;
                  alloc_req <= 1'b0;
                  alloc_release <= 1'b1;
                  if (after_stop == AFTER_TUNE) begin
                    step <= act_auto ? ST_TUNE : ST_TUNING;
                  end else begin
                    ddc_enable <= 1'b0;
                    ddc_commit <= 1'b1;
                    step <= ST_OFF_RESET;
                  end
                end
              end
            endcase
          end

          ST_FAIL_END: begin
            state <= idx_confirm ? SCH_CAPTURE : SCH_BACKOFF;
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_END, capture_start, TKD_CAP_KIND_END);
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  step <= ST_FAIL;
                end
              end
            endcase
          end

          ST_FAIL: begin
            // record without token, both views move on, then c' is formed
            state <= idx_confirm ? SCH_CAPTURE : SCH_BACKOFF;
            if (drained || pulse_drained) begin
              epoch_cur <= epoch_cur + 1'b1;
              epoch_dem <= epoch_cur + 1'b1;
              error_held <= 1'b0;
              if (!idx_confirm || error_now) begin
                idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
              end
              // an AXI error in the END of a kept first capture drops the candidate and fails the attempt
              if (idx_confirm && error_now) begin
                idx_confirm  <= 1'b0;
                idx_fail_seq <= cap_wr_seq;
              end
              events[SCH_EV_RETRY] <= !idx_confirm || error_now;
              step <= ST_BACKOFF;
              cmd_step <= CS_IDLE;
            end
          end

          ST_BACKOFF: begin
            state <= idx_confirm ? SCH_CAPTURE : SCH_BACKOFF;
            if (pending_seen) begin
              if (reg_retune) begin
                step <= pend_enable ? (pend_auto ? ST_TUNE : ST_TUNING) : ST_OFF_RESET;
                idx_confirm <= 1'b0;
                ddc_enable <= pend_enable;
                ddc_commit <= !pend_enable;
                cmd_step <= CS_IDLE;
              end
            end else if (error_now) begin
              // a failed attempt without a record of its own, c' is formed again from the last capture
              epoch_cur <= epoch_cur + 1'b1;
              epoch_dem <= epoch_cur + 1'b1;
              idx_fails <= (idx_fails == {SCH_FAIL_W{1'b1}}) ? idx_fails : idx_fails + 1'b1;
              idx_fail_seq <= tuned_fresh ? idx_start : cap_wr_seq;
              if (!tuned_fresh) idx_start <= capture_start;
              idx_confirm <= 1'b0;
              error_held <= 1'b0;
              events[SCH_EV_RETRY] <= 1'b1;
              cmd_step <= CS_IDLE;
            end else begin
              case (cmd_step)
                CS_IDLE: begin
                  if (idx_ready) begin
                    idx_start <= idx_next;
                    cmd_step <= CS_WAIT;
                  end
                end
                default: begin
                  if (idx_ready && tuned_fresh) begin
                    // no capture of this tuning yet, so cap_sch_wr_seq still counts the old sequence
                    cmd_step <= CS_IDLE;
                    step <= ST_RING;
                  end else if (idx_ready && restart_late) begin
                    idx_start <= cap_wr_seq + SCH_RESTART_LEAD;
                  end else if (idx_ready && restart_near) begin
                    cmd_step <= CS_IDLE;
                    step <= ST_RING;
                  end
                end
              endcase
            end
          end

          ST_OFF_RESET: begin
            // tkd_cap frees the ring of a disabled lane only at RESET
            state <= SCH_OFF;
            case (cmd_step)
              CS_IDLE: begin
                cmd_epoch <= epoch_cur + 1'b1;
                send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
              end
              CS_SEND: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  epoch_cur <= epoch_cur + 1'b1;
                  epoch_dem <= epoch_cur + 1'b1;
                  error_held <= 1'b0;
                  step <= ST_OFF;
                end
              end
              default: cmd_step <= CS_IDLE;
            endcase
          end

          ST_RESET: begin
            state <= SCH_RESET;
            if (cmd_step == CS_SEND) begin
              if (cmd_ack) cmd_step <= CS_IDLE;
            end else if (dma_idle && !job_busy) begin
              reset_done <= 1'b1;
              step <= ST_OFF;
              state <= SCH_OFF;
            end
          end

          default: begin
            step <= ST_OFF;
          end
        endcase
      end
    end
  end

  wire ctl_unused = alloc_granted;

endmodule
