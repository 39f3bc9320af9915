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

  localparam PAIR_W = 2 * TKD_CPX_W;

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
      .feed_data    (feed_data),
      .recv_match   (recv_match),
      .fifo_pop     (fifo_pop),
      .fifo_full    (fifo_full),
      .head_wait    (head_wait)
  );

  // prefilter
  wire filt_valid;
  wire [CYC_TAG_W-1:0] filt_tag;
  wire filt_mark;
  wire [PAIR_W-1:0] filt_data;
  wire [PAIR_W-1:0] filt_raw;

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
      .out_data (filt_data),
      .out_raw  (filt_raw)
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
      .in_valid (filt_valid && filt_tag == CYC_TAG_PASS1),
      .in_last  (filt_mark),
      .in_data  (filt_data),
      .in_raw   (filt_raw),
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

  // power generator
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

  // fft cores, bin powers and the spectrum store
  wire line_bins;
  wire bin_valid[0:1];
  wire bin_last[0:1];
  wire [CYC_HALF_W-1:0] bin_index[0:1];
  wire [CYC_POW_W-1:0] bin_power0[0:1];
  wire [CYC_POW_W-1:0] bin_power1[0:1];
  wire [2*CYC_FFT_W-1:0] bin_value0[0:1];
  wire [2*CYC_FFT_W-1:0] bin_value1[0:1];
  wire store_re;
  wire [CYC_HALF_W-1:0] store_raddr;
  wire [2*CYC_FFT_W-1:0] store_rdata;

  tkd_cyc_spectra u_spectra (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_clear),
      .in_valid    (gen_valid),
      .in_first    (gen_first),
      .in_a        (gen_a),
      .in_b        (gen_b),
      .core_b_valid(line_bins),
      .a_valid     (bin_valid[0]),
      .a_last      (bin_last[0]),
      .a_bin       (bin_index[0]),
      .a_power0    (bin_power0[0]),
      .a_power1    (bin_power1[0]),
      .a_value0    (bin_value0[0]),
      .a_value1    (bin_value1[0]),
      .b_valid     (bin_valid[1]),
      .b_last      (bin_last[1]),
      .b_bin       (bin_index[1]),
      .b_power0    (bin_power0[1]),
      .b_power1    (bin_power1[1]),
      .b_value0    (bin_value0[1]),
      .b_value1    (bin_value1[1]),
      .store_re    (store_re),
      .store_raddr (store_raddr),
      .store_rdata (store_rdata)
  );

  // peak searches
  wire search_done[0:1];
  wire search_frame[0:1];
  wire search_found[0:1];
  wire [CYC_POW_W-1:0] search_peak[0:1];
  wire [CYC_IDX_W-1:0] search_index[0:1];
  wire [CYC_SUM_W-1:0] search_sum[0:1];
  wire [CYC_BIN_W-1:0] search_key[0:1];
  wire keep_valid[0:1];
  wire keep_frame[0:1];
  wire [CYC_HALF_W-1:0] keep_addr[0:1];
  wire [2*CYC_FFT_W:0] keep_data[0:1];

  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_search
      tkd_cyc_search #(
          .FRAME0_RATE(core == 0 ? 1 : 0)
      ) u_search (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (job_clear),
          .in_valid  (bin_valid[core]),
          .in_last   (bin_last[core]),
          .in_bin    (bin_index[core]),
          .in_power0 (bin_power0[core]),
          .in_power1 (bin_power1[core]),
          .in_value0 (bin_value0[core]),
          .in_value1 (bin_value1[core]),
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
          .peak_key  (search_key[core]),
          .sum       (search_sum[core]),
          .keep_valid(keep_valid[core]),
          .keep_frame(keep_frame[core]),
          .keep_addr (keep_addr[core]),
          .keep_data (keep_data[core])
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
  reg [CYC_BIN_W-1:0] line_key[0:2];
  reg [2:0] line_known;
  wire rate_done = search_done[0] && !search_frame[0];
  wire rate_skip = rate_done && (!search_found[0] || rate_empty);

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
      line_key[0]  <= search_key[1];
    end
    if (search_done[0] && search_frame[0]) begin
      line_peak[1] <= search_peak[0];
      line_sum[1]  <= search_sum[0];
      line_bin[1]  <= search_index[0];
      line_key[1]  <= search_key[0];
    end
    if (search_done[1] && search_frame[1]) begin
      line_peak[2] <= search_peak[1];
      line_sum[2]  <= search_sum[1];
      line_bin[2]  <= search_index[1];
      line_key[2]  <= search_key[1];
    end
  end

  // neighbours of the x^n peaks
  wire [2:0] near_known;
  wire [2:0] near_held;
  wire near_req;
  wire [1:0] near_line;
  wire [2*CYC_FFT_W-1:0] near_minus;
  wire [2*CYC_FFT_W-1:0] near_centre;
  wire [2*CYC_FFT_W-1:0] near_plus;
  wire near_take;
  reg [2:0] line_peak_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_peak_done <= 3'd0;
    end else if (job_clear) begin
      line_peak_done <= 3'd0;
    end else begin
      line_peak_done <= {search_done[1] && search_frame[1], search_done[0] && search_frame[0],
                    search_done[1] && !search_frame[1]};
    end
  end

  tkd_cyc_near u_near (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (job_clear),
      .a_keep_valid (keep_valid[0]),
      .a_keep_frame (keep_frame[0]),
      .a_keep_addr  (keep_addr[0]),
      .a_keep_data  (keep_data[0]),
      .b_keep_valid (keep_valid[1]),
      .b_keep_frame (keep_frame[1]),
      .b_keep_addr  (keep_addr[1]),
      .b_keep_data  (keep_data[1]),
      .line_span    (line_span),
      .peak_done    (line_peak_done),
      .peak_bin0    (line_bin[0][CYC_BIN_W-1:0]),
      .peak_key0    (line_key[0]),
      .peak_bin1    (line_bin[1][CYC_BIN_W-1:0]),
      .peak_key1    (line_key[1]),
      .peak_bin2    (line_bin[2][CYC_BIN_W-1:0]),
      .peak_key2    (line_key[2]),
      .known        (near_known),
      .held         (near_held),
      .engine_req   (near_req),
      .engine_line  (near_line),
      .engine_minus (near_minus),
      .engine_centre(near_centre),
      .engine_plus  (near_plus),
      .engine_take  (near_take)
  );

  // interpolation and local background
  wire interp_done;
  wire frac_done;
  wire [1:0] frac_line;
  wire [CYC_IDX_W+1:0] frac_value;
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
      if (interp_done || rate_skip) begin
        interp_known <= 1'b1;
      end
    end
  end

  tkd_cyc_interp u_interp (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (job_clear),
      .job_tag     (job_tag),
      .clen        (job_clen),
      .start       (interp_start),
      .peak_bin    (rate_bin),
      .line_req    (near_req),
      .line_id     (near_line),
      .line_minus  (near_minus),
      .line_centre (near_centre),
      .line_plus   (near_plus),
      .line_take   (near_take),
      .line_done   (frac_done),
      .line_done_id(frac_line),
      .line_frac   (frac_value),
      .store_re    (store_re),
      .store_raddr (store_raddr),
      .store_rdata (store_rdata),
      .recip_req   (cyc_recip_req),
      .recip_x     (cyc_recip_x),
      .recip_tag   (cyc_recip_tag),
      .recip_ack   (recip_cyc_ack),
      .recip_valid (recip_cyc_valid),
      .recip_rtag  (recip_cyc_tag),
      .recip_zero  (recip_cyc_zero),
      .recip_mant  (recip_cyc_mant),
      .recip_exp   (recip_cyc_exp),
      .done        (interp_done),
      .rate        (interp_rate),
      .bg_sum      (bg_sum),
      .bg_count    (bg_count)
  );

  // line fractions, zero where a neighbour is missing
  reg [2:0] frac_known;
  reg [CYC_IDX_W+1:0] line_frac[0:2];
  integer line_number;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_known <= 3'd0;
    end else if (job_clear) begin
      frac_known <= 3'd0;
    end else begin
      frac_known <= frac_known | (near_known & ~near_held);
      if (frac_done) begin
        frac_known[frac_line] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (line_number = 0; line_number < 3; line_number = line_number + 1) begin
      if (near_known[line_number] && !near_held[line_number] && !frac_known[line_number]) begin
        line_frac[line_number] <= {(CYC_IDX_W + 2) {1'b0}};
      end
    end
    if (frac_done) begin
      line_frac[frac_line] <= frac_value;
    end
  end

  // line qualities
  wire [3:0] qual_known;
  wire [3:0] qual_raise;
  wire [CYC_Q_W-1:0] qual_rate;
  wire [CYC_Q_W-1:0] qual_x2;
  wire [CYC_Q_W-1:0] qual_x4;
  wire [CYC_Q_W-1:0] qual_x8;

  assign qual_raise = {search_done[1] && search_frame[1], search_done[0] && search_frame[0],
                       search_done[1] && !search_frame[1], interp_done};

  tkd_cyc_lines u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .raise    (qual_raise),
      .skip_rate(rate_skip),
      .line_half(line_half),
      .rate_peak(rate_peak),
      .bg_sum   (bg_sum),
      .bg_count (bg_count),
      .x2_peak  (line_peak[0]),
      .x2_sum   (line_sum[0]),
      .x4_peak  (line_peak[1]),
      .x4_sum   (line_sum[1]),
      .x8_peak  (line_peak[2]),
      .x8_sum   (line_sum[2]),
      .known    (qual_known),
      .q_rate   (qual_rate),
      .q_x2     (qual_x2),
      .q_x4     (qual_x4),
      .q_x8     (qual_x8)
  );

  // roll-off bank
  wire bank_known;
  wire [TKD_NCO_W-1:0] bank_rate;
  wire [TKD_CYR_BANK_W-1:0] bank_count;

  tkd_cyc_bank u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (job_clear),
      .dcode  (job_dcode),
      .bw     (job_bw),
      .start  (interp_done),
      .skip   (rate_skip),
      .in_rate(interp_rate),
      .known  (bank_known),
      .rate   (bank_rate),
      .count  (bank_count)
  );

  // offset of a line of x^n, n = 2 << shift: (k << (19 - shift)) + (f >>> shift)
  function [TKD_NCO_W-1:0] line_offset;
    input [CYC_IDX_W-1:0] index;
    input [CYC_IDX_W+1:0] fraction;
    input [1:0] shift;
    reg [TKD_NCO_W-1:0] whole;
    reg [TKD_NCO_W-1:0] part;
    begin
      whole = {{(TKD_NCO_W - CYC_IDX_W) {index[CYC_IDX_W-1]}}, index} << (5'd19 - {3'd0, shift});
      part = $signed({{(TKD_NCO_W - CYC_IDX_W - 2) {fraction[CYC_IDX_W+1]}}, fraction}) >>> shift;
      line_offset = whole + part;
    end
  endfunction

  // result
  wire all_known = rate_known && interp_known && bank_known && (&qual_known) && (&line_known) && (&frac_known);
  reg result_step;
  wire signed [CYC_Q_W:0] q_rate = $signed({qual_rate[CYC_Q_W-1], qual_rate});
  wire signed [CYC_Q_W:0] q_x2 = $signed({qual_x2[CYC_Q_W-1], qual_x2});
  wire signed [CYC_Q_W:0] q_x4 = $signed({qual_x4[CYC_Q_W-1], qual_x4});
  wire signed [CYC_Q_W:0] q_x8 = $signed({qual_x8[CYC_Q_W-1], qual_x8});
  wire signed [CYC_Q_W:0] th_rate = $signed({1'b0, job_rate_th});
  wire signed [CYC_Q_W:0] th_hint = $signed({1'b0, job_hint_th});
  reg [TKD_NCO_W-1:0] offset_x2;
  reg [TKD_NCO_W-1:0] offset_x4;
  reg [TKD_NCO_W-1:0] offset_x8;

  // the fractions are final a cycle before the result step
  always @(posedge clk) begin
    offset_x2 <= line_offset(line_bin[0], line_frac[0], 2'd1);
    offset_x4 <= line_offset(line_bin[1], line_frac[1], 2'd2);
    offset_x8 <= line_offset(line_bin[2], line_frac[2], 2'd3);
  end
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
      cyc_sch_result[TKD_CYR_QUAL_LSB+:TKD_CYR_QUAL_W] <= qual_rate;
      cyc_sch_result[TKD_CYR_HINT_LSB+:TKD_HINT_W] <= result_hint;
      cyc_sch_result[TKD_CYR_BANK_LSB+:TKD_CYR_BANK_W] <= (result_status == TKD_CYS_OK) ? bank_count
          : {TKD_CYR_BANK_W{1'b0}};
      cyc_sch_result[TKD_CYR_STATUS_LSB+:TKD_CYR_STATUS_W] <= result_status;
      cyc_sch_result[TKD_CYR_SRC_LSB] <= result_src;
      cyc_sch_result[TKD_CYR_EPOCH_LSB+:TKD_EPOCH_W] <= job_epoch;
      cyc_sch_result[TKD_CYR_LANE_LSB+:TKD_LANE_W] <= job_lane;
    end
  end

  wire unused = ^{head_wait, fifo_full, fifo_pop, recv_match, cap_cyc_last, gen_k, gen_k_valid, line_bins,
                  search_found[1], recip_cyc_zero};

endmodule
