module tkd_cap_lane (
    clk,
    rst_n,
    in_valid,
    in_data,
    cmd_valid,
    cmd_op,
    cmd_epoch,
    cmd_tune_epoch,
    cmd_index,
    cmd_anchor,
    cmd_clen,
    cmd_kind,
    ring_base,
    ring_quota,
    wr_grant,
    rd_grant,
    ana_release,
    ret_valid,
    ret_epoch,
    ret_data,
    ret_n,
    ret_bnd,
    ret_blk,
    ret_blk_pos,
    pop,
    restart_ok,
    cmd_accept,
    wr_req,
    wr_overflow,
    wr_addr,
    wr_data,
    rd_req,
    rd_addr,
    rd_n,
    rd_bnd,
    rd_blk,
    rd_blk_pos,
    head_sample,
    head_flags,
    out_seq,
    ready,
    epoch,
    wr_seq,
    backlog,
    capture_done,
    overflow,
    drained,
    capture_valid,
    ring_first,
    cap_last_word
);
  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  parameter UNIT_LOG2 = TKD_RING_UNIT_LOG2;
  parameter CAP_WORDS_LOG2 = UNIT_LOG2 + 1;
  localparam ADDR_W = TKD_CAP_BASE_W + UNIT_LOG2;
  localparam LAG_W = TKD_CAP_QUOTA_W + UNIT_LOG2;
  localparam CAPW_W = CAP_WORDS_LOG2 + 2;
  localparam SMP_PER_WORD = TKD_CAP_WORD_SMP;
  localparam STAGE_W = (SMP_PER_WORD - 1) * TKD_CPX_W;
  localparam FIFO_PTR_W = TKD_CAP_FIFO_LOG2;
  localparam CREDIT_W = TKD_CAP_CREDIT_W;
  localparam [CREDIT_W-1:0] CREDIT_WORD = 5'd8;
  localparam [CREDIT_W:0] CREDIT_ISSUE_MAX = 6'd8;
  localparam [TKD_SEQ_W-1:0] SEQ_WORD = SMP_PER_WORD;
  localparam SEQ_LOW_W = 4;
  localparam SEQ_HIGH_W = TKD_SEQ_W - SEQ_LOW_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TKD_LS_W-1:0] in_data;
  input wire cmd_valid;
  input wire [TKD_CAP_OP_W-1:0] cmd_op;
  input wire [TKD_EPOCH_W-1:0] cmd_epoch;
  input wire [TKD_EPOCH_W-1:0] cmd_tune_epoch;
  input wire [TKD_SEQ_W-1:0] cmd_index;
  input wire [TKD_SEQ_W-1:0] cmd_anchor;
  input wire [TKD_CLEN_W-1:0] cmd_clen;
  input wire [TKD_CAP_KIND_W-1:0] cmd_kind;
  input wire [TKD_CAP_BASE_W-1:0] ring_base;
  input wire [TKD_CAP_QUOTA_W-1:0] ring_quota;
  input wire wr_grant;
  input wire rd_grant;
  input wire ana_release;
  input wire ret_valid;
  input wire [TKD_EPOCH_W-1:0] ret_epoch;
  input wire [TKD_CAP_WORD_W-1:0] ret_data;
  input wire [3:0] ret_n;
  input wire ret_bnd;
  input wire ret_blk;
  input wire [2:0] ret_blk_pos;
  input wire pop;
  output wire restart_ok;
  output wire cmd_accept;
  output wire wr_req;
  output wire wr_overflow;
  output reg [ADDR_W-1:0] wr_addr;
  output reg [TKD_CAP_WORD_W-1:0] wr_data;
  output wire rd_req;
  output reg [ADDR_W-1:0] rd_addr;
  output wire [3:0] rd_n;
  output wire rd_bnd;
  output wire rd_blk;
  output wire [2:0] rd_blk_pos;
  output wire [TKD_CPX_W-1:0] head_sample;
  output wire [TKD_DS_FLAG_W-1:0] head_flags;
  output reg [TKD_SEQ_W-1:0] out_seq;
  output reg ready;
  output reg [TKD_EPOCH_W-1:0] epoch;
  output reg [TKD_SEQ_W-1:0] wr_seq;
  output reg [TKD_CAP_BACKLOG_W-1:0] backlog;
  output reg capture_done;
  output reg overflow;
  output reg drained;
  output reg capture_valid;
  output wire [ADDR_W-1:0] ring_first;
  output reg [CAPW_W-1:0] cap_last_word;

  // lane registers
  reg [TKD_CAP_PHASE_W-1:0] phase;
  reg cap_held;
  reg [CREDIT_W-1:0] inflight;
  reg [FIFO_PTR_W-1:0] fifo_wr_ptr;
  reg [FIFO_PTR_W:0] fifo_count;
  reg [SEQ_HIGH_W-1:0] out_seq_high_next;
  reg [TKD_EPOCH_W-1:0] tune_epoch;
  reg [TKD_SEQ_W-1:0] cap_start;
  reg [TKD_SEQ_W-1:0] anchor;
  reg cap_started;
  reg [CAPW_W-1:0] cap_words;
  reg cap_in_ring;
  reg [STAGE_W-1:0] stage;
  reg [2:0] stage_count;
  reg wbuf_valid;
  reg wbuf_cap;
  reg wbuf_cap_last;
  reg [TKD_SEQ_W-1:0] wr_top;
  reg [TKD_SEQ_W-1:0] wr_top_next;
  reg [TKD_SEQ_W-1:0] acc_seq;
  reg rd_en;
  reg [TKD_SEQ_W-1:0] rd_seq;
  reg [2:0] rd_off;
  reg [LAG_W-1:0] rd_lag;
  reg [LAG_W-1:0] ring_space;
  reg wr_in_capture;
  reg bnd_valid;
  reg [TKD_CAP_KIND_W-1:0] bnd_kind;
  reg [TKD_SEQ_W-1:0] bnd_seq;
  reg [TKD_SEQ_W-1:0] bnd_raw;
  reg [3:0] bnd_pend;
  reg bnd_le_top;
  reg blk_valid;
  reg [TKD_SEQ_W-1:0] blk_raw;
  reg [3:0] blk_pend;
  reg paused;
  reg ended;
  reg drain_done;
  reg [FIFO_PTR_W-1:0] fifo_rd_ptr;
  reg [TKD_SEQ_W-1:0] backlog_diff;
  reg [LAG_W-1:0] ring_last;
  reg [ADDR_W-1:0] cap_end;
  reg [ADDR_W:0] cap_end_last;

  reg [TKD_CPX_W-1:0] fifo_iq[0:TKD_CAP_FIFO_DEPTH-1];
  reg [TKD_CAP_FIFO_DEPTH-1:0] fifo_bnd;
  reg [TKD_CAP_FIFO_DEPTH-1:0] fifo_blk;

  // ring geometry
  assign ring_first = {ring_base, {UNIT_LOG2{1'b0}}};
  wire [LAG_W-1:0] ring_words = {ring_quota, {UNIT_LOG2{1'b0}}};
  wire [CAPW_W:0] cap_word_count = {1'b0, cap_last_word} + 1'b1;
  wire [LAG_W-1:0] ring_end_word = {1'b0, ring_first} + ring_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_last <= {LAG_W{1'b0}};
      cap_end   <= {ADDR_W{1'b0}};
      cap_end_last <= {(ADDR_W + 1) {1'b0}};
    end else begin
      ring_last <= ring_end_word - 1'b1;
      cap_end   <= ring_first + {{(ADDR_W - CAPW_W - 1) {1'b0}}, cap_word_count};
      cap_end_last <= {1'b0, ring_first} + {{(ADDR_W + 1 - CAPW_W) {1'b0}}, cap_last_word};
    end
  end

  // command decode
  wire cmd_restart = cmd_valid && cmd_op == TKD_CAP_OP_RESTART;
  wire cmd_demod = cmd_valid && cmd_op == TKD_CAP_OP_DEMOD;
  wire cmd_bnd = cmd_valid && cmd_op == TKD_CAP_OP_BND;
  wire cmd_blk = cmd_valid && cmd_op == TKD_CAP_OP_BLOCK;
  wire cmd_resume = cmd_valid && cmd_op == TKD_CAP_OP_RESUME;
  wire cmd_end = cmd_valid && cmd_op == TKD_CAP_OP_END;
  wire cmd_reset = cmd_valid && cmd_op == TKD_CAP_OP_RESET;

  wire phase_idle = phase == TKD_CAP_PHASE_IDLE;
  wire phase_capture = phase == TKD_CAP_PHASE_CAPTURE;
  wire phase_skip = phase == TKD_CAP_PHASE_SKIP;
  wire phase_run = phase == TKD_CAP_PHASE_RUN;
  wire phase_stop = phase == TKD_CAP_PHASE_STOP;
  wire phase_reset = phase == TKD_CAP_PHASE_RESET;

  assign restart_ok = phase_idle || ((phase_stop || phase_reset) && drain_done);
  wire restart_take = cmd_restart && restart_ok;
  wire demod_take = cmd_demod && (phase_skip || phase_run) && capture_valid && !cap_held;
  wire resume_take = cmd_resume && paused && !phase_stop;
  wire end_take = cmd_end && (phase_capture || phase_skip || phase_run) && !rd_en;
  wire lane_new = restart_take || cmd_reset;

  // sample arrival
  wire [TKD_EPOCH_W-1:0] in_epoch = in_data[TKD_LS_EPOCH_LSB+:TKD_EPOCH_W];
  wire [TKD_SEQ_W-1:0] in_seq = in_data[TKD_LS_SEQ_LSB+:TKD_SEQ_W];
  wire [TKD_CPX_W-1:0] in_iq = in_data[TKD_LS_I_LSB+:TKD_CPX_W];
  wire in_tuned = in_valid && in_epoch == tune_epoch;
  wire [TKD_SEQ_W-1:0] in_seq_next = in_seq + 1'b1;
  wire [TKD_SEQ_W-1:0] in_from_start = in_seq - cap_start;
  wire in_capture = phase_capture && in_tuned && (cap_started || !in_from_start[TKD_SEQ_W-1]);
  wire in_anchor = phase_skip && in_tuned && in_seq == anchor;
  wire in_run = phase_run && in_tuned;
  wire in_take = in_capture || in_anchor || in_run;
  wire in_word = in_take && stage_count == 3'd7;
  wire in_cap_end = in_capture && in_word && cap_words == cap_last_word;

  // sram write of the write buffer
  assign wr_req = wbuf_valid;
  assign wr_overflow = wbuf_valid && !wbuf_cap &&
      (ring_space == 0 || (cap_held && cap_in_ring && wr_in_capture));
  wire wr_write = wr_grant && !wr_overflow;
  wire wr_ovf_now = wr_grant && wr_overflow;
  wire wr_post = wr_write && !wbuf_cap;
  wire wr_wrap = {1'b0, wr_addr} == ring_last;
  wire [ADDR_W-1:0] wr_addr_next = wr_wrap ? ring_first : wr_addr + 1'b1;

  // demod read request
  wire [3:0] rd_room = 4'd8 - {1'b0, rd_off};
  wire [4:0] bnd_limit = {1'b0, rd_room} + {1'b0, bnd_pend};
  wire [3:0] bnd_eff = bnd_raw[3:0] - bnd_pend;
  wire bnd_near = bnd_valid && bnd_raw[TKD_SEQ_W-1:5] == 0 && bnd_raw[4:0] <= bnd_limit;
  wire [4:0] blk_eff = blk_raw[4:0] - {1'b0, blk_pend};
  wire [CREDIT_W:0] credit_used = {1'b0, fifo_count} + {1'b0, inflight};
  assign rd_n = bnd_near ? bnd_eff : rd_room;
  assign rd_bnd = bnd_near;
  assign rd_blk = blk_valid && blk_raw[TKD_SEQ_W-1:5] == 0 && blk_eff < {1'b0, rd_n};
  assign rd_blk_pos = blk_eff[2:0];
  assign rd_req = rd_en && !paused && !ended && rd_lag != 0 && credit_used <= CREDIT_ISSUE_MAX &&
      (phase_run || phase_stop);
  wire [3:0] rd_end_off = {1'b0, rd_off} + rd_n;
  wire rd_cross = rd_end_off[3];
  wire [ADDR_W-1:0] rd_addr_next = ({1'b0, rd_addr} == ring_last) ? ring_first : rd_addr + 1'b1;
  wire rd_at_end = rd_grant && rd_bnd && bnd_kind == TKD_CAP_KIND_END;

  // boundary and block checks against the pointer after this cycle's request
  wire [3:0] rd_n_now = rd_grant ? rd_n : 4'd0;
  wire [TKD_SEQ_W-1:0] cmd_dist = cmd_index - rd_seq;
  wire dist_high = cmd_dist[TKD_SEQ_W-2:4] != 0;
  wire dist_gt = !cmd_dist[TKD_SEQ_W-1] && (dist_high || cmd_dist[3:0] > rd_n_now);
  wire dist_ge = !cmd_dist[TKD_SEQ_W-1] && (dist_high || cmd_dist[3:0] >= rd_n_now);
  wire bnd_take = cmd_bnd && phase_run && !bnd_valid && dist_gt && !wr_ovf_now && !rd_at_end;
  wire blk_take = cmd_blk && phase_run && !blk_valid && dist_ge && !wr_ovf_now && !rd_at_end;
  assign cmd_accept = cmd_bnd ? bnd_take : blk_take;

  wire [TKD_SEQ_W-1:0] top_less_cmd = wr_top - cmd_index;
  wire [TKD_SEQ_W-1:0] top_next_less_cmd = wr_top_next - cmd_index;
  wire [TKD_SEQ_W-1:0] top_next_less_bnd = wr_top_next - bnd_seq;
  wire [TKD_SEQ_W-1:0] lag_samples = {{(TKD_SEQ_W - LAG_W - 3) {1'b0}}, rd_lag, 3'b000} -
      {{(TKD_SEQ_W - 3) {1'b0}}, rd_off};

  // prefetch fifo
  wire push = ret_valid && ret_epoch == epoch;
  wire [FIFO_PTR_W:0] push_count = push ? {1'b0, ret_n} : {(FIFO_PTR_W + 1) {1'b0}};
  wire [FIFO_PTR_W:0] fifo_count_next = lane_new ? {(FIFO_PTR_W + 1) {1'b0}} :
      fifo_count + push_count - {{FIFO_PTR_W{1'b0}}, pop};
  wire out_seq_carry = &out_seq[SEQ_LOW_W-1:0];
  assign head_sample = fifo_iq[fifo_rd_ptr];
  assign head_flags = {fifo_blk[fifo_rd_ptr], fifo_bnd[fifo_rd_ptr]};

  wire drain_now = !drain_done && phase_stop && ended && fifo_count == 0 && inflight == 0;

  // lane control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= TKD_CAP_PHASE_IDLE;
      epoch <= {TKD_EPOCH_W{1'b0}};
      tune_epoch <= {TKD_EPOCH_W{1'b0}};
      cap_start <= {TKD_SEQ_W{1'b0}};
      anchor <= {TKD_SEQ_W{1'b0}};
      cap_last_word <= {CAPW_W{1'b0}};
      cap_started <= 1'b0;
      cap_words <= {CAPW_W{1'b0}};
      capture_valid <= 1'b0;
      cap_held <= 1'b0;
      cap_in_ring <= 1'b0;
      stage_count <= 3'd0;
      wbuf_valid <= 1'b0;
      wbuf_cap <= 1'b0;
      wbuf_cap_last <= 1'b0;
      wr_seq <= {TKD_SEQ_W{1'b0}};
      wr_addr <= {ADDR_W{1'b0}};
      wr_top <= {TKD_SEQ_W{1'b0}};
      wr_top_next <= {TKD_SEQ_W{1'b0}};
      acc_seq <= {TKD_SEQ_W{1'b0}};
      rd_en <= 1'b0;
      rd_seq <= {TKD_SEQ_W{1'b0}};
      rd_off <= 3'd0;
      rd_addr <= {ADDR_W{1'b0}};
      rd_lag <= {LAG_W{1'b0}};
      ring_space <= {LAG_W{1'b0}};
      wr_in_capture <= 1'b0;
      inflight <= {CREDIT_W{1'b0}};
      bnd_valid <= 1'b0;
      bnd_kind <= TKD_CAP_KIND_COMMIT;
      bnd_seq <= {TKD_SEQ_W{1'b0}};
      bnd_raw <= {TKD_SEQ_W{1'b0}};
      bnd_pend <= 4'd0;
      bnd_le_top <= 1'b0;
      blk_valid <= 1'b0;
      blk_raw <= {TKD_SEQ_W{1'b0}};
      blk_pend <= 4'd0;
      paused <= 1'b0;
      ended <= 1'b0;
      drain_done <= 1'b1;
      fifo_wr_ptr <= {FIFO_PTR_W{1'b0}};
      fifo_rd_ptr <= {FIFO_PTR_W{1'b0}};
      fifo_count <= {(FIFO_PTR_W + 1) {1'b0}};
      ready <= 1'b0;
      out_seq <= {TKD_SEQ_W{1'b0}};
      capture_done <= 1'b0;
      overflow <= 1'b0;
      drained <= 1'b0;
    end else begin
      capture_done <= 1'b0;
      overflow <= 1'b0;
      drained <= 1'b0;

      // boundary and block distances from rd_seq take the length of a read one cycle late,
      // which keeps a single 32-bit subtract on every path
      bnd_raw <= bnd_raw - {{(TKD_SEQ_W - 4) {1'b0}}, bnd_pend};
      bnd_pend <= rd_n_now;
      blk_raw <= blk_raw - {{(TKD_SEQ_W - 4) {1'b0}}, blk_pend};
      blk_pend <= rd_n_now;

      // sample arrival
      if (in_tuned) begin
        wr_seq <= in_seq_next;
      end
      if (in_capture && !cap_started) begin
        cap_started <= 1'b1;
        wr_addr <= ring_first;
        wr_in_capture <= 1'b1;
      end
      if (in_anchor) begin
        phase <= TKD_CAP_PHASE_RUN;
        rd_addr <= cap_end;
        ring_space <= ring_words;
      end
      if (in_run || in_anchor) begin
        acc_seq <= in_seq_next;
      end
      if (in_take) begin
        stage_count <= stage_count + 1'b1;
      end
      if (in_word) begin
        wbuf_valid <= 1'b1;
        wbuf_cap <= in_capture;
        wbuf_cap_last <= in_cap_end;
        if (in_capture) begin
          cap_words <= cap_words + 1'b1;
        end
      end else if (wr_write) begin
        wbuf_valid <= 1'b0;
      end
      if (in_cap_end) begin
        phase <= TKD_CAP_PHASE_SKIP;
      end

      // sram write
      if (wr_write) begin
        wr_addr <= wr_addr_next;
        if (wr_wrap) begin
          wr_in_capture <= 1'b1;
        end else if ({1'b0, wr_addr} == cap_end_last) begin
          wr_in_capture <= 1'b0;
        end
        if (wbuf_cap && wbuf_cap_last) begin
          capture_done <= 1'b1;
          capture_valid <= 1'b1;
          cap_held <= 1'b1;
          cap_in_ring <= 1'b1;
        end
        if (wr_post) begin
          wr_top <= wr_top_next;
          wr_top_next <= wr_top_next + SEQ_WORD;
          rd_lag <= rd_lag + 1'b1;
          ring_space <= ring_space - 1'b1;
          if (wr_in_capture) begin
            cap_in_ring <= 1'b0;
          end
          if (bnd_valid && !top_next_less_bnd[TKD_SEQ_W-1]) begin
            bnd_le_top <= 1'b1;
          end
        end
      end
      if (ana_release) begin
        cap_held <= 1'b0;
      end

      // overflow ends the burst at its last intact sample
      if (wr_ovf_now) begin
        overflow <= 1'b1;
        phase <= TKD_CAP_PHASE_STOP;
        wbuf_valid <= 1'b0;
        stage_count <= 3'd0;
        acc_seq <= wr_top;
        if (!rd_en) begin
          ended <= 1'b1;
          drained <= 1'b1;
          drain_done <= 1'b1;
        end else if (bnd_valid && bnd_le_top) begin
          bnd_kind <= TKD_CAP_KIND_END;
          if (paused) begin
            ended <= 1'b1;
          end
        end else begin
          bnd_valid <= 1'b1;
          bnd_kind <= TKD_CAP_KIND_END;
          bnd_seq <= wr_top;
          bnd_raw <= lag_samples;
          bnd_pend <= 4'd0;
          bnd_le_top <= 1'b1;
        end
      end

      // demod read
      if (rd_grant) begin
        rd_seq <= rd_seq + {{(TKD_SEQ_W - 4) {1'b0}}, rd_n};
        rd_off <= rd_end_off[2:0];
        if (rd_cross) begin
          rd_addr <= rd_addr_next;
          rd_lag <= rd_lag - 1'b1;
          ring_space <= ring_space + 1'b1;
        end
        if (rd_blk) begin
          blk_valid <= 1'b0;
        end
        if (rd_bnd) begin
          case (bnd_kind)
            TKD_CAP_KIND_PAUSE: paused <= 1'b1;
            TKD_CAP_KIND_END: ended <= 1'b1;
            default: bnd_valid <= 1'b0;
          endcase
        end
      end
      if (rd_at_end) begin
        phase <= TKD_CAP_PHASE_STOP;
        wbuf_valid <= 1'b0;
        stage_count <= 3'd0;
        acc_seq <= bnd_seq;
      end

      // credit and fifo
      inflight <= inflight + (rd_grant ? CREDIT_WORD : 5'd0) - (push ? CREDIT_WORD : 5'd0);
      fifo_count <= fifo_count_next;
      ready <= fifo_count_next != 0;
      if (push) begin
        fifo_wr_ptr <= fifo_wr_ptr + ret_n;
      end
      if (pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
        out_seq[SEQ_LOW_W-1:0] <= out_seq[SEQ_LOW_W-1:0] + 1'b1;
        if (out_seq_carry) begin
          out_seq[TKD_SEQ_W-1:SEQ_LOW_W] <= out_seq_high_next;
        end
      end

      // drained once the reader has stopped and the fifo is empty
      if (drain_now) begin
        drained <= 1'b1;
        drain_done <= 1'b1;
      end

      // commands
      if (demod_take) begin
        rd_en <= 1'b1;
      end
      if (bnd_take) begin
        bnd_valid <= 1'b1;
        bnd_kind <= cmd_kind;
        bnd_seq <= cmd_index;
        bnd_raw <= cmd_dist;
        bnd_pend <= rd_n_now;
        bnd_le_top <= wr_post ? !top_next_less_cmd[TKD_SEQ_W-1] : !top_less_cmd[TKD_SEQ_W-1];
      end
      if (blk_take) begin
        blk_valid <= 1'b1;
        blk_raw <= cmd_dist;
        blk_pend <= rd_n_now;
      end
      if (resume_take) begin
        paused <= 1'b0;
        bnd_valid <= 1'b0;
      end
      if (end_take) begin
        phase <= TKD_CAP_PHASE_STOP;
        ended <= 1'b1;
        wbuf_valid <= 1'b0;
        stage_count <= 3'd0;
        drained <= 1'b1;
        drain_done <= 1'b1;
      end
      if (phase_reset) begin
        phase <= TKD_CAP_PHASE_IDLE;
      end

      // restart and reset clear the lane
      if (lane_new) begin
        epoch <= cmd_epoch;
        capture_done <= 1'b0;
        overflow <= 1'b0;
        cap_started <= 1'b0;
        cap_words <= {CAPW_W{1'b0}};
        capture_valid <= 1'b0;
        cap_held <= 1'b0;
        cap_in_ring <= 1'b0;
        stage_count <= 3'd0;
        wbuf_valid <= 1'b0;
        rd_en <= 1'b0;
        rd_off <= 3'd0;
        rd_lag <= {LAG_W{1'b0}};
        inflight <= {CREDIT_W{1'b0}};
        bnd_valid <= 1'b0;
        blk_valid <= 1'b0;
        paused <= 1'b0;
        fifo_wr_ptr <= {FIFO_PTR_W{1'b0}};
        fifo_rd_ptr <= {FIFO_PTR_W{1'b0}};
      end
      if (restart_take) begin
        phase <= TKD_CAP_PHASE_CAPTURE;
        tune_epoch <= cmd_tune_epoch;
        cap_start <= cmd_index;
        anchor <= cmd_anchor;
        cap_last_word <= {CAPW_W{1'b1}} >> (2'd2 - (cmd_clen == 2'd3 ? 2'd2 : cmd_clen));
        wr_seq <= cmd_index;
        wr_top <= cmd_anchor;
        wr_top_next <= cmd_anchor + SEQ_WORD;
        acc_seq <= cmd_anchor;
        rd_seq <= cmd_anchor;
        out_seq <= cmd_anchor;
        ended <= 1'b0;
        drain_done <= 1'b0;
        drained <= 1'b0;
      end
      if (cmd_reset) begin
        phase <= TKD_CAP_PHASE_RESET;
        ended <= 1'b1;
        drained <= 1'b1;
        drain_done <= 1'b1;
        // a pop in this cycle must not leave the backlog negative
        acc_seq <= out_seq;
        out_seq <= out_seq;
      end
    end
  end

  // staging register and write buffer
  always @(posedge clk) begin
    if (in_take && !in_word) begin
      stage[stage_count*TKD_CPX_W+:TKD_CPX_W] <= in_iq;
    end
    if (in_word) begin
      wr_data <= {in_iq, stage};
    end
  end

  // prefetch fifo storage, sample k of a word goes to a slot k or k + 8
  genvar slot;
  generate
    for (slot = 0; slot < TKD_CAP_FIFO_DEPTH; slot = slot + 1) begin : g_slot
      wire [FIFO_PTR_W-1:0] slot_index = slot;
      wire [FIFO_PTR_W-1:0] slot_offset = slot_index - fifo_wr_ptr;
      wire slot_write = push && {1'b0, slot_offset} < {1'b0, ret_n};

      always @(posedge clk) begin
        if (slot_write) begin
          fifo_iq[slot] <= ret_data[(slot%SMP_PER_WORD)*TKD_CPX_W+:TKD_CPX_W];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fifo_bnd[slot] <= 1'b0;
          fifo_blk[slot] <= 1'b0;
        end else if (slot_write) begin
          fifo_bnd[slot] <= ret_bnd && {1'b0, slot_offset} == ret_n - 1'b1;
          fifo_blk[slot] <= ret_blk && slot_offset == {1'b0, ret_blk_pos};
        end
      end
    end
  endgenerate

  // The pop arrives late in the cycle, so the upper part of out_seq takes a sum formed from
  // registers a cycle before. The sum is stale only in the cycle after the upper part changes,
  // when the lower part is zero or a restart has loaded the sum with the anchor.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_seq_high_next <= {{(SEQ_HIGH_W - 1) {1'b0}}, 1'b1};
    end else if (restart_take) begin
      out_seq_high_next <= cmd_anchor[TKD_SEQ_W-1:SEQ_LOW_W] + 1'b1;
    end else begin
      out_seq_high_next <= out_seq[TKD_SEQ_W-1:SEQ_LOW_W] + 1'b1;
    end
  end

  // backlog, two stages
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_diff <= {TKD_SEQ_W{1'b0}};
      backlog <= {TKD_CAP_BACKLOG_W{1'b0}};
    end else begin
      backlog_diff <= acc_seq - out_seq;
      backlog <= backlog_diff[TKD_SEQ_W-1:TKD_CAP_BACKLOG_W] != 0 ?
          {TKD_CAP_BACKLOG_W{1'b1}} : backlog_diff[TKD_CAP_BACKLOG_W-1:0];
    end
  end

endmodule
