module tkd_cyc (
    clk,
    rst_n,
    sch_cyc_job_valid,
    cyc_sch_job_ready,
    sch_cyc_job,
    sch_cyc_abort,
    cyc_sch_valid,
    cyc_sch_result,
    cap_cyc_valid,
    cap_cyc_data,
    cap_cyc_first,
    cap_cyc_last,
    cap_cyc_lane,
    cap_cyc_epoch,
    cyc_cap_next,
    reg_cyc_rate_th,
    reg_cyc_hint_th,
    cyc_recip_req,
    cyc_recip_x,
    cyc_recip_tag,
    recip_cyc_ack,
    recip_cyc_valid,
    recip_cyc_tag,
    recip_cyc_zero,
    recip_cyc_mant,
    recip_cyc_exp
);

  `include "tkd_defs.vh"
  `include "tkd_pipe_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam POWER_LAT = 5;
  localparam PAIR_W = 2 * TKD_CPX_W;
  localparam Q_RATE = 0;
  localparam Q_X2 = 1;
  localparam Q_X4 = 2;
  localparam Q_X8 = 3;

  input wire clk;
  input wire rst_n;
  input wire sch_cyc_job_valid;
  output wire cyc_sch_job_ready;
  input wire [TKD_CYJ_W-1:0] sch_cyc_job;
  input wire sch_cyc_abort;
  output reg cyc_sch_valid;
  output reg [TKD_CYR_W-1:0] cyc_sch_result;
  input wire cap_cyc_valid;
  input wire [PAIR_W-1:0] cap_cyc_data;
  input wire cap_cyc_first;
  input wire cap_cyc_last;
  input wire [TKD_LANE_W-1:0] cap_cyc_lane;
  input wire [TKD_EPOCH_W-1:0] cap_cyc_epoch;
  output wire cyc_cap_next;
  input wire [15:0] reg_cyc_rate_th;
  input wire [15:0] reg_cyc_hint_th;
  output wire cyc_recip_req;
  output wire [CYC_RECIP_IN_W-1:0] cyc_recip_x;
  output wire [CYC_RECIP_TAG_W-1:0] cyc_recip_tag;
  input wire recip_cyc_ack;
  input wire recip_cyc_valid;
  input wire [CYC_RECIP_TAG_W-1:0] recip_cyc_tag;
  input wire recip_cyc_zero;
  input wire [15:0] recip_cyc_mant;
  input wire [5:0] recip_cyc_exp;

  integer stage;

  // job
  reg job_run;
  reg job_tag;
  reg [TKD_LANE_W-1:0] job_lane;
  reg [TKD_EPOCH_W-1:0] job_epoch;
  reg [TKD_CLEN_W-1:0] job_clen;
  reg [TKD_DCODE_W-1:0] job_dcode;
  reg [TKD_CYJ_BW_W-1:0] job_bw;
  reg [15:0] job_rate_th;
  reg [15:0] job_hint_th;

  wire job_take = sch_cyc_job_valid && !job_run;
  wire abort_take = sch_cyc_abort && job_run;
  wire job_clear = job_take || abort_take;
  wire job_finish;

  assign cyc_sch_job_ready = !job_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_run <= 1'b0;
      job_tag <= 1'b0;
    end else if (job_take) begin
      job_run <= 1'b1;
      job_tag <= !job_tag;
    end else if (abort_take || job_finish) begin
      job_run <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      job_lane    <= sch_cyc_job[TKD_CYJ_LANE_LSB+:TKD_LANE_W];
      job_epoch   <= sch_cyc_job[TKD_CYJ_EPOCH_LSB+:TKD_EPOCH_W];
      job_clen    <= sch_cyc_job[TKD_CYJ_CLEN_LSB+:TKD_CLEN_W];
      job_dcode   <= sch_cyc_job[TKD_CYJ_DCODE_LSB+:TKD_DCODE_W];
      job_bw      <= sch_cyc_job[TKD_CYJ_BW_LSB+:TKD_CYJ_BW_W];
      job_rate_th <= reg_cyc_rate_th;
      job_hint_th <= reg_cyc_hint_th;
    end
  end

  // windows from the occupied bandwidth and the centroid
  wire [CYC_HALF_W-1:0] rate_lo;
  wire [CYC_HALF_W-1:0] rate_hi;
  wire rate_empty;
  wire rate_sps;
  wire rate_clamped;
  wire [CYC_HALF_W-1:0] line_half;
  wire [CYC_BIN_W-1:0] line_span;
  wire [CYC_IDX_W-1:0] line_start[0:2];

  // capture input and the head of the pipe
  wire recv_match;
  wire fifo_pop;
  wire fifo_full;
  wire head_wait;
  wire feed_valid;
  wire [CYC_TAG_W-1:0] feed_tag;
  wire feed_pad;
  wire feed_mark;
  wire feed_lag_last;
  wire [PAIR_W-1:0] feed_data;

  tkd_cyc_input u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job_clear),
      .job_run      (job_run),
      .job_lane     (job_lane),
      .job_epoch    (job_epoch),
      .job_clen     (job_clen),
      .cap_cyc_valid(cap_cyc_valid),
      .cap_cyc_data (cap_cyc_data),
      .cap_cyc_first(cap_cyc_first),
      .cap_cyc_lane (cap_cyc_lane),
      .cap_cyc_epoch(cap_cyc_epoch),
      .cyc_cap_next (cyc_cap_next),
      .feed_valid   (feed_valid),
      .feed_tag     (feed_tag),
      .feed_pad     (feed_pad),
      .feed_mark    (feed_mark),
      .feed_lag_last(feed_lag_last),
      .feed_data    (feed_data),
      .recv_match   (recv_match),
      .fifo_pop     (fifo_pop),
      .fifo_full    (fifo_full),
      .head_wait    (head_wait)
  );

  // lag-one sum and centroid angle
  wire lag_valid;
  wire [CYC_R1_W-1:0] lag_re;
  wire [CYC_R1_W-1:0] lag_im;
  wire angle_valid;
  wire [15:0] angle;

  tkd_cyc_lag u_lag (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (feed_valid && feed_tag == CYC_TAG_PASS1 && !feed_pad),
      .in_last  (feed_lag_last),
      .in_data  (feed_data),
      .out_valid(lag_valid),
      .out_re   (lag_re),
      .out_im   (lag_im)
  );

  tkd_cyc_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (lag_valid),
      .in_re    (lag_re),
      .in_im    (lag_im),
      .out_valid(angle_valid),
      .out_angle(angle)
  );

  tkd_cyc_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_clear),
      .job_run     (job_run),
      .job_bw      (job_bw),
      .job_dcode   (job_dcode),
      .angle       (angle),
      .angle_valid (angle_valid),
      .rate_lo     (rate_lo),
      .rate_hi     (rate_hi),
      .rate_empty  (rate_empty),
      .rate_sps    (rate_sps),
      .rate_clamped(rate_clamped),
      .line_half   (line_half),
      .line_span   (line_span),
      .line_start0 (line_start[0]),
      .line_start1 (line_start[1]),
      .line_start2 (line_start[2])
  );

  // prefilter and power generator
  wire filt_valid;
  wire [CYC_TAG_W-1:0] filt_tag;
  wire filt_mark;
  wire [PAIR_W-1:0] filt_data;

  tkd_cyc_prefilter u_prefilter (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (feed_valid),
      .in_tag   (feed_tag),
      .in_pad   (feed_pad),
      .in_mark  (feed_mark),
      .in_data  (feed_data),
      .out_valid(filt_valid),
      .out_tag  (filt_tag),
      .out_mark (filt_mark),
      .out_data (filt_data)
  );

  wire [CYC_K_W-1:0] gen_k;
  wire gen_k_valid;
  wire gen_valid;
  wire gen_first;
  wire [PAIR_W-1:0] gen_a;
  wire [PAIR_W-1:0] gen_b;

  tkd_cyc_gen u_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .clen       (job_clen),
      .in_valid   (filt_valid),
      .in_tag     (filt_tag),
      .in_mark    (filt_mark),
      .in_data    (filt_data),
      .gen_k      (gen_k),
      .gen_k_valid(gen_k_valid),
      .out_valid  (gen_valid),
      .out_first  (gen_first),
      .out_a      (gen_a),
      .out_b      (gen_b)
  );

  // fft cores, A takes |x|^2 then x^4, B takes x^2 then x^8
  wire core_valid[0:1];
  wire core_first[0:1];
  wire core_last[0:1];
  wire [CYC_HALF_W-1:0] core_bin[0:1];
  wire [CYC_FFT_W-1:0] core_re0[0:1];
  wire [CYC_FFT_W-1:0] core_im0[0:1];
  wire [CYC_FFT_W-1:0] core_re1[0:1];
  wire [CYC_FFT_W-1:0] core_im1[0:1];
  reg core_fed;

  // an aborted job can still have bins leaving the cores, so bins count only
  // after the first input of the running job, whose in_first resyncs them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_fed <= 1'b0;
    end else if (job_clear) begin
      core_fed <= 1'b0;
    end else if (gen_valid && gen_first) begin
      core_fed <= 1'b1;
    end
  end

  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_core
      wire [PAIR_W-1:0] core_in = (core == 0) ? gen_a : gen_b;

      tkd_fft_sdf2 #(
          .LOG2N     (TKD_CYC_LOG2N),
          .IN_W      (CYC_SMP_W),
          .OUT_W     (CYC_FFT_W),
          .TW_W      (16),
          .SHIFT_MASK(CYC_SHIFT_MASK)
      ) u_fft (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (gen_valid),
          .in_first (gen_first),
          .in0_re   (core_in[0+:CYC_SMP_W]),
          .in0_im   (core_in[CYC_SMP_W+:CYC_SMP_W]),
          .in1_re   (core_in[TKD_CPX_W+:CYC_SMP_W]),
          .in1_im   (core_in[TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W]),
          .out_valid(core_valid[core]),
          .out_first(core_first[core]),
          .out_last (core_last[core]),
          .out_bin  (core_bin[core]),
          .out0_re  (core_re0[core]),
          .out0_im  (core_im0[core]),
          .out1_re  (core_re1[core]),
          .out1_im  (core_im1[core])
      );
    end
  endgenerate

  // bin powers, with the frame control delayed alongside
  wire [CYC_POW_W-1:0] bin_power0[0:1];
  wire [CYC_POW_W-1:0] bin_power1[0:1];
  reg [POWER_LAT-1:0] bin_valid[0:1];
  reg [POWER_LAT-1:0] bin_last[0:1];
  reg [CYC_HALF_W-1:0] bin_index[0:1][0:POWER_LAT-1];
  wire bin_unused = core_first[0] ^ core_first[1];

  generate
    for (core = 0; core < 2; core = core + 1) begin : g_power
      tkd_cyc_bin_power u_power0 (
          .clk      (clk),
          .in_re    (core_re0[core]),
          .in_im    (core_im0[core]),
          .out_power(bin_power0[core])
      );

      tkd_cyc_bin_power u_power1 (
          .clk      (clk),
          .in_re    (core_re1[core]),
          .in_im    (core_im1[core]),
          .out_power(bin_power1[core])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bin_valid[core] <= {POWER_LAT{1'b0}};
          bin_last[core]  <= {POWER_LAT{1'b0}};
        end else if (job_clear) begin
          bin_valid[core] <= {POWER_LAT{1'b0}};
          bin_last[core]  <= {POWER_LAT{1'b0}};
        end else begin
          bin_valid[core] <= {bin_valid[core][POWER_LAT-2:0], core_valid[core] && core_fed};
          bin_last[core]  <= {bin_last[core][POWER_LAT-2:0], core_valid[core] && core_fed && core_last[core]};
        end
      end

      always @(posedge clk) begin
        bin_index[core][0] <= core_bin[core];
        for (stage = 1; stage < POWER_LAT; stage = stage + 1) begin
          bin_index[core][stage] <= bin_index[core][stage-1];
        end
      end
    end
  endgenerate

  // spectrum store, bins 0 to 4095 of |x|^2
  reg store_frame_done;
  reg store_we;
  reg [CYC_HALF_W-1:0] store_waddr;
  reg [2*CYC_FFT_W-1:0] store_wdata;
  wire store_re;
  wire [CYC_HALF_W-1:0] store_raddr;
  wire [2*CYC_FFT_W-1:0] store_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_we         <= 1'b0;
      store_frame_done <= 1'b0;
    end else if (job_clear) begin
      store_we         <= 1'b0;
      store_frame_done <= 1'b0;
    end else begin
      store_we <= core_valid[0] && core_fed && !store_frame_done;
      if (core_valid[0] && core_fed && core_last[0]) begin
        store_frame_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    store_waddr <= core_bin[0];
    store_wdata <= {core_re0[0], core_im0[0]};
  end

  tkd_ram_1r1w #(
      .WIDTH(2 * CYC_FFT_W),
      .DEPTH(CYC_PAIRS)
  ) u_store (
      .clk  (clk),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata)
  );

  // peak searches
  wire search_done[0:1];
  wire search_frame[0:1];
  wire search_found[0:1];
  wire [CYC_POW_W-1:0] search_peak[0:1];
  wire [CYC_IDX_W-1:0] search_index[0:1];
  wire [CYC_SUM_W-1:0] search_sum[0:1];

  generate
    for (core = 0; core < 2; core = core + 1) begin : g_search
      tkd_cyc_search #(
          .FRAME0_RATE(core == 0 ? 1 : 0)
      ) u_search (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (job_clear),
          .in_valid  (bin_valid[core][POWER_LAT-1]),
          .in_last   (bin_last[core][POWER_LAT-1]),
          .in_bin    (bin_index[core][POWER_LAT-1]),
          .in_power0 (bin_power0[core]),
          .in_power1 (bin_power1[core]),
          .rate_lo   (rate_lo),
          .rate_hi   (rate_hi),
          .rate_empty(rate_empty),
          .win_span  (line_span),
          .win0_lo   (core == 0 ? line_start[1][CYC_BIN_W-1:0] : line_start[0][CYC_BIN_W-1:0]),
          .win0_start(core == 0 ? line_start[1] : line_start[0]),
          .win1_lo   (core == 0 ? line_start[1][CYC_BIN_W-1:0] : line_start[2][CYC_BIN_W-1:0]),
          .win1_start(core == 0 ? line_start[1] : line_start[2]),
          .done      (search_done[core]),
          .done_frame(search_frame[core]),
          .found     (search_found[core]),
          .peak_power(search_peak[core]),
          .peak_index(search_index[core]),
          .sum       (search_sum[core])
      );
    end
  endgenerate

  // rate peak, x^n peaks
  reg [CYC_POW_W-1:0] rate_peak;
  reg [CYC_HALF_W-1:0] rate_bin;
  reg rate_found;
  reg rate_known;
  reg [CYC_POW_W-1:0] line_peak[0:2];
  reg [CYC_SUM_W-1:0] line_sum[0:2];
  reg [CYC_IDX_W-1:0] line_bin[0:2];
  reg [2:0] line_known;
  wire rate_done = search_done[0] && !search_frame[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_known <= 1'b0;
      line_known <= 3'd0;
    end else if (job_clear) begin
      rate_known <= 1'b0;
      line_known <= 3'd0;
    end else begin
      if (rate_done) rate_known <= 1'b1;
      if (search_done[1] && !search_frame[1]) line_known[0] <= 1'b1;
      if (search_done[0] && search_frame[0]) line_known[1] <= 1'b1;
      if (search_done[1] && search_frame[1]) line_known[2] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rate_done) begin
      rate_peak  <= search_peak[0];
      rate_bin   <= search_index[0][CYC_HALF_W-1:0];
      rate_found <= search_found[0] && !rate_empty;
    end
    if (search_done[1] && !search_frame[1]) begin
      line_peak[0] <= search_peak[1];
      line_sum[0]  <= search_sum[1];
      line_bin[0]  <= search_index[1];
    end
    if (search_done[0] && search_frame[0]) begin
      line_peak[1] <= search_peak[0];
      line_sum[1]  <= search_sum[0];
      line_bin[1]  <= search_index[0];
    end
    if (search_done[1] && search_frame[1]) begin
      line_peak[2] <= search_peak[1];
      line_sum[2]  <= search_sum[1];
      line_bin[2]  <= search_index[1];
    end
  end

  // interpolation and local background
  wire interp_done;
  wire [TKD_NCO_W-1:0] interp_rate;
  wire [CYC_SUM_W-1:0] bg_sum;
  wire [7:0] bg_count;
  reg interp_start;
  reg interp_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_start <= 1'b0;
      interp_known <= 1'b0;
    end else if (job_clear) begin
      interp_start <= 1'b0;
      interp_known <= 1'b0;
    end else begin
      interp_start <= rate_done && search_found[0] && !rate_empty;
      if (interp_done || (rate_done && (!search_found[0] || rate_empty))) begin
        interp_known <= 1'b1;
      end
    end
  end

  tkd_cyc_interp u_interp (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .job_tag    (job_tag),
      .clen       (job_clen),
      .start      (interp_start),
      .peak_bin   (rate_bin),
      .store_re   (store_re),
      .store_raddr(store_raddr),
      .store_rdata(store_rdata),
      .recip_req  (cyc_recip_req),
      .recip_x    (cyc_recip_x),
      .recip_tag  (cyc_recip_tag),
      .recip_ack  (recip_cyc_ack),
      .recip_valid(recip_cyc_valid),
      .recip_rtag (recip_cyc_tag),
      .recip_zero (recip_cyc_zero),
      .recip_mant (recip_cyc_mant),
      .recip_exp  (recip_cyc_exp),
      .done       (interp_done),
      .rate       (interp_rate),
      .bg_sum     (bg_sum),
      .bg_count   (bg_count)
  );

  // line qualities, one request a cycle
  reg [3:0] qual_pending;
  reg [3:0] qual_known;
  reg [CYC_Q_W-1:0] qual_value[0:3];
  reg qual_issue;
  reg [1:0] qual_id;
  reg [CYC_POW_W-1:0] qual_peak;
  reg [CYC_SUM_W-1:0] qual_sum;
  reg [CYC_BIN_W-1:0] qual_count;
  wire qual_valid;
  wire [1:0] qual_out_id;
  wire [CYC_Q_W-1:0] qual_out;
  wire [1:0] qual_pick = qual_pending[0] ? 2'd0 : qual_pending[1] ? 2'd1 : qual_pending[2] ? 2'd2 : 2'd3;
  wire [3:0] qual_raise;

  assign qual_raise[Q_RATE] = interp_done;
  assign qual_raise[Q_X2] = search_done[1] && !search_frame[1];
  assign qual_raise[Q_X4] = search_done[0] && search_frame[0];
  assign qual_raise[Q_X8] = search_done[1] && search_frame[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_pending <= 4'd0;
      qual_known   <= 4'd0;
      qual_issue   <= 1'b0;
    end else if (job_clear) begin
      qual_pending <= 4'd0;
      qual_known   <= 4'd0;
      qual_issue   <= 1'b0;
    end else begin
      qual_issue   <= |qual_pending;
      qual_pending <= (qual_pending & ~((|qual_pending) ? (4'd1 << qual_pick) : 4'd0)) | qual_raise;
      if (rate_done && (!search_found[0] || rate_empty)) begin
        qual_known[Q_RATE] <= 1'b1;
      end
      if (qual_valid) begin
        qual_known[qual_out_id] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    qual_id <= qual_pick;
    case (qual_pick)
      2'd0: begin
        qual_peak  <= rate_peak;
        qual_sum   <= bg_sum;
        qual_count <= {5'd0, bg_count};
      end
      2'd1: begin
        qual_peak  <= line_peak[0];
        qual_sum   <= line_sum[0];
        qual_count <= {line_half, 1'b1};
      end
      2'd2: begin
        qual_peak  <= line_peak[1];
        qual_sum   <= line_sum[1];
        qual_count <= {line_half, 1'b1};
      end
      default: begin
        qual_peak  <= line_peak[2];
        qual_sum   <= line_sum[2];
        qual_count <= {line_half, 1'b1};
      end
    endcase
    if (qual_valid) begin
      qual_value[qual_out_id] <= qual_out;
    end
    if (rate_done && (!search_found[0] || rate_empty)) begin
      qual_value[Q_RATE] <= {CYC_Q_W{1'b0}};
    end
  end

  tkd_cyc_quality u_quality (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (job_clear),
      .in_valid   (qual_issue),
      .in_id      (qual_id),
      .in_peak    (qual_peak),
      .in_sum     (qual_sum),
      .in_count   (qual_count),
      .out_valid  (qual_valid),
      .out_id     (qual_out_id),
      .out_quality(qual_out)
  );

  // roll-off bank, 40 BW >= rate (43 + 2 b) for b = 0 .. 5
  reg [2:0] bank_step;
  reg bank_known;
  reg [TKD_NCO_W-1:0] bank_rate;
  reg [21:0] bank_low[0:CYC_BANK_RULES-1];
  reg [21:0] bank_high[0:CYC_BANK_RULES-1];
  reg [22:0] bank_top[0:CYC_BANK_RULES-1];
  reg [CYC_BANK_RULES-1:0] bank_rest;
  reg [17:0] bank_need[0:CYC_BANK_RULES-1];
  reg [CYC_BANK_RULES-1:0] bank_pass;
  reg [TKD_CYR_BANK_W-1:0] bank_count;
  reg [18:0] bank_bw40;
  wire [4:0] bank_shift = {2'd0, job_dcode} + 5'd6;
  integer rule;

  function [5:0] bank_factor;
    input [2:0] index;
    begin
      bank_factor = 6'd43 + {2'd0, index, 1'b0};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_step  <= 3'd0;
      bank_known <= 1'b0;
    end else if (job_clear) begin
      bank_step  <= 3'd0;
      bank_known <= 1'b0;
    end else begin
      if (interp_done) begin
        bank_step <= 3'd1;
      end else if (bank_step != 3'd0) begin
        bank_step <= (bank_step == 3'd5) ? 3'd0 : bank_step + 1'b1;
        if (bank_step == 3'd5) begin
          bank_known <= 1'b1;
        end
      end
      if (rate_done && (!search_found[0] || rate_empty)) begin
        bank_known <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (interp_done) begin
      bank_rate <= interp_rate;
    end
    bank_bw40 <= {1'b0, job_bw, 5'd0} + {3'd0, job_bw, 3'd0};
    for (rule = 0; rule < CYC_BANK_RULES; rule = rule + 1) begin
      case (bank_step)
        3'd1: begin
          bank_low[rule]  <= bank_rate[15:0] * bank_factor(rule[2:0]);
          bank_high[rule] <= bank_rate[31:16] * bank_factor(rule[2:0]);
        end
        3'd2: begin
          bank_top[rule]  <= {1'b0, bank_high[rule]} + {17'd0, bank_low[rule][21:16]};
          bank_rest[rule] <= bank_low[rule][15:0] != 16'd0;
        end
        3'd3: begin
          bank_need[rule] <= {1'b0, bank_top[rule][22:6] >> job_dcode};
          bank_rest[rule] <= bank_rest[rule] || ((bank_top[rule] & ~({23{1'b1}} << bank_shift)) != 23'd0);
        end
        3'd4: begin
          bank_pass[rule] <= {1'b0, bank_need[rule]} + {18'd0, bank_rest[rule]} <= bank_bw40;
        end
        default: begin
        end
      endcase
    end
    if (bank_step == 3'd5) begin
      bank_count <= {2'd0, bank_pass[0]} + {2'd0, bank_pass[1]} + {2'd0, bank_pass[2]}
          + {2'd0, bank_pass[3]} + {2'd0, bank_pass[4]} + {2'd0, bank_pass[5]};
    end
    if (rate_done && (!search_found[0] || rate_empty)) begin
      bank_count <= {TKD_CYR_BANK_W{1'b0}};
      bank_rate  <= {TKD_NCO_W{1'b0}};
    end
  end

  // result
  wire all_known = rate_known && interp_known && bank_known && (&qual_known) && (&line_known);
  reg result_step;
  wire signed [CYC_Q_W:0] q_rate = $signed({qual_value[Q_RATE][CYC_Q_W-1], qual_value[Q_RATE]});
  wire signed [CYC_Q_W:0] q_x2 = $signed({qual_value[Q_X2][CYC_Q_W-1], qual_value[Q_X2]});
  wire signed [CYC_Q_W:0] q_x4 = $signed({qual_value[Q_X4][CYC_Q_W-1], qual_value[Q_X4]});
  wire signed [CYC_Q_W:0] q_x8 = $signed({qual_value[Q_X8][CYC_Q_W-1], qual_value[Q_X8]});
  wire signed [CYC_Q_W:0] th_rate = $signed({1'b0, job_rate_th});
  wire signed [CYC_Q_W:0] th_hint = $signed({1'b0, job_hint_th});
  wire [TKD_NCO_W-1:0] offset_x2 = {{(TKD_NCO_W - CYC_IDX_W) {line_bin[0][CYC_IDX_W-1]}}, line_bin[0]} << 18;
  wire [TKD_NCO_W-1:0] offset_x4 = {{(TKD_NCO_W - CYC_IDX_W) {line_bin[1][CYC_IDX_W-1]}}, line_bin[1]} << 17;
  wire [TKD_NCO_W-1:0] offset_x8 = {{(TKD_NCO_W - CYC_IDX_W) {line_bin[2][CYC_IDX_W-1]}}, line_bin[2]} << 16;
  reg [TKD_CYR_STATUS_W-1:0] result_status;
  reg [TKD_HINT_W-1:0] result_hint;
  reg [TKD_NCO_W-1:0] result_offset;
  reg result_src;

  always @(*) begin
    if (rate_sps || (rate_clamped && rate_bin == CYC_K_MAX[CYC_HALF_W-1:0] && rate_found)) begin
      result_status = TKD_CYS_LOW_SPS;
    end else if (!rate_found || rate_bin == rate_lo || (!rate_clamped && rate_bin == rate_hi)) begin
      result_status = TKD_CYS_BANDWIDTH;
    end else if (q_rate < th_rate) begin
      result_status = TKD_CYS_LOW_QUALITY;
    end else begin
      result_status = TKD_CYS_OK;
    end
    if (q_x2 >= th_hint) begin
      result_hint   = TKD_HINT_PSK2;
      result_offset = offset_x2;
      result_src    = TKD_CYO_LINE;
    end else if (q_x4 >= th_hint) begin
      result_hint   = TKD_HINT_PSK4;
      result_offset = offset_x4;
      result_src    = TKD_CYO_LINE;
    end else if (q_x8 >= th_hint) begin
      result_hint   = TKD_HINT_PSK8;
      result_offset = offset_x8;
      result_src    = TKD_CYO_LINE;
    end else begin
      result_hint   = TKD_HINT_NONE;
      result_offset = {angle, 16'd0};
      result_src    = TKD_CYO_CENTROID;
    end
  end

  assign job_finish = job_run && all_known && result_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_step   <= 1'b0;
      cyc_sch_valid <= 1'b0;
    end else if (job_clear) begin
      result_step   <= 1'b0;
      cyc_sch_valid <= abort_take;
    end else begin
      result_step   <= job_run && all_known && !result_step;
      cyc_sch_valid <= job_finish;
    end
  end

  always @(posedge clk) begin
    if (abort_take) begin
      cyc_sch_result <= {TKD_CYR_W{1'b0}};
      cyc_sch_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W] <= TKD_CYS_ABORT;
      cyc_sch_result[TKD_CYR_EPOCH_LSB+:TKD_EPOCH_W] <= job_epoch;
      cyc_sch_result[TKD_CYR_LANE_LSB+:TKD_LANE_W] <= job_lane;
    end else if (job_finish) begin
      cyc_sch_result[TKD_CYR_RATE_LSB+:TKD_CYR_RATE_W] <= bank_rate;
      cyc_sch_result[TKD_CYR_OFFSET_LSB+:TKD_CYR_OFFSET_W] <= result_offset;
      cyc_sch_result[TKD_CYR_QUAL_LSB+:TKD_CYR_QUAL_W] <= qual_value[Q_RATE];
      cyc_sch_result[TKD_CYR_HINT_LSB+:TKD_HINT_W] <= result_hint;
      cyc_sch_result[TKD_CYR_BANK_LSB+:TKD_CYR_BANK_W] <= (result_status == TKD_CYS_OK) ? bank_count
          : {TKD_CYR_BANK_W{1'b0}};
      cyc_sch_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W] <= result_status;
      cyc_sch_result[TKD_CYR_SRC_LSB] <= result_src;
      cyc_sch_result[TKD_CYR_EPOCH_LSB+:TKD_EPOCH_W] <= job_epoch;
      cyc_sch_result[TKD_CYR_LANE_LSB+:TKD_LANE_W] <= job_lane;
    end
  end

  wire unused = ^{head_wait, fifo_full, fifo_pop, recv_match, cap_cyc_last, gen_k, gen_k_valid, bin_unused, core_first[0],
                  search_found[1], recip_cyc_zero};

endmodule
