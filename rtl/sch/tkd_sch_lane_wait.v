module tkd_sch_lane_wait (
    clk,
    rst_n,
    reset_start,
    waiting,
    expire_begin,
    expire_step,
    owed_any,
    llr_record_seen,
    close_grant,
    drain_expired,
    close_req,
    expire_ready
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire reset_start;
  input wire waiting;
  input wire expire_begin;
  input wire expire_step;
  input wire owed_any;
  input wire llr_record_seen;
  input wire close_grant;
  output wire drain_expired;
  output reg close_req;
  output wire expire_ready;

  reg [SCH_DRAIN_LIMIT_W-1:0] drain_count;
  reg close_token;
  reg [SCH_CLOSE_WAIT_W-1:0] close_count;

  assign drain_expired = &drain_count;
  assign expire_ready  = !close_req && (close_token || close_count[SCH_CLOSE_WAIT_W-1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count <= {SCH_DRAIN_LIMIT_W{1'b0}};
      close_req   <= 1'b0;
      close_token <= 1'b0;
      close_count <= {SCH_CLOSE_WAIT_W{1'b0}};
    end else begin
      if (close_grant) begin
        close_req <= 1'b0;
      end

      // DRAIN and the token wait of a paused lane
      if (waiting) begin
        if (!drain_expired) drain_count <= drain_count + 1'b1;
      end else begin
        drain_count <= {SCH_DRAIN_LIMIT_W{1'b0}};
      end

      // an expired wait closes the burst in tkd_llr when a record token is owed, so that tkd_dma can join the
      // fields it holds, and waits a while for that token before tkd_cap is reset
      if (reset_start) begin
        close_req <= 1'b0;
      end else if (expire_begin) begin
        close_req   <= owed_any;
        close_token <= !owed_any;
        close_count <= {SCH_CLOSE_WAIT_W{1'b0}};
      end else if (expire_step) begin
        if (llr_record_seen) close_token <= 1'b1;
        if (!close_req && !close_count[SCH_CLOSE_WAIT_W-1]) close_count <= close_count + 1'b1;
      end
    end
  end

endmodule
