module tkd_sch_place (
    cap_wr_seq,
    anchor,
    restart_at,
    burst_trigger,
    burst_enable,
    reclass_guard,
    bnd_pending,
    bnd_after,
    anchor_written,
    restart_near,
    restart_late,
    burst_due,
    reclass_start
);

  `include "tkd_defs.vh"
  `include "tkd_sch_defs.vh"

  localparam S = TKD_SEQ_W;

  input wire [S-1:0] cap_wr_seq;
  input wire [S-1:0] anchor;
  input wire [S-1:0] restart_at;
  input wire [S-1:0] burst_trigger;
  input wire burst_enable;
  input wire [S-1:0] reclass_guard;
  input wire bnd_pending;
  input wire [S-1:0] bnd_after;
  output wire anchor_written;
  output wire restart_near;
  output wire restart_late;
  output wire burst_due;
  output wire [S-1:0] reclass_start;

  // sample indices compared modulo 2^32
  wire [S-1:0] past_anchor;
  wire [S-1:0] to_restart;
  wire [S-1:0] past_trigger;
  wire [S-1:0] reclass_after;
  wire [S-1:0] reclass_order;

  assign past_anchor = cap_wr_seq - anchor;
  assign anchor_written = !past_anchor[S-1] && (past_anchor != {S{1'b0}});

  assign to_restart = restart_at - cap_wr_seq;
  assign restart_late = to_restart[S-1];
  assign restart_near = !restart_late && (to_restart <= SCH_RESTART_LEAD);

  assign past_trigger = cap_wr_seq - burst_trigger;
  assign burst_due = burst_enable && !past_trigger[S-1];

  // block start after the guard and after a boundary still pending
  assign reclass_after = bnd_pending ? bnd_after : {S{1'b0}};
  assign reclass_order = reclass_guard - reclass_after;
  assign reclass_start = reclass_order[S-1] ? reclass_after : reclass_guard;

endmodule
