module tkd_dma_stop (
    clk,
    rst_n,
    lane_epoch,
    lane_reset,
    err_event,
    err_epoch,
    lane_quiet,
    comp_waiting,
    wr_grant,
    fetch_grant,
    stop,
    stop_close,
    stop_finish,
    stop_leave,
    stop_epoch,
    idle
);
  `include "tkd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [TKD_EPOCH_W-1:0] lane_epoch;
  input wire lane_reset;
  input wire err_event;
  input wire [TKD_EPOCH_W-1:0] err_epoch;
  input wire lane_quiet;
  input wire comp_waiting;
  input wire wr_grant;
  input wire fetch_grant;
  output reg stop;
  output wire stop_close;
  output wire stop_finish;
  output wire stop_leave;
  output reg [TKD_EPOCH_W-1:0] stop_epoch;
  output reg idle;

  reg  stop_reset;
  reg  stop_closed;
  reg  stop_done;

  // an error of an ended epoch is reported but neither starts nor extends a stop, so the
  // stream that follows it is kept
  wire err_live = err_event && err_epoch == lane_epoch;

  // close the open buffer, then give back the rest once that completion is answered
  assign stop_close = stop && !stop_closed && lane_quiet && !comp_waiting && !wr_grant;
  assign stop_finish = stop && stop_closed && !stop_done && lane_quiet && !comp_waiting && !wr_grant;
  assign stop_leave = stop && stop_done && !lane_reset && (stop_reset || lane_epoch != stop_epoch);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop        <= 1'b0;
      stop_reset  <= 1'b0;
      stop_closed <= 1'b0;
      stop_done   <= 1'b0;
      stop_epoch  <= {TKD_EPOCH_W{1'b0}};
      idle        <= 1'b0;
    end else begin
      // the lane waits for an epoch other than that of its last error
      if (!stop && (err_live || lane_reset)) begin
        stop       <= 1'b1;
        stop_reset <= lane_reset;
        stop_epoch <= lane_epoch;
      end else if (stop_leave) begin
        stop        <= 1'b0;
        stop_reset  <= 1'b0;
        stop_closed <= 1'b0;
        stop_done   <= 1'b0;
      end else if (stop) begin
        if (lane_reset) begin
          stop_reset <= 1'b1;
        end
        if (err_live) begin
          stop_epoch <= err_epoch;
        end
        if (stop_close) begin
          stop_closed <= 1'b1;
        end
        if (stop_finish) begin
          stop_done <= 1'b1;
        end
      end
      idle <= stop ? stop_done && !stop_leave : !lane_reset && lane_quiet && !wr_grant && !fetch_grant;
    end
  end

endmodule
