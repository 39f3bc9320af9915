module tkd_sch_place (
    cap_wr_seq,
    cap_backlog,
    anchor,
    restart_at,
    burst_trigger,
    burst_enable,
    burst_limit,
    reclass_guard,
    anchor_written,
    restart_near,
    restart_late,
    burst_due,
    reclass_start
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"
  `include "tkd_cap_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire [S-1:0] cap_wr_seq;
  input wire [TKD_CAP_BACKLOG_W-1:0] cap_backlog;
  input wire [S-1:0] anchor;
  input wire [S-1:0] restart_at;
  input wire [S-1:0] burst_trigger;
  input wire burst_enable;
  input wire [S-1:0] burst_limit;
  input wire [S-1:0] reclass_guard;
  output wire anchor_written;
  output wire restart_near;
  output wire restart_late;
  output wire burst_due;
  output wire [S-1:0] reclass_start;

  // sample indices compared modulo 2^32
  wire [S-1:0] past_anchor;
  wire [S-1:0] to_restart;
  wire [S-1:0] read_seq;
  wire [S-1:0] past_trigger;
  wire [S-1:0] limit_past_guard;
  wire limit_near;

  assign past_anchor = cap_wr_seq - anchor;
  assign anchor_written = !past_anchor[S-1] && (past_anchor != {S{1'b0}});

  assign to_restart = restart_at - cap_wr_seq;
  assign restart_late = to_restart[S-1];
  assign restart_near = !restart_late && (to_restart <= SCH_RESTART_LEAD);

  // maximum boundaries go out against the read position, so that none at or after the
  // reclassification guard plus the lead can have been sent before a request arrives
  assign read_seq = cap_wr_seq - {{(S - TKD_CAP_BACKLOG_W) {1'b0}}, cap_backlog};
  assign past_trigger = read_seq - burst_trigger;
  assign burst_due = burst_enable && !past_trigger[S-1];

  // block start after the guard, or right after a maximum boundary within the lead past it
  assign limit_past_guard = burst_limit - reclass_guard;
  assign limit_near = burst_enable && !limit_past_guard[S-1] && (limit_past_guard < SCH_BURST_LEAD);
  assign reclass_start = limit_near ? burst_limit + 1'b1 : reclass_guard;

endmodule
