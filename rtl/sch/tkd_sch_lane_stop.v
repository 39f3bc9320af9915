module tkd_sch_lane_stop (
    clk,
    rst_n,
    reset_start,
    attempt_start,
    drain_start,
    stop_taken,
    retune_now,
    dma_error,
    run_on,
    demod_on,
    cap_wr_seq,
    pulse_boundary,
    bnd_answer,
    ans_accept,
    bnd_out_kind,
    bnd_out_index,
    bnd_out,
    stop_due,
    error_due,
    retune_due,
    end_index,
    pause_done
);

  `include "tkd_defs.vh"
  `include "tkd_cap_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire reset_start;
  input wire attempt_start;
  input wire drain_start;
  input wire stop_taken;
  input wire retune_now;
  input wire dma_error;
  input wire run_on;
  input wire demod_on;
  input wire [S-1:0] cap_wr_seq;
  input wire pulse_boundary;
  input wire bnd_answer;
  input wire ans_accept;
  input wire [TKD_CAP_KIND_W-1:0] bnd_out_kind;
  input wire [S-1:0] bnd_out_index;
  output reg bnd_out;
  output wire stop_due;
  output reg error_due;
  output reg retune_due;
  output wire [S-1:0] end_index;
  output wire pause_done;

  reg stop_seen;
  reg stop_late;
  reg [S-1:0] stop_index;
  reg [9:0] pause_count;

  assign stop_due   = retune_due || error_due || retune_now;
  assign pause_done = pause_count[9];

  // the end boundary of a stop goes after the sample the writer was at when the stop was seen, unless a
  // boundary at or beyond it locked first or tkd_cap refused it, then after the writer's sample at the send
  wire [S-1:0] stop_ahead = stop_index - bnd_out_index;
  wire stop_passed = stop_ahead[S-1] || (stop_ahead == {S{1'b0}});
  assign end_index = (stop_late || !stop_seen) ? cap_wr_seq + 1'b1 : stop_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bnd_out <= 1'b0;
      retune_due <= 1'b0;
      error_due <= 1'b0;
      stop_seen <= 1'b0;
      stop_late <= 1'b0;
      stop_index <= {S{1'b0}};
      pause_count <= 10'd0;
    end else begin
      // an error before DEMOD is kept for the stream, which ends it in ACQUIRE
      if (dma_error && run_on) begin
        error_due <= 1'b1;
      end

      // boundary lock, tkd_car needs 512 cycles after a block end before the next sample of the lane
      if (pulse_boundary && bnd_out && (bnd_out_kind == TKD_CAP_KIND_PAUSE)) begin
        pause_count <= 10'd0;
      end else if (!pause_count[9]) begin
        pause_count <= pause_count + 1'b1;
      end
      if (pulse_boundary && bnd_out) begin
        bnd_out <= 1'b0;
        if (retune_now) retune_due <= 1'b1;
        if (stop_seen && stop_passed) stop_late <= 1'b1;
      end

      // stop point of a retune or an AXI error
      if (stop_due && !stop_seen && demod_on) begin
        stop_seen  <= 1'b1;
        stop_index <= cap_wr_seq + 1'b1;
      end

      // answer to a boundary, a refused block end ends the burst like an AXI error
      if (bnd_answer && ans_accept) begin
        bnd_out <= 1'b1;
      end else if (bnd_answer && (bnd_out_kind == TKD_CAP_KIND_PAUSE)) begin
        error_due <= 1'b1;
      end else if (bnd_answer && (bnd_out_kind == TKD_CAP_KIND_END)) begin
        stop_late <= 1'b1;
      end

      if (reset_start) begin
        bnd_out <= 1'b0;
        retune_due <= 1'b0;
        error_due <= 1'b0;
        stop_seen <= 1'b0;
        stop_late <= 1'b0;
      end else begin
        if (attempt_start || stop_taken) begin
          retune_due <= 1'b0;
          error_due  <= 1'b0;
        end
        if (attempt_start || drain_start) begin
          stop_seen <= 1'b0;
          stop_late <= 1'b0;
        end
      end
    end
  end

endmodule
