module tkd_cyc_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sch_cyc_job_valid,
    input logic        cyc_sch_job_ready,
    input logic [24:0] sch_cyc_job,
    input logic        sch_cyc_abort,
    input logic        cyc_sch_valid,
    input logic [95:0] cyc_sch_result,
    input logic        cap_cyc_valid,
    input logic [63:0] cap_cyc_data,
    input logic        cap_cyc_first,
    input logic        cap_cyc_last,
    input logic [ 2:0] cap_cyc_lane,
    input logic [ 3:0] cap_cyc_epoch,
    input logic        cyc_cap_next,
    input logic        cyc_recip_req,
    input logic [23:0] cyc_recip_x,
    input logic [ 7:0] cyc_recip_tag,
    input logic        recip_cyc_ack,
    input logic        fifo_push,
    input logic        fifo_pop,
    input logic        fifo_full,
    input logic        head_wait,
    input logic        angle_valid,
    input logic        line_bins
);

  localparam int STATUS_LSB = 85;
  localparam int BANK_LSB = 82;
  localparam int EPOCH_LSB = 89;
  localparam int LANE_LSB = 93;
  localparam logic [2:0] STATUS_OK = 3'd0;
  localparam logic [2:0] STATUS_ABORT = 3'd7;
  localparam int CYCLE_LIMIT = 12520;
  localparam int CAP_LATENCY = 3;

  logic [2:0] status;
  logic [2:0] bank;

  assign status = cyc_sch_result[STATUS_LSB+:3];
  assign bank = cyc_sch_result[BANK_LSB+:3];

  // job in progress from the handshake to its result
  logic        running;
  logic [ 2:0] run_lane;
  logic [ 3:0] run_epoch;
  logic [13:0] run_half;
  logic [31:0] run_cycles;
  logic [31:0] run_waits;
  logic        job_take;

  assign job_take = sch_cyc_job_valid && cyc_sch_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      run_lane   <= '0;
      run_epoch  <= '0;
      run_half   <= '0;
      run_cycles <= '0;
      run_waits  <= '0;
    end else begin
      if (cyc_sch_valid) begin
        running <= 1'b0;
      end
      if (job_take) begin
        running    <= 1'b1;
        run_lane   <= sch_cyc_job[2:0];
        run_epoch  <= sch_cyc_job[6:3];
        run_half   <= 14'd1024 << sch_cyc_job[8:7];
        run_cycles <= '0;
        run_waits  <= '0;
      end else if (running) begin
        run_cycles <= run_cycles + 1;
        run_waits  <= run_waits + 32'(head_wait);
      end
    end
  end

  a_job_clen :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> sch_cyc_job[8:7] != 2'd3)
  else $error("tkd_cyc: job with CLEN 3");

  a_ready_while_running :
  assert property (@(posedge clk) disable iff (!rst_n) running && !cyc_sch_valid |-> !cyc_sch_job_ready)
  else $error("tkd_cyc: ready while a job runs");

  a_result_of_job :
  assert property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid |-> running)
  else $error("tkd_cyc: result without a job");

  a_idle_after_result :
  assert property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid |-> cyc_sch_job_ready)
  else $error("tkd_cyc: not ready in the cycle of the result");

  a_result_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid |-> cyc_sch_result[LANE_LSB+:3] == run_lane && cyc_sch_result[EPOCH_LSB+:4] == run_epoch)
  else $error("tkd_cyc: result lane or epoch differs from the job");

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n) cyc_sch_valid |-> status <= 3'd3 || status == STATUS_ABORT)
  else $error("tkd_cyc: unknown status %0d", status);

  a_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid |-> (status == STATUS_OK) ? bank <= 3'd6 : bank == 3'd0)
  else $error("tkd_cyc: bank %0d with status %0d", bank, status);

  a_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      sch_cyc_abort && running && !cyc_sch_valid |=> cyc_sch_valid && status == STATUS_ABORT)
  else $error("tkd_cyc: abort not answered in the next cycle");

  a_abort_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      cyc_sch_valid && status == STATUS_ABORT |-> $past(sch_cyc_abort))
  else $error("tkd_cyc: ABORT without an abort");

  a_cycle_limit :
  assert property (@(posedge clk) disable iff (!rst_n) running |-> run_cycles <= CYCLE_LIMIT + run_waits)
  else $error("tkd_cyc: job longer than %0d cycles plus %0d waiting for capture pairs", CYCLE_LIMIT, run_waits);

  // capture stream of the running job
  logic        stream_match;
  logic [ 1:0] stream_pass;
  logic [13:0] stream_pos;
  logic        next_seen;
  logic [ 2:0] next_age;

  assign stream_match = cap_cyc_valid && running && !cyc_sch_valid && cap_cyc_lane == run_lane
      && cap_cyc_epoch == run_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_pass <= '0;
      stream_pos  <= '0;
      next_seen   <= 1'b0;
      next_age    <= '0;
    end else if (job_take) begin
      stream_pass <= '0;
      stream_pos  <= '0;
      next_seen   <= 1'b0;
      next_age    <= '0;
    end else begin
      if (cyc_cap_next) begin
        next_seen <= 1'b1;
      end
      if (next_seen && next_age != 3'd7) begin
        next_age <= next_age + 3'd1;
      end
      if (stream_match) begin
        if (stream_pos == run_half - 14'd1) begin
          stream_pos  <= '0;
          stream_pass <= stream_pass + 2'd1;
        end else begin
          stream_pos <= stream_pos + 14'd1;
        end
      end
    end
  end

  a_cap_first :
  assert property (@(posedge clk) disable iff (!rst_n) stream_match |-> cap_cyc_first == (stream_pos == '0))
  else $error("tkd_cyc: cap_cyc_first at pair %0d of pass %0d", stream_pos, stream_pass);

  a_cap_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_match |-> cap_cyc_last == (stream_pos == run_half - 14'd1))
  else $error("tkd_cyc: cap_cyc_last at pair %0d of pass %0d", stream_pos, stream_pass);

  a_cap_two_passes :
  assert property (@(posedge clk) disable iff (!rst_n) stream_match |-> stream_pass < 2'd2)
  else $error("tkd_cyc: capture pair after the second pass");

  a_cap_pass2_paced :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_match && stream_pass == 2'd1 |-> next_seen && next_age >= 3'(CAP_LATENCY - 1))
  else $error("tkd_cyc: pass 2 started before cyc_cap_next plus the read latency");

  a_cap_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) stream_match |-> !$isunknown(cap_cyc_data))
  else $error("tkd_cyc: unknown capture data");

  a_next_once :
  assert property (@(posedge clk) disable iff (!rst_n) cyc_cap_next |-> running && !next_seen)
  else $error("tkd_cyc: cyc_cap_next outside a job or twice");

  a_input_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push && fifo_full |-> fifo_pop)
  else $error("tkd_cyc: capture pair lost, input FIFO full");

  // x^2 window centred before its first bin
  a_angle_first :
  assert property (@(posedge clk) disable iff (!rst_n) line_bins |-> angle_valid)
  else $error("tkd_cyc: x^2 bins before the centroid angle");

  // reciprocal request held until taken
  a_recip_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cyc_recip_req && !recip_cyc_ack |=> cyc_recip_req && $stable(cyc_recip_x) && $stable(cyc_recip_tag))
  else $error("tkd_cyc: reciprocal request dropped or changed before ack");

endmodule

bind tkd_cyc tkd_cyc_chk u_tkd_cyc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .sch_cyc_job_valid(sch_cyc_job_valid),
    .cyc_sch_job_ready(cyc_sch_job_ready),
    .sch_cyc_job(sch_cyc_job),
    .sch_cyc_abort(sch_cyc_abort),
    .cyc_sch_valid(cyc_sch_valid),
    .cyc_sch_result(cyc_sch_result),
    .cap_cyc_valid(cap_cyc_valid),
    .cap_cyc_data(cap_cyc_data),
    .cap_cyc_first(cap_cyc_first),
    .cap_cyc_last(cap_cyc_last),
    .cap_cyc_lane(cap_cyc_lane),
    .cap_cyc_epoch(cap_cyc_epoch),
    .cyc_cap_next(cyc_cap_next),
    .cyc_recip_req(cyc_recip_req),
    .cyc_recip_x(cyc_recip_x),
    .cyc_recip_tag(cyc_recip_tag),
    .recip_cyc_ack(recip_cyc_ack),
    .fifo_push(recv_match),
    .fifo_pop(fifo_pop),
    .fifo_full(fifo_full),
    .head_wait(head_wait),
    .angle_valid(angle_valid),
    .line_bins(line_bins)
);

