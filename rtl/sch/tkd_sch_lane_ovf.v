module tkd_sch_lane_ovf (
    clk,
    rst_n,
    reset_start,
    ovf_start,
    ovf_start_acq,
    in_drain,
    drain_expired,
    bnd_out,
    bnd_out_index,
    wr_top,
    ovf_beyond,
    ovf_end,
    pulse_boundary,
    drained,
    rec_req,
    burst_first,
    ovf_open,
    ovf_busy,
    ovf_top,
    ovf_bnd_valid,
    ovf_bnd_index,
    ovf_first_move,
    ovf_rec,
    ovf_rec_first,
    ovf_rec_count,
    ovf_rec_token,
    ovf_rec_acq,
    ovf_rec_error
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire clk;
  input wire rst_n;
  input wire reset_start;
  input wire ovf_start;
  input wire ovf_start_acq;
  input wire in_drain;
  input wire drain_expired;
  input wire bnd_out;
  input wire [S-1:0] bnd_out_index;
  input wire [S-1:0] wr_top;
  input wire [S-1:0] ovf_beyond;
  input wire [S-1:0] ovf_end;
  input wire pulse_boundary;
  input wire drained;
  input wire rec_req;
  input wire [S-1:0] burst_first;
  output reg ovf_open;
  output wire ovf_busy;
  output reg [S-1:0] ovf_top;
  output reg ovf_bnd_valid;
  output reg [S-1:0] ovf_bnd_index;
  output wire ovf_first_move;
  output reg ovf_rec;
  output reg [S-1:0] ovf_rec_first;
  output reg [S-1:0] ovf_rec_count;
  output reg ovf_rec_token;
  output reg ovf_rec_acq;
  output reg ovf_rec_error;

  reg ovf_check;
  reg ovf_recorded;
  reg ovf_acq;
  reg ovf_held;
  reg ovf_second;
  reg [S-1:0] ovf_held_first;
  reg [S-1:0] ovf_held_count;
  reg ovf_held_acq;

  // steps of the drain after an overflow, in priority order
  wire second_lock = in_drain && ovf_open && pulse_boundary && ovf_held;
  wire hold_lock = in_drain && ovf_open && pulse_boundary && !ovf_held && ovf_bnd_valid;
  wire end_lock = in_drain && ovf_open && pulse_boundary && !ovf_held && !ovf_bnd_valid;
  wire second_send = in_drain && ovf_open && !pulse_boundary && ovf_second;
  wire drain_end = in_drain && ovf_open && !pulse_boundary && !ovf_second && drained;

  assign ovf_busy = ovf_open && (pulse_boundary || ovf_second || drained);
  assign ovf_first_move = hold_lock || end_lock;

  // records of the bursts that the overflow ends
  always @(*) begin
    ovf_rec = 1'b0;
    ovf_rec_first = burst_first;
    ovf_rec_count = {S{1'b0}};
    ovf_rec_token = 1'b1;
    ovf_rec_acq = ovf_acq;
    ovf_rec_error = 1'b1;
    if (second_lock) begin
      // a second lock, so the first was a commit boundary that tkd_cap had read, and its burst ended
      // normally; the burst from it to wr_top follows
      ovf_rec = 1'b1;
      ovf_rec_first = ovf_held_first;
      ovf_rec_count = ovf_held_count;
      ovf_rec_acq = ovf_held_acq;
      ovf_rec_error = 1'b0;
    end else if (end_lock) begin
      ovf_rec = 1'b1;
      ovf_rec_count = ovf_end - burst_first;
    end else if (second_send) begin
      ovf_rec = !rec_req;
      ovf_rec_count = ovf_top - burst_first;
    end else if (drain_end && ovf_held) begin
      ovf_rec = 1'b1;
      ovf_rec_first = ovf_held_first;
      ovf_rec_count = ovf_held_count;
      ovf_rec_acq = ovf_held_acq;
    end else if (drain_end) begin
      ovf_rec = !ovf_recorded;
      ovf_rec_token = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_open <= 1'b0;
      ovf_check <= 1'b0;
      ovf_recorded <= 1'b0;
      ovf_acq <= 1'b0;
      ovf_held <= 1'b0;
      ovf_second <= 1'b0;
      ovf_held_first <= {S{1'b0}};
      ovf_held_count <= {S{1'b0}};
      ovf_held_acq <= 1'b0;
      ovf_bnd_valid <= 1'b0;
      ovf_bnd_index <= {S{1'b0}};
      ovf_top <= {S{1'b0}};
    end else if (reset_start) begin
      ovf_open <= 1'b0;
    end else if (ovf_start) begin
      // tkd_cap ends the burst at the pending boundary or at wr_top, the first sample of the overflowing word,
      // which is the word below wr_seq of the overflowing write
      ovf_open <= 1'b1;
      ovf_check <= 1'b1;
      ovf_recorded <= 1'b0;
      ovf_held <= 1'b0;
      ovf_second <= 1'b0;
      ovf_acq <= ovf_start_acq;
      ovf_bnd_valid <= bnd_out;
      ovf_bnd_index <= bnd_out_index;
      ovf_top <= wr_top;
    end else if (in_drain) begin
      if (ovf_check) begin
        ovf_check <= 1'b0;
        if (ovf_beyond[S-1]) ovf_bnd_valid <= 1'b0;
      end
      if (second_lock) begin
        ovf_held   <= 1'b0;
        ovf_second <= 1'b1;
      end else if (hold_lock) begin
        // the pending boundary is the end unless a second lock follows, decided at the drain
        ovf_held <= 1'b1;
        ovf_held_first <= burst_first;
        ovf_held_count <= ovf_end - burst_first;
        ovf_held_acq <= ovf_acq;
        ovf_acq <= 1'b0;
        ovf_recorded <= 1'b1;
        ovf_bnd_valid <= 1'b0;
      end else if (end_lock) begin
        ovf_acq <= 1'b0;
        ovf_recorded <= 1'b1;
        ovf_open <= 1'b0;
      end else if (second_send) begin
        if (!rec_req) begin
          ovf_second <= 1'b0;
          ovf_open   <= 1'b0;
        end
      end else if (drain_end) begin
        ovf_held <= 1'b0;
        ovf_open <= 1'b0;
      end else if (drain_expired) begin
        ovf_open <= 1'b0;
      end
    end
  end

endmodule
