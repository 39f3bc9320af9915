module tkd_sch_lane_run (
    clk,
    rst_n,
    lane_id,
    cfg_tree_select,
    go,
    reset_start,
    tune_now,
    fail_record,
    pending_seen,
    reg_retune,
    pend_enable,
    act_enable,
    capture_start,
    anchor,
    epoch_dem,
    time_zero,
    rate,
    offset,
    dcode,
    cmd_ack,
    ans_valid,
    ans_accept,
    cap_wr_seq,
    pulse_boundary,
    pulse_overflow,
    pulse_drained,
    cum_block_done,
    cum_grant,
    cum_result_valid,
    cum_result,
    llr_req_valid,
    llr_req_seq,
    llr_record_seen,
    dma_error,
    rec_ack,
    idx_ready,
    idx_acq_start,
    idx_span,
    idx_reject_gap,
    anchor_written,
    burst_due,
    reclass_start,
    wr_top,
    ovf_beyond,
    ovf_end,
    active,
    code,
    done,
    done_next,
    take,
    centre,
    epoch_next,
    epoch_meet,
    req_clear,
    free_slots,
    ring_drop,
    cmd_epoch_set,
    fail_set,
    fail_seq,
    fail_error,
    fails_clear,
    cmd_req,
    cmd_op,
    cmd_index,
    cmd_kind,
    rec_req,
    rec_fields,
    cum_req,
    cum_cancel,
    events,
    tree_bank,
    tree_held,
    bnd_out,
    reclass_guard,
    ovf_top,
    ovf_bnd_valid,
    ovf_bnd_index,
    close_req,
    close_grant,
    cls,
    burst_first,
    burst_limit,
    burst_open,
    block_end,
    bnd_out_index,
    demod_start,
    class_take,
    commit_lock,
    overflow_move
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_dma_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  // steps from the grant to the end of the drain
  localparam [3:0] RS_IDLE = 4'd0;
  localparam [3:0] RS_ANCHOR = 4'd1;
  localparam [3:0] RS_ACQ_BLOCK = 4'd2;
  localparam [3:0] RS_ACQ_DEMOD = 4'd4;
  localparam [3:0] RS_ACQUIRE = 4'd5;
  localparam [3:0] RS_DECIDE = 4'd6;
  localparam [3:0] RS_RUN = 4'd7;
  localparam [3:0] RS_RECLASS = 4'd8;
  localparam [3:0] RS_DRAIN = 4'd9;
  localparam [3:0] RS_HALT = 4'd10;
  localparam [3:0] RS_EXPIRE = 4'd11;

  // what follows the drain
  localparam [1:0] AFTER_TUNE = 2'd0;
  localparam [1:0] AFTER_OFF = 2'd1;
  localparam [1:0] AFTER_FAIL = 2'd2;

  // command sub-steps
  localparam [1:0] CS_IDLE = 2'd0;
  localparam [1:0] CS_SEND = 2'd1;
  localparam [1:0] CS_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [TKD_LANE_W-1:0] lane_id;
  input wire cfg_tree_select;
  input wire go;
  input wire reset_start;
  input wire tune_now;
  input wire fail_record;
  input wire pending_seen;
  input wire reg_retune;
  input wire pend_enable;
  input wire act_enable;
  input wire [S-1:0] capture_start;
  input wire [S-1:0] anchor;
  input wire [TKD_EPOCH_W-1:0] epoch_dem;
  input wire [TKD_TS_W-1:0] time_zero;
  input wire [SCH_RATE_W-1:0] rate;
  input wire [SCH_OFFSET_W-1:0] offset;
  input wire [TKD_DCODE_W-1:0] dcode;
  input wire cmd_ack;
  input wire ans_valid;
  input wire ans_accept;
  input wire [S-1:0] cap_wr_seq;
  input wire pulse_boundary;
  input wire pulse_overflow;
  input wire pulse_drained;
  input wire cum_block_done;
  input wire cum_grant;
  input wire cum_result_valid;
  input wire [TKD_CMR_W-1:0] cum_result;
  input wire llr_req_valid;
  input wire [S-1:0] llr_req_seq;
  input wire llr_record_seen;
  input wire dma_error;
  input wire rec_ack;
  input wire idx_ready;
  input wire [S-1:0] idx_acq_start;
  input wire [S-1:0] idx_span;
  input wire [S-1:0] idx_reject_gap;
  input wire anchor_written;
  input wire burst_due;
  input wire [S-1:0] reclass_start;
  input wire [S-1:0] wr_top;
  input wire [S-1:0] ovf_beyond;
  input wire [S-1:0] ovf_end;
  output wire active;
  output reg [SCH_STATE_W-1:0] code;
  output wire done;
  output reg [2:0] done_next;
  output wire take;
  output wire centre;
  output wire epoch_next;
  output wire epoch_meet;
  output wire req_clear;
  output wire free_slots;
  output wire ring_drop;
  output wire cmd_epoch_set;
  output wire fail_set;
  output wire [S-1:0] fail_seq;
  output wire fail_error;
  output wire fails_clear;
  output reg cmd_req;
  output reg [TKD_CAP_OP_W-1:0] cmd_op;
  output reg [S-1:0] cmd_index;
  output reg [TKD_CAP_KIND_W-1:0] cmd_kind;
  output wire rec_req;
  output wire [TKD_DR_W-1:0] rec_fields;
  output reg cum_req;
  output reg cum_cancel;
  output reg [SCH_EVENT_W-1:0] events;
  output reg tree_bank;
  output reg tree_held;
  output wire bnd_out;
  output reg [S-1:0] reclass_guard;
  output wire [S-1:0] ovf_top;
  output wire ovf_bnd_valid;
  output wire [S-1:0] ovf_bnd_index;
  output wire close_req;
  input wire close_grant;
  input wire [TKD_CLS_W-1:0] cls;
  input wire [S-1:0] burst_first;
  input wire [S-1:0] burst_limit;
  input wire burst_open;
  output reg [S-1:0] block_end;
  output reg [S-1:0] bnd_out_index;
  output wire demod_start;
  output wire class_take;
  output wire commit_lock;
  output wire overflow_move;

  reg [3:0] step;
  reg [1:0] cmd_step;
  reg [1:0] after_stop;
  reg demod_on;
  reg drained;
  reg [TKD_CAP_KIND_W-1:0] bnd_out_kind;
  reg [2:0] owed;
  reg acq_burst;
  reg first_lock;
  reg [S-1:0] block_start;
  reg block_placed;
  reg reclass_wait;
  reg resume_due;
  wire ovf_open;
  wire end_held;
  wire ovf_busy;
  wire ovf_first_move;
  wire ovf_rec;
  wire [S-1:0] ovf_rec_first;
  wire [S-1:0] ovf_rec_count;
  wire ovf_rec_token;
  wire ovf_rec_acq;
  wire ovf_rec_error;
  wire drain_expired;
  wire expire_ready;

  // decision results of this lane and demodulator epoch
  wire cum_mine;
  wire [TKD_CMR_STATUS_W-1:0] cum_status;

  assign cum_mine = cum_result_valid && (cum_result[TKD_CMR_LANE_LSB+:TKD_LANE_W] == lane_id)
                    && (cum_result[TKD_CMR_EPOCH_LSB+:TKD_EPOCH_W] == epoch_dem);
  assign cum_status = cum_result[TKD_CMR_STATUS_LSB+:TKD_CMR_STATUS_W];

  // events that the attempt control acts on in the same cycle
  wire retune_now = pending_seen && reg_retune;
  wire stop_due;
  wire error_due;
  wire retune_due;
  wire [S-1:0] end_index;
  wire pause_done;

  // block end boundaries go out when the writer is near, so that no boundary of the lane is pending far
  // ahead of the writer when a stop comes
  wire [S-1:0] to_block_end = block_end - cap_wr_seq;
  wire block_end_due = to_block_end[S-1] || (to_block_end <= SCH_BURST_LEAD);
  wire in_case = !reset_start;

  wire [S-1:0] limit_to_block = burst_limit - block_start;
  wire limit_before_block = burst_open && limit_to_block[S-1];

  // a retune and an AXI error in the same stream end it as the retune, with ERROR in its record
  wire [1:0] stop_next = retune_now ? (pend_enable ? AFTER_TUNE : AFTER_OFF)
                       : (retune_due || !error_due) ? (act_enable ? AFTER_TUNE : AFTER_OFF) : AFTER_FAIL;

  // record tokens owed after this cycle, and before the lock of this cycle
  wire [2:0] owed_left = (llr_record_seen && (owed != 3'd0)) ? owed - 1'b1 : owed;
  wire [2:0] owed_next = pulse_boundary ? owed_left + 1'b1 : owed_left;

  wire anchor_fail = in_case && (step == RS_ANCHOR) && pulse_overflow;
  // an AXI error before the anchor fails the attempt, except beside a waiting retune, which ends the stream in
  // ACQUIRE with the error
  wire anchor_error = in_case && (step == RS_ANCHOR) && !pulse_overflow && dma_error && !retune_now;
  wire acq_refused = in_case && (step == RS_ACQ_BLOCK) && (cmd_step == CS_WAIT)
                     && ans_valid && !ans_accept;
  wire acq_overflow = in_case && (step == RS_ACQUIRE) && pulse_overflow;
  wire reclass_overflow = in_case && (step == RS_RECLASS) && pulse_overflow;
  wire decide_overflow = in_case && (step == RS_DECIDE) && pulse_overflow;
  wire decide_stop = in_case && (step == RS_DECIDE) && !pulse_overflow && stop_due;
  wire decide_result = in_case && (step == RS_DECIDE) && !pulse_overflow && !stop_due && cum_mine;
  wire decide_ok = decide_result && (cum_status == TKD_CMS_OK);
  wire decide_fail = decide_result && (cum_status != TKD_CMS_OK);
  wire run_paused_overflow = in_case && (step == RS_RUN) && pulse_overflow && resume_due;
  wire run_overflow = in_case && (step == RS_RUN) && pulse_overflow && !resume_due;
  wire run_end_lock = in_case && ((step == RS_RUN) || (step == RS_RECLASS) || (step == RS_ACQUIRE))
                      && !pulse_overflow && pulse_boundary && bnd_out
                      && (bnd_out_kind == TKD_CAP_KIND_END);
  wire drain_exit = in_case && (step == RS_DRAIN) && !(ovf_open && (pulse_boundary || drained)) && !drain_expired
                    && drained && !ovf_open && (owed == 3'd0) && !llr_record_seen && !end_held;
  wire halt_reset = in_case && (step == RS_HALT) && (cmd_step != CS_IDLE) && cmd_ack;
  wire expire_reset = in_case && (step == RS_EXPIRE) && (cmd_step != CS_IDLE) && cmd_ack;
  wire halt_send = in_case && (step == RS_HALT) && (cmd_step == CS_IDLE) && !drain_expired && (owed == 3'd0)
                   && !llr_record_seen;
  wire drain_expire = in_case && (step == RS_DRAIN) && !ovf_busy && drain_expired;
  wire halt_expire = in_case && (step == RS_HALT) && (cmd_step == CS_IDLE) && drain_expired;

  // steps that the overflow end and the bounded waits follow
  wire ovf_start = acq_overflow || reclass_overflow || run_overflow;
  wire ovf_start_acq = acq_overflow && acq_burst;
  wire in_drain = in_case && (step == RS_DRAIN);
  wire waiting = (step == RS_DRAIN) || (step == RS_HALT);
  wire expire_begin = drain_expire || halt_expire;
  wire expire_step = in_case && (step == RS_EXPIRE);
  wire owed_any = owed_next != 3'd0;
  wire expire_send = in_case && (step == RS_EXPIRE) && (cmd_step == CS_IDLE) && expire_ready;

  // steps that close a burst record
  wire end_lock_acq = run_end_lock && (step == RS_ACQUIRE);
  assign commit_lock = in_case && ((step == RS_RUN) || ((step == RS_RECLASS) && (bnd_out_kind != TKD_CAP_KIND_PAUSE)))
                     && !pulse_overflow && !run_end_lock && pulse_boundary && bnd_out;
  wire cum_abort = cum_status == TKD_CMS_ABORT;
  wire burst_clear = reset_start || tune_now || fail_record || drain_exit || halt_reset || expire_reset;

  // the fields of an end burst wait for the token of an earlier burst, and go without a token at an expiry
  wire end_hold = run_end_lock && (owed_left != 3'd0);
  wire held_send = in_drain && end_held && (owed <= 3'd1) && !rec_req;
  wire held_flush = expire_step && (cmd_step == CS_IDLE) && end_held && expire_ready && !rec_req;

  // steps that the stop point and the boundary in flight follow
  wire attempt_start = in_case && (step == RS_IDLE) && go;
  wire stop_taken = run_end_lock || decide_stop;
  wire bnd_answer = in_case && (cmd_step == CS_WAIT) && ans_valid
                    && ((step == RS_ACQUIRE) || ((step == RS_RECLASS) && block_placed) || (step == RS_RUN));

  assign active = step != RS_IDLE;
  assign done = anchor_fail || anchor_error || acq_refused || drain_exit || expire_reset;
  assign take = in_case && pending_seen && (((step == RS_ANCHOR) && !reg_retune) || decide_stop);
  assign centre = decide_stop || run_end_lock;
  assign epoch_next = acq_overflow || reclass_overflow || decide_overflow || decide_stop || decide_fail
                      || run_paused_overflow || run_overflow || run_end_lock;
  assign req_clear = epoch_next;
  assign epoch_meet = halt_reset || drain_exit || expire_reset;
  assign free_slots = drain_exit || expire_reset;
  assign ring_drop = halt_reset || expire_reset;
  assign cmd_epoch_set = halt_send || expire_send;
  assign fail_set = anchor_fail || anchor_error || acq_refused || epoch_next;
  assign fail_seq = !decide_fail ? cap_wr_seq
                  : (cum_status == TKD_CMS_ABORT) ? anchor : block_end + idx_reject_gap;
  assign fail_error = (anchor_fail || anchor_error || acq_refused) && (dma_error || error_due);
  assign fails_clear = decide_ok;
  assign class_take = decide_ok;
  assign demod_start = in_case && (step == RS_ACQ_DEMOD) && (cmd_step != CS_IDLE) && cmd_ack;
  assign overflow_move = in_drain && ovf_first_move;

  // the attempt control goes on with this step when the stream ends
  always @(*) begin
    if (anchor_fail) done_next = SCH_NEXT_FAIL;
    else if (acq_refused || anchor_error) done_next = SCH_NEXT_FAIL_END;
    else if (after_stop == AFTER_TUNE) done_next = SCH_NEXT_TUNE;
    else if (after_stop == AFTER_OFF) done_next = SCH_NEXT_OFF;
    else done_next = SCH_NEXT_BACKOFF;
  end

  // STATUS.STATE of each step
  always @(*) begin
    case (step)
      RS_ANCHOR: code = SCH_ADMIT;
      RS_ACQ_BLOCK, RS_ACQ_DEMOD, RS_ACQUIRE: code = SCH_ACQUIRE;
      RS_DECIDE: code = SCH_DECIDE;
      RS_RUN: code = SCH_RUN;
      RS_RECLASS: code = SCH_RECLASS;
      default: code = SCH_DRAIN;
    endcase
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

  // end boundary of a stop
  task send_end;
    begin
      bnd_out_kind  <= TKD_CAP_KIND_END;
      bnd_out_index <= end_index;
      send_cmd(TKD_CAP_OP_BND, end_index, TKD_CAP_KIND_END);
    end
  endtask

  // pause at the block end
  task send_block_end;
    begin
      bnd_out_kind  <= TKD_CAP_KIND_PAUSE;
      bnd_out_index <= block_end;
      send_cmd(TKD_CAP_OP_BND, block_end, TKD_CAP_KIND_PAUSE);
    end
  endtask

  // commit boundary at the maximum burst length
  task send_burst_limit;
    begin
      bnd_out_kind  <= TKD_CAP_KIND_COMMIT;
      bnd_out_index <= burst_limit;
      send_cmd(TKD_CAP_OP_BND, burst_limit, TKD_CAP_KIND_COMMIT);
    end
  endtask

  // an expired wait goes on in RS_EXPIRE, with the close token of tkd_sch_lane_wait
  task expire_start;
    begin
      step <= RS_EXPIRE;
      cmd_step <= CS_IDLE;
    end
  endtask

  // end of the demodulated stream, the attempt control moves the current epoch on
  task start_drain;
    input [1:0] next;
    begin
      reclass_wait <= 1'b0;
      resume_due <= 1'b0;
      after_stop <= next;
      cum_req <= 1'b0;
      cum_cancel <= 1'b1;
      tree_held <= 1'b0;
      step <= RS_DRAIN;
      cmd_step <= CS_IDLE;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= RS_IDLE;
      cmd_step <= CS_IDLE;
      after_stop <= AFTER_FAIL;
      cmd_req <= 1'b0;
      cmd_op <= TKD_CAP_OP_RESTART;
      cmd_index <= {S{1'b0}};
      cmd_kind <= TKD_CAP_KIND_COMMIT;
      cum_req <= 1'b0;
      cum_cancel <= 1'b0;
      events <= {SCH_EVENT_W{1'b0}};
      tree_bank <= 1'b0;
      tree_held <= 1'b0;
      demod_on <= 1'b0;
      drained <= 1'b0;
      bnd_out_kind  <= TKD_CAP_KIND_COMMIT;
      bnd_out_index <= {S{1'b0}};
      owed <= 3'd0;
      acq_burst <= 1'b0;
      first_lock <= 1'b0;
      block_start <= {S{1'b0}};
      block_end <= {S{1'b0}};
      block_placed <= 1'b0;
      reclass_wait <= 1'b0;
      resume_due <= 1'b0;
      reclass_guard <= {S{1'b0}};
    end else begin
      events <= {SCH_EVENT_W{1'b0}};
      cum_cancel <= 1'b0;

      // handshakes that run beside the steps
      if (cmd_req && cmd_ack) begin
        cmd_req <= 1'b0;
      end
      if (cum_grant) begin
        cum_req <= 1'b0;
      end
      if (pulse_drained) begin
        drained <= 1'b1;
      end

      // record tokens of the demodulator epoch leaving tkd_llr
      if (llr_record_seen && (owed != 3'd0)) begin
        owed <= owed - 1'b1;
      end

      // boundary lock
      if (pulse_boundary) begin
        owed <= owed + (llr_record_seen && (owed != 3'd0) ? 3'd0 : 3'd1);
      end

      if (reset_start) begin
        step <= RS_IDLE;
        cmd_step <= CS_IDLE;
        cmd_req <= 1'b0;
        cum_req <= 1'b0;
        cum_cancel <= 1'b1;
        tree_held <= 1'b0;
        owed <= 3'd0;
        demod_on <= 1'b0;
      end else begin
        case (step)
          RS_IDLE: begin
            if (go) begin
              drained <= 1'b0;
              demod_on <= 1'b0;
              owed <= 3'd0;
              acq_burst <= 1'b1;
              first_lock <= 1'b1;
              step <= RS_ANCHOR;
            end
          end

          RS_ANCHOR: begin
            // the block and its end go to tkd_cap once the lane is in run
            if (pulse_overflow || anchor_error) begin
              step <= RS_IDLE;
            end else if (idx_ready && anchor_written) begin
              block_start <= idx_acq_start;
              block_end <= idx_acq_start + idx_span;
              tree_bank <= cfg_tree_select;
              tree_held <= 1'b1;
              step <= RS_ACQ_BLOCK;
              cmd_step <= CS_IDLE;
            end
          end

          RS_ACQ_BLOCK: begin
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_BLOCK, block_start, TKD_CAP_KIND_COMMIT);
              CS_SEND: if (cmd_ack) cmd_step <= CS_WAIT;
              default: begin
                if (ans_valid) begin
                  cmd_step <= CS_IDLE;
                  if (ans_accept) begin
                    step <= RS_ACQ_DEMOD;
                  end else begin
                    tree_held <= 1'b0;
                    step <= RS_IDLE;
                  end
                end
              end
            endcase
          end

          RS_ACQ_DEMOD: begin
            case (cmd_step)
              CS_IDLE: send_cmd(TKD_CAP_OP_DEMOD, anchor, TKD_CAP_KIND_COMMIT);
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  demod_on <= 1'b1;
                  step <= RS_ACQUIRE;
                end
              end
            endcase
          end

          RS_ACQUIRE: begin
            if ((cmd_step == CS_SEND) && cmd_ack) begin
              cmd_step <= CS_WAIT;
            end
            if ((cmd_step == CS_WAIT) && ans_valid) begin
              cmd_step <= CS_IDLE;
            end
            if (pulse_overflow) begin
              start_drain(AFTER_FAIL);
            end else if (run_end_lock) begin
              start_drain(stop_next);
            end else if (pulse_boundary && bnd_out) begin
              step <= RS_DECIDE;
            end else if ((cmd_step == CS_IDLE) && !cmd_req && !bnd_out) begin
              if (stop_due) begin
                send_end;
              end else if (block_end_due) begin
                send_block_end;
              end
            end
          end

          RS_RECLASS: begin
            if ((cmd_step == CS_SEND) && cmd_ack) begin
              cmd_step <= CS_WAIT;
            end
            if ((cmd_step == CS_WAIT) && ans_valid) begin
              cmd_step <= CS_IDLE;
              if (!block_placed) begin
                block_placed <= ans_accept;
                if (!ans_accept) begin
                  tree_held <= 1'b0;
                  step <= RS_RUN;
                end
              end
            end
            if (pulse_overflow) begin
              start_drain(AFTER_FAIL);
            end else if (run_end_lock) begin
              start_drain(stop_next);
            end else if (pulse_boundary && bnd_out) begin
              if (bnd_out_kind == TKD_CAP_KIND_PAUSE) begin
                step <= RS_DECIDE;
              end
            end else if ((cmd_step == CS_IDLE) && !cmd_req && block_placed && !bnd_out) begin
              // a maximum boundary before the block start goes out ahead of the block end
              if (stop_due) begin
                send_end;
              end else if (limit_before_block) begin
                if (burst_due) begin
                  send_burst_limit;
                end
              end else if (block_end_due) begin
                send_block_end;
              end
            end
          end

          RS_DECIDE: begin
            if (cum_block_done) begin
              cum_req <= 1'b1;
            end
            if (decide_overflow) begin
              start_drain(AFTER_FAIL);
            end else if (decide_stop) begin
              start_drain(stop_next);
              step <= RS_HALT;
            end else if (decide_ok) begin
              tree_held <= 1'b0;
              events[SCH_EV_CLASS] <= 1'b1;
              events[SCH_EV_LOCK] <= first_lock;
              first_lock <= 1'b0;
              acq_burst <= 1'b0;
              resume_due <= 1'b1;
              step <= RS_RUN;
            end else if (decide_fail) begin
              // reject, short block or abort ends the attempt at the pause
              tree_held <= 1'b0;
              start_drain(AFTER_FAIL);
              step <= RS_HALT;
            end
          end

          RS_RUN: begin
            if (llr_req_valid) begin
              reclass_wait <= 1'b1;
              reclass_guard <= llr_req_seq + SCH_RECLASS_GUARD;
            end
            if ((cmd_step == CS_SEND) && cmd_ack) begin
              cmd_step <= (cmd_op == TKD_CAP_OP_BND) ? CS_WAIT : CS_IDLE;
            end
            if ((cmd_step == CS_WAIT) && ans_valid) begin
              cmd_step <= CS_IDLE;
            end
            if (pulse_overflow) begin
              start_drain(AFTER_FAIL);
            end else if (run_end_lock) begin
              start_drain(stop_next);
            end else if (pulse_boundary && bnd_out) begin
              // the next burst opens in tkd_sch_lane_burst
            end else if ((cmd_step != CS_IDLE) || cmd_req) begin
              // one command of the lane at a time
            end else if (resume_due) begin
              // tkd_car needs 512 cycles after the block end before the next sample of the lane
              if (pause_done) begin
                resume_due <= 1'b0;
                send_cmd(TKD_CAP_OP_RESUME, block_end, TKD_CAP_KIND_COMMIT);
              end
            end else if (!bnd_out && stop_due) begin
              send_end;
            end else if (reclass_wait && idx_ready && !stop_due && !(bnd_out && (bnd_out_kind == TKD_CAP_KIND_END))) begin
              // reclassification block after the guard and after a pending boundary
              block_start <= reclass_start;
              block_end <= reclass_start + idx_span;
              block_placed <= 1'b0;
              tree_bank <= cfg_tree_select;
              tree_held <= 1'b1;
              events[SCH_EV_RECLASS] <= 1'b1;
              reclass_wait <= 1'b0;
              step <= RS_RECLASS;
              send_cmd(TKD_CAP_OP_BLOCK, reclass_start, TKD_CAP_KIND_COMMIT);
            end else if (!bnd_out && burst_due) begin
              send_burst_limit;
            end
          end

          RS_DRAIN: begin
            if (ovf_busy) begin
              // the overflow end is still open
            end else if (drain_expired) begin
              expire_start;
            end else if (drain_exit) begin
              demod_on <= 1'b0;
              events[SCH_EV_RETRY] <= after_stop == AFTER_FAIL;
              step <= RS_IDLE;
            end
          end

          RS_HALT: begin
            // paused lane, tkd_cap is reset once the block end token has left
            case (cmd_step)
              CS_IDLE: begin
                if (drain_expired) begin
                  expire_start;
                end else if (halt_send) begin
                  drained <= 1'b0;
                  send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
                end
              end
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  step <= RS_DRAIN;
                end
              end
            endcase
          end

          RS_EXPIRE: begin
            // no token or drain in time, tkd_cap is reset and the lane goes on as after the drain
            case (cmd_step)
              CS_IDLE: if (expire_ready && !end_held) send_cmd(TKD_CAP_OP_RESET, capture_start, TKD_CAP_KIND_END);
              default: begin
                if (cmd_ack) begin
                  cmd_step <= CS_IDLE;
                  owed <= 3'd0;
                  demod_on <= 1'b0;
                  drained <= 1'b0;
                  events[SCH_EV_RETRY] <= 1'b1;
                  events[SCH_EV_EXPIRE] <= 1'b1;
                  step <= RS_IDLE;
                end
              end
            endcase
          end

          default: begin
            step <= RS_IDLE;
          end
        endcase
      end
    end
  end

  // stop point of a retune or an AXI error and the boundary in flight
  tkd_sch_lane_stop u_stop (
      .clk(clk),
      .rst_n(rst_n),
      .reset_start(reset_start),
      .attempt_start(attempt_start),
      .drain_start(epoch_next),
      .stop_taken(stop_taken),
      .retune_now(retune_now),
      .dma_error(dma_error),
      .run_on(active),
      .demod_on(demod_on),
      .cap_wr_seq(cap_wr_seq),
      .pulse_boundary(pulse_boundary),
      .bnd_answer(bnd_answer),
      .ans_accept(ans_accept),
      .bnd_out_kind(bnd_out_kind),
      .bnd_out_index(bnd_out_index),
      .bnd_out(bnd_out),
      .stop_due(stop_due),
      .error_due(error_due),
      .retune_due(retune_due),
      .end_index(end_index),
      .pause_done(pause_done)
  );

  // record fields of every burst
  tkd_sch_lane_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .lane_id(lane_id),
      .epoch_dem(epoch_dem),
      .time_zero(time_zero),
      .rate(rate),
      .offset(offset),
      .cls(cls),
      .dcode(dcode),
      .capture_start(capture_start),
      .burst_first(burst_first),
      .bnd_out_index(bnd_out_index),
      .block_end(block_end),
      .acq_burst(acq_burst),
      .error_due(error_due),
      .cum_abort(cum_abort),
      .fail_record(fail_record),
      .end_lock(run_end_lock),
      .end_lock_acq(end_lock_acq),
      .end_hold(end_hold),
      .held_send(held_send),
      .held_flush(held_flush),
      .commit_lock(commit_lock),
      .decide_overflow(decide_overflow),
      .decide_stop(decide_stop),
      .decide_ok(decide_ok),
      .decide_fail(decide_fail),
      .paused_overflow(run_paused_overflow),
      .ovf_rec(ovf_rec),
      .ovf_rec_first(ovf_rec_first),
      .ovf_rec_count(ovf_rec_count),
      .ovf_rec_token(ovf_rec_token),
      .ovf_rec_acq(ovf_rec_acq),
      .ovf_rec_error(ovf_rec_error),
      .burst_clear(burst_clear),
      .rec_ack(rec_ack),
      .rec_req(rec_req),
      .rec_fields(rec_fields),
      .end_held(end_held)
  );

  // overflow end and its held record
  tkd_sch_lane_ovf u_ovf (
      .clk(clk),
      .rst_n(rst_n),
      .reset_start(reset_start),
      .ovf_start(ovf_start),
      .ovf_start_acq(ovf_start_acq),
      .in_drain(in_drain),
      .drain_expired(drain_expired),
      .bnd_out(bnd_out),
      .bnd_out_index(bnd_out_index),
      .wr_top(wr_top),
      .ovf_beyond(ovf_beyond),
      .ovf_end(ovf_end),
      .pulse_boundary(pulse_boundary),
      .drained(drained),
      .rec_req(rec_req),
      .burst_first(burst_first),
      .ovf_open(ovf_open),
      .ovf_busy(ovf_busy),
      .ovf_top(ovf_top),
      .ovf_bnd_valid(ovf_bnd_valid),
      .ovf_bnd_index(ovf_bnd_index),
      .ovf_first_move(ovf_first_move),
      .ovf_rec(ovf_rec),
      .ovf_rec_first(ovf_rec_first),
      .ovf_rec_count(ovf_rec_count),
      .ovf_rec_token(ovf_rec_token),
      .ovf_rec_acq(ovf_rec_acq),
      .ovf_rec_error(ovf_rec_error)
  );

  // bounded waits and the close token of an expired drain
  tkd_sch_lane_wait u_wait (
      .clk(clk),
      .rst_n(rst_n),
      .reset_start(reset_start),
      .waiting(waiting),
      .expire_begin(expire_begin),
      .expire_step(expire_step),
      .owed_any(owed_any),
      .llr_record_seen(llr_record_seen),
      .close_grant(close_grant),
      .drain_expired(drain_expired),
      .close_req(close_req),
      .expire_ready(expire_ready)
  );

  wire run_unused = ^{cum_result[TKD_CMR_STATUS_LSB-1:0]};

endmodule