// line stores: the x^2 neighbours are read before the first held-back x^8
// write lands, and the x^8 neighbours after the last
module tkd_cyc_near_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       store_re,
    input logic [1:0] read_line,
    input logic [11:0] late_valid,
    input logic       b_late
);

  logic late_landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_landed <= 1'b0;
    end else if (clear) begin
      late_landed <= 1'b0;
    end else if (b_late) begin
      late_landed <= 1'b1;
    end
  end

  a_x2_before_x8 :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      store_re && read_line == 2'd0 |-> !late_landed && !b_late)
  else $error("tkd_cyc: x^2 neighbours read after an x^8 write");

  a_x8_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      store_re && read_line == 2'd2 |-> late_valid == '0)
  else $error("tkd_cyc: x^8 neighbours read while x^8 writes are held back");

endmodule

bind tkd_cyc_near tkd_cyc_near_chk u_tkd_cyc_near_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .store_re(store_re),
    .read_line(read_line),
    .late_valid(late_valid),
    .b_late(b_late)
);

// every line quality answers a request of the running job
module tkd_cyc_quality_chk (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic in_valid,
    input logic out_valid
);

  logic [3:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (clear) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 4'(in_valid) - 4'(out_valid);
    end
  end

  a_quality_requested :
  assert property (@(posedge clk) disable iff (!rst_n || clear) out_valid |-> outstanding != '0)
  else $error("tkd_cyc: line quality without a request of the job");

endmodule

bind tkd_cyc_quality tkd_cyc_quality_chk u_tkd_cyc_quality_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .in_valid(in_valid),
    .out_valid(out_valid)
);
