const
  LANES: 2;
  SEQ_MOD: 8;
  EPOCHS: 4;
  UNIT: 2;
  MEM_UNITS: 6;
  RING_UNITS: 2;
  RING: 4;
  CAP_LEN: 2;
  ANCHOR_GAP: 3;
  BND_REACH: 2;
  CMD_LAG_MAX: 2;
  FIFO_DEPTH: 1;
  PIPE_DEPTH: 1;
  CMD_DEPTH: 2;
  REPLAY_ON: 2;
  RESETS: true;
  MOVES: true;
  DEMOD: true;
  EPOCH_AFTER_CLOSE: true;

type
  lane_t: 0..LANES-1;
  seq_t: 0..SEQ_MOD-1;
  epoch_t: 0..EPOCHS-1;
  base_t: 0..MEM_UNITS-RING_UNITS;
  addr_t: 0..MEM_UNITS*UNIT-1;
  ofs_t: 0..RING-1;
  count_t: 0..RING;
  capofs_t: 0..CAP_LEN;
  lag_t: 0..CMD_LAG_MAX;
  flags_t: 0..PIPE_DEPTH;

  cell_t: record
    lane: lane_t;
    epoch: epoch_t;
    seq: seq_t;
  end;

  sample_t: record
    epoch: epoch_t;
    seq: seq_t;
  end;

  -- token is a checker-only bit, the hardware sees a flagged word
  word_t: record
    epoch: epoch_t;
    seq: seq_t;
    flag: boolean;
    token: boolean;
  end;

  bnd_kind_t: enum { B_COMMIT, B_PAUSE, B_END };

  cmd_kind_t: enum { C_RESTART, C_DEMOD, C_BND, C_RESUME, C_END, C_RESET };

  cmd_t: record
    kind: cmd_kind_t;
    epoch: epoch_t;
    seq: seq_t;
    bkind: bnd_kind_t;
    lag: lag_t;
  end;

  phase_t: enum { P_IDLE, P_CAPTURE, P_SKIP, P_RUN, P_STOP, P_RESET };
  ana_t: enum { A_NONE, A_READY, A_READING, A_DONE };

  cap_lane_t: record
    phase: phase_t;
    epoch: epoch_t;
    base: base_t;
    pend: base_t;
    old: base_t;
    wseq: seq_t;
    wofs: ofs_t;
    anchor: seq_t;
    ana: ana_t;
    anaofs: capofs_t;
    rd_en: boolean;
    rd: seq_t;
    rofs: ofs_t;
    backlog: count_t;
    bnd: seq_t;
    bkind: bnd_kind_t;
    stop_at: seq_t;
    paused: boolean;
    ended: boolean;
    drained: boolean;
    fifo: array [0..FIFO_DEPTH-1] of word_t;
    fcount: 0..FIFO_DEPTH;
    cmd: array [0..CMD_DEPTH-1] of cmd_t;
    ccount: 0..CMD_DEPTH;
  end;

  sch_state_t: enum { S_ACQ, S_RUN, S_ENDING, S_RESETTING };

  sch_lane_t: record
    state: sch_state_t;
    epoch: epoch_t;
    bnd_out: boolean;
    bnd_end: boolean;
    paused: boolean;
    ring_pend: boolean;
    ended: boolean;
    demod: boolean;
    reset_seen: boolean;
  end;

  llr_lane_t: record
    epoch: epoch_t;
    open: boolean;
    open_epoch: epoch_t;
    next: seq_t;
    pipe: array [0..PIPE_DEPTH-1] of word_t;
    pcount: 0..PIPE_DEPTH;
  end;

  ddc_lane_t: record
    epoch: epoch_t;
    seq: seq_t;
    out: sample_t;
  end;

var
  mem: array [addr_t] of cell_t;
  cap: array [lane_t] of cap_lane_t;
  ana_busy: boolean;
  ana_lane: lane_t;
  result: array [lane_t] of epoch_t;
  sch: array [lane_t] of sch_lane_t;
  flags_out: array [lane_t] of flags_t;
  llr: array [lane_t] of llr_lane_t;
  ddc: array [lane_t] of ddc_lane_t;
  g_end: array [lane_t] of seq_t;

function inc(x: seq_t): seq_t;
begin
  return (x + 1) % SEQ_MOD;
end;

function ahead(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_MOD - origin) % SEQ_MOD;
end;

-- tkd_sch hands a lane over to live when its backlog falls below the threshold
function replay(l: lane_t): boolean;
begin
  return !isundefined(cap[l].backlog) & cap[l].rd_en & cap[l].backlog >= REPLAY_ON;
end;

function overlaps(a: base_t; b: base_t): boolean;
begin
  return a < b + RING_UNITS & b < a + RING_UNITS;
end;

function in_region(a: addr_t; b: base_t): boolean;
begin
  return a >= b * UNIT & a < (b + RING_UNITS) * UNIT;
end;

function conflict(a: base_t): boolean;
begin
  for m: lane_t do
    if overlaps(a, cap[m].base) then return true; endif;
    if !isundefined(cap[m].pend) then
      if overlaps(a, cap[m].pend) then return true; endif;
    endif;
    if !isundefined(cap[m].old) then
      if overlaps(a, cap[m].old) then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure clear_region(b: base_t);
begin
  for a: addr_t do
    if in_region(a, b) then undefine mem[a]; endif;
  endfor;
end;

procedure post_cmd(l: lane_t; c: cmd_t);
begin
  assert cap[l].ccount < CMD_DEPTH "command queue overrun";
  cap[l].cmd[cap[l].ccount] := c;
  cap[l].ccount := cap[l].ccount + 1;
end;

procedure pop_cmd(l: lane_t);
begin
  for i: 0..CMD_DEPTH-1 do
    if i < CMD_DEPTH - 1 then cap[l].cmd[i] := cap[l].cmd[i + 1]; endif;
  endfor;
  undefine cap[l].cmd[CMD_DEPTH - 1];
  cap[l].ccount := cap[l].ccount - 1;
end;

procedure push_fifo(l: lane_t; w: word_t);
begin
  assert cap[l].fcount < FIFO_DEPTH "prefetch fifo overrun";
  cap[l].fifo[cap[l].fcount] := w;
  cap[l].fcount := cap[l].fcount + 1;
end;

procedure pop_fifo(l: lane_t);
begin
  for i: 0..FIFO_DEPTH-1 do
    if i < FIFO_DEPTH - 1 then cap[l].fifo[i] := cap[l].fifo[i + 1]; endif;
  endfor;
  undefine cap[l].fifo[FIFO_DEPTH - 1];
  cap[l].fcount := cap[l].fcount - 1;
end;

procedure abort_analysis(l: lane_t);
begin
  if ana_busy & ana_lane = l then
    ana_busy := false;
    undefine ana_lane;
  endif;
end;

procedure idle_pointers(l: lane_t);
begin
  undefine cap[l].wseq;
  undefine cap[l].wofs;
  undefine cap[l].anchor;
  undefine cap[l].anaofs;
  undefine cap[l].rd;
  undefine cap[l].rofs;
  undefine cap[l].backlog;
  undefine cap[l].bnd;
  undefine cap[l].bkind;
  undefine cap[l].stop_at;
  cap[l].ana := A_NONE;
  cap[l].rd_en := false;
  cap[l].paused := false;
end;

-- status pulses from tkd_cap, taken by tkd_sch in the cycle they occur
procedure sch_bnd_answer(l: lane_t; e: epoch_t; accepted: boolean);
begin
  if e = sch[l].epoch & sch[l].state != S_ENDING then
    assert sch[l].bnd_out & sch[l].state = S_RUN "boundary answer without a request";
    if !accepted then
      sch[l].bnd_out := false;
    elsif sch[l].bnd_end then
      sch[l].state := S_ENDING;
    endif;
  endif;
end;

procedure sch_passed(l: lane_t; e: epoch_t; pause: boolean);
begin
  if e = sch[l].epoch & sch[l].state != S_ENDING then
    assert sch[l].state = S_RUN & sch[l].bnd_out & !sch[l].bnd_end
      "boundary passed without a request";
    sch[l].bnd_out := false;
    sch[l].paused := pause;
  endif;
end;

procedure sch_ovf(l: lane_t; e: epoch_t);
begin
  if e = sch[l].epoch then
    assert sch[l].state = S_ACQ | sch[l].state = S_RUN | sch[l].state = S_ENDING
      "overflow not expected";
    sch[l].state := S_ENDING;
  endif;
end;

procedure sch_ended(l: lane_t; e: epoch_t);
begin
  if e = sch[l].epoch then
    assert (sch[l].state = S_ENDING | sch[l].state = S_RESETTING) & !sch[l].ended
      "ended not expected";
    sch[l].ended := true;
  endif;
end;

-- overflow at sample s: the burst ends at s - 1
procedure overflow(l: lane_t; s: seq_t);
begin
  cap[l].phase := P_STOP;
  g_end[l] := s;
  sch_ovf(l, cap[l].epoch);
  if !cap[l].rd_en then
    cap[l].ended := true;
  elsif cap[l].paused then
    g_end[l] := cap[l].rd;
    cap[l].ended := true;
    cap[l].paused := false;
  else
    assert cap[l].backlog > 0 "overflow with nothing left to flag";
    if !isundefined(cap[l].bnd) then
      if ahead(cap[l].rd, cap[l].bnd) <= ahead(cap[l].rd, s) then
        g_end[l] := cap[l].bnd;
        cap[l].bkind := B_END;
      else
        cap[l].bnd := s;
        cap[l].bkind := B_END;
      endif;
    else
      cap[l].bnd := s;
      cap[l].bkind := B_END;
    endif;
  endif;
end;

function back(x: epoch_t): epoch_t;
begin
  return (x + EPOCHS - 1) % EPOCHS;
end;

-- the current epoch is kept at zero and older ones count down, which folds equivalent states
procedure advance_epoch(l: lane_t);
begin
  for a: addr_t do
    if !isundefined(mem[a].lane) then
      if mem[a].lane = l then mem[a].epoch := back(mem[a].epoch); endif;
    endif;
  endfor;
  cap[l].epoch := back(cap[l].epoch);
  for i: 0..CMD_DEPTH-1 do
    if !isundefined(cap[l].cmd[i].epoch) then cap[l].cmd[i].epoch := back(cap[l].cmd[i].epoch); endif;
  endfor;
  for i: 0..FIFO_DEPTH-1 do
    if !isundefined(cap[l].fifo[i].epoch) then cap[l].fifo[i].epoch := back(cap[l].fifo[i].epoch); endif;
  endfor;
  for i: 0..PIPE_DEPTH-1 do
    if !isundefined(llr[l].pipe[i].epoch) then llr[l].pipe[i].epoch := back(llr[l].pipe[i].epoch); endif;
  endfor;
  if !isundefined(llr[l].open_epoch) then llr[l].open_epoch := back(llr[l].open_epoch); endif;
  if !isundefined(ddc[l].out.epoch) then ddc[l].out.epoch := back(ddc[l].out.epoch); endif;
  undefine result[l];
  sch[l].epoch := 0;
  ddc[l].epoch := 0;
  llr[l].epoch := 0;
  undefine llr[l].next;
end;

function sh(x: seq_t; d: seq_t): seq_t;
begin
  return (x + SEQ_MOD - d) % SEQ_MOD;
end;

-- sequence numbers are kept relative to the lane writer to fold equivalent states
procedure normalize(l: lane_t);
var d: seq_t;
begin
  d := ddc[l].seq;
  ddc[l].seq := 0;
  if !isundefined(ddc[l].out.seq) then ddc[l].out.seq := sh(ddc[l].out.seq, d); endif;
  for a: addr_t do
    if !isundefined(mem[a].lane) then
      if mem[a].lane = l then mem[a].seq := sh(mem[a].seq, d); endif;
    endif;
  endfor;
  if !isundefined(cap[l].wseq) then cap[l].wseq := sh(cap[l].wseq, d); endif;
  if !isundefined(cap[l].anchor) then cap[l].anchor := sh(cap[l].anchor, d); endif;
  if !isundefined(cap[l].rd) then cap[l].rd := sh(cap[l].rd, d); endif;
  if !isundefined(cap[l].bnd) then cap[l].bnd := sh(cap[l].bnd, d); endif;
  if !isundefined(cap[l].stop_at) then cap[l].stop_at := sh(cap[l].stop_at, d); endif;
  for i := 0 to FIFO_DEPTH - 1 do
    if !isundefined(cap[l].fifo[i].seq) then cap[l].fifo[i].seq := sh(cap[l].fifo[i].seq, d); endif;
  endfor;
  for i := 0 to CMD_DEPTH - 1 do
    if !isundefined(cap[l].cmd[i].seq) then cap[l].cmd[i].seq := sh(cap[l].cmd[i].seq, d); endif;
  endfor;
  for i := 0 to PIPE_DEPTH - 1 do
    if !isundefined(llr[l].pipe[i].seq) then llr[l].pipe[i].seq := sh(llr[l].pipe[i].seq, d); endif;
  endfor;
  if !isundefined(llr[l].next) then llr[l].next := sh(llr[l].next, d); endif;
  if !isundefined(g_end[l]) then g_end[l] := sh(g_end[l], d); endif;
end;

startstate "reset"
var c: cmd_t;
begin
  undefine mem;
  undefine ana_lane;
  ana_busy := false;
  undefine result;
  undefine g_end;
  for l: lane_t do
    undefine cap[l];
    cap[l].phase := P_IDLE;
    cap[l].epoch := 0;
    cap[l].base := l * RING_UNITS;
    idle_pointers(l);
    cap[l].ended := false;
    cap[l].drained := false;
    cap[l].fcount := 0;
    cap[l].ccount := 0;

    undefine sch[l];
    sch[l].state := S_ACQ;
    sch[l].epoch := 0;
    sch[l].bnd_out := false;
    sch[l].bnd_end := false;
    sch[l].paused := false;
    sch[l].ring_pend := false;
    sch[l].ended := false;
    sch[l].demod := false;
    sch[l].reset_seen := false;

    flags_out[l] := 0;

    undefine llr[l];
    llr[l].epoch := 0;
    llr[l].open := false;
    llr[l].pcount := 0;

    undefine ddc[l];
    ddc[l].epoch := 0;
    ddc[l].seq := 0;
  endfor;

  for l: lane_t do
    undefine c;
    c.kind := C_RESTART;
    c.epoch := 0;
    post_cmd(l, c);
  endfor;
end;

ruleset l: lane_t do

  -- lane writer
  rule "ddc sample"
    isundefined(ddc[l].out.seq)
  ==>
  begin
    ddc[l].out.seq := ddc[l].seq;
    ddc[l].out.epoch := ddc[l].epoch;
    ddc[l].seq := inc(ddc[l].seq);
    normalize(l);
  end;

  rule "cap write"
    !isundefined(ddc[l].out.seq)
  ==>
  var s: sample_t;
      a: addr_t;
      held: boolean;
  begin
    s := ddc[l].out;
    undefine ddc[l].out;

    if s.epoch = cap[l].epoch then
      switch cap[l].phase
      case P_CAPTURE:
        if isundefined(cap[l].anchor) then
          cap[l].anchor := (s.seq + ANCHOR_GAP) % SEQ_MOD;
          cap[l].rd := cap[l].anchor;
          cap[l].wseq := s.seq;
        endif;
        assert s.seq = cap[l].wseq "lane sample out of sequence";
        a := cap[l].base * UNIT + cap[l].wofs;
        assert isundefined(mem[a].lane) "capture write over a live cell";
        mem[a].lane := l;
        mem[a].epoch := cap[l].epoch;
        mem[a].seq := s.seq;
        cap[l].wofs := cap[l].wofs + 1;
        cap[l].wseq := inc(s.seq);
        if cap[l].wofs = CAP_LEN then
          cap[l].phase := P_SKIP;
          cap[l].ana := A_READY;
          cap[l].backlog := 0;
        endif;

      case P_SKIP, P_RUN:
        assert s.seq = cap[l].wseq "lane sample out of sequence";
        cap[l].wseq := inc(s.seq);
        if cap[l].phase = P_SKIP & s.seq = cap[l].anchor then
          cap[l].phase := P_RUN;
          cap[l].rofs := cap[l].wofs;
        endif;
        if cap[l].phase = P_RUN then
          if !isundefined(cap[l].stop_at) & s.seq = cap[l].stop_at then
            cap[l].phase := P_STOP;
          else
            held := cap[l].ana != A_DONE & cap[l].wofs < CAP_LEN;
            if held | cap[l].backlog = RING then
              overflow(l, s.seq);
            else
              a := cap[l].base * UNIT + cap[l].wofs;
              assert isundefined(mem[a].lane) "ring write over a live cell";
              mem[a].lane := l;
              mem[a].epoch := cap[l].epoch;
              mem[a].seq := s.seq;
              cap[l].wofs := (cap[l].wofs + 1) % RING;
              cap[l].backlog := cap[l].backlog + 1;
            endif;
          endif;
        endif;

      else
      endswitch;
    endif;
  end;

  -- analysis reader, one capture at a time
  rule "analysis start"
    !ana_busy & cap[l].ana = A_READY
  ==>
  begin
    ana_busy := true;
    ana_lane := l;
    cap[l].ana := A_READING;
    cap[l].anaofs := 0;
  end;

  rule "analysis read"
    ana_busy & ana_lane = l
  ==>
  var a: addr_t;
  begin
    a := cap[l].base * UNIT + cap[l].anaofs;
    assert !isundefined(mem[a].lane) "analysis read of an empty cell";
    assert mem[a].lane = l "analysis read of another lane's cell";
    assert mem[a].epoch = cap[l].epoch "analysis read of a stale cell";
    assert mem[a].seq = (cap[l].anchor + SEQ_MOD - ANCHOR_GAP + cap[l].anaofs) % SEQ_MOD
      "analysis read of the wrong sample";
    undefine mem[a];
    cap[l].anaofs := cap[l].anaofs + 1;
    if cap[l].anaofs = CAP_LEN then
      cap[l].ana := A_DONE;
      undefine cap[l].anaofs;
      ana_busy := false;
      undefine ana_lane;
      if !isundefined(result[l]) then
        assert result[l] != sch[l].epoch "analysis result overrun";
      endif;
      if cap[l].epoch = sch[l].epoch then
        result[l] := cap[l].epoch;
      else
        undefine result[l];
      endif;
    endif;
  end;

  -- demod reader into the prefetch fifo
  rule "demod read"
    cap[l].rd_en & !cap[l].paused & !cap[l].ended
    & (cap[l].phase = P_RUN | cap[l].phase = P_STOP)
    & cap[l].backlog > 0 & cap[l].fcount < FIFO_DEPTH
    & !exists i: 0..CMD_DEPTH-1 do
         i < cap[l].ccount & cap[l].cmd[i].kind = C_BND & cap[l].cmd[i].lag = CMD_LAG_MAX
       endexists
  ==>
  var a: addr_t;
      w: word_t;
  begin
    a := cap[l].base * UNIT + cap[l].rofs;
    assert !isundefined(mem[a].lane) "demod read of an empty cell";
    assert mem[a].lane = l "demod read of another lane's cell";
    assert mem[a].epoch = cap[l].epoch "demod read of a stale cell";
    assert mem[a].seq = cap[l].rd "demod read of the wrong sample";
    undefine mem[a];

    w.epoch := cap[l].epoch;
    w.seq := cap[l].rd;
    w.token := false;
    w.flag := !isundefined(cap[l].bnd) & inc(cap[l].rd) = cap[l].bnd;
    push_fifo(l, w);

    cap[l].rd := inc(cap[l].rd);
    cap[l].rofs := (cap[l].rofs + 1) % RING;
    cap[l].backlog := cap[l].backlog - 1;

    for i := 0 to CMD_DEPTH - 1 do
      if i < cap[l].ccount & cap[l].cmd[i].kind = C_BND then
        cap[l].cmd[i].lag := cap[l].cmd[i].lag + 1;
      endif;
    endfor;

    if w.flag then
      switch cap[l].bkind
      case B_COMMIT:
        sch_passed(l, cap[l].epoch, false);
      case B_PAUSE:
        cap[l].paused := true;
        sch_passed(l, cap[l].epoch, true);
      case B_END:
        cap[l].ended := true;
      endswitch;
      undefine cap[l].bnd;
      undefine cap[l].bkind;
    endif;
  end;

  -- the end flag or reset close token has left the prefetch fifo
  rule "lane drained"
    (cap[l].phase = P_STOP | cap[l].phase = P_RESET) & cap[l].ended
    & !cap[l].drained & cap[l].fcount = 0
  ==>
  begin
    cap[l].drained := true;
    sch_ended(l, cap[l].epoch);
  end;

  rule "release old ring"
    !isundefined(cap[l].old)
  ==>
  begin
    clear_region(cap[l].old);
    undefine cap[l].old;
  end;

  -- commands from tkd_sch
  rule "cap command"
    cap[l].ccount > 0
  ==>
  var c: cmd_t;
      d: seq_t;
      w: word_t;
  begin
    c := cap[l].cmd[0];
    pop_cmd(l);

    switch c.kind
    case C_RESTART:
      assert cap[l].phase = P_IDLE
        | ((cap[l].phase = P_STOP | cap[l].phase = P_RESET) & cap[l].drained)
        "restart while the lane is busy";
      abort_analysis(l);
      clear_region(cap[l].base);
      if !isundefined(cap[l].pend) then
        cap[l].old := cap[l].base;
        cap[l].base := cap[l].pend;
        undefine cap[l].pend;
      endif;
      cap[l].epoch := c.epoch;
      idle_pointers(l);
      cap[l].ended := false;
      cap[l].drained := false;
      cap[l].wofs := 0;
      cap[l].phase := P_CAPTURE;

    case C_DEMOD:
      if cap[l].phase != P_STOP then
      assert (cap[l].phase = P_SKIP | cap[l].phase = P_RUN)
        & cap[l].ana = A_DONE & !cap[l].rd_en
        "demod enable in a state that does not expect it";
      cap[l].rd_en := true;
      endif;

    case C_BND:
      if cap[l].phase = P_STOP then
        sch_bnd_answer(l, cap[l].epoch, false);
      else
      assert (cap[l].phase = P_SKIP | cap[l].phase = P_RUN) & cap[l].rd_en
        & isundefined(cap[l].bnd) & !cap[l].ended
        "boundary in a state that does not expect it";
      d := ahead(cap[l].rd, c.seq);
      if d = 0 | d > BND_REACH then
        sch_bnd_answer(l, cap[l].epoch, false);
      else
        cap[l].bnd := c.seq;
        cap[l].bkind := c.bkind;
        if c.bkind = B_END then
          g_end[l] := c.seq;
          if cap[l].phase = P_RUN & d < cap[l].backlog then
            cap[l].phase := P_STOP;
          else
            cap[l].stop_at := c.seq;
          endif;
        endif;
        sch_bnd_answer(l, cap[l].epoch, true);
      endif;
      endif;

    case C_RESUME:
      if cap[l].phase != P_STOP then
        assert cap[l].paused "resume while not paused";
        cap[l].paused := false;
      endif;

    case C_END:
      if cap[l].phase != P_STOP then
        assert (cap[l].phase = P_CAPTURE | cap[l].phase = P_SKIP | cap[l].phase = P_RUN)
          & !cap[l].rd_en
          "acquisition end in a state that does not expect it";
        abort_analysis(l);
        cap[l].phase := P_STOP;
        cap[l].ended := true;
      endif;

    case C_RESET:
      assert cap[l].phase != P_RESET "reset while in reset";
      abort_analysis(l);
      w.epoch := cap[l].epoch;
      undefine w.seq;
      w.flag := true;
      w.token := true;
      undefine cap[l].fifo;
      cap[l].fcount := 0;
      push_fifo(l, w);
      cap[l].epoch := c.epoch;
      idle_pointers(l);
      cap[l].ended := true;
      cap[l].drained := false;
      cap[l].phase := P_RESET;
    endswitch;
  end;

  -- tkd_tim pops, from reserved slots when live, spare slots in replay
  rule "live pop"
    !replay(l) & cap[l].fcount > 0 & llr[l].pcount < PIPE_DEPTH
  ==>
  begin
    if cap[l].fifo[0].flag then flags_out[l] := flags_out[l] + 1; endif;
    llr[l].pipe[llr[l].pcount] := cap[l].fifo[0];
    llr[l].pcount := llr[l].pcount + 1;
    pop_fifo(l);
  end;

  rule "replay pop"
    replay(l) & cap[l].fcount > 0 & llr[l].pcount < PIPE_DEPTH
  ==>
  begin
    if cap[l].fifo[0].flag then flags_out[l] := flags_out[l] + 1; endif;
    llr[l].pipe[llr[l].pcount] := cap[l].fifo[0];
    llr[l].pcount := llr[l].pcount + 1;
    pop_fifo(l);
  end;

  -- last demod unit
  rule "llr word"
    llr[l].pcount > 0
  ==>
  var w: word_t;
  begin
    w := llr[l].pipe[0];
    for i: 0..PIPE_DEPTH-1 do
      if i < PIPE_DEPTH - 1 then llr[l].pipe[i] := llr[l].pipe[i + 1]; endif;
    endfor;
    undefine llr[l].pipe[PIPE_DEPTH - 1];
    llr[l].pcount := llr[l].pcount - 1;

    if w.flag then flags_out[l] := flags_out[l] - 1; endif;

    if w.epoch != llr[l].epoch then
      if w.flag & llr[l].open then
        if llr[l].open_epoch = w.epoch then
          llr[l].open := false;
          undefine llr[l].open_epoch;
        endif;
      endif;
    else
      assert !w.token "close token carries the current epoch";
      if isundefined(llr[l].next) then
        assert w.seq = cap[l].anchor "first demod sample is not the anchor";
      else
        assert w.seq = llr[l].next "demod sample lost or duplicated";
      endif;
      llr[l].next := inc(w.seq);
      if !llr[l].open then
        llr[l].open := true;
        llr[l].open_epoch := w.epoch;
      endif;
      if w.flag then
        llr[l].open := false;
        undefine llr[l].open_epoch;
      endif;
    endif;
  end;

  -- tkd_sch
  rule "sch result"
    !isundefined(result[l])
  ==>
  var c: cmd_t;
  begin
    if result[l] != sch[l].epoch | sch[l].state != S_ACQ | sch[l].demod then
      assert result[l] != sch[l].epoch | sch[l].state = S_ENDING | sch[l].state = S_RESETTING
        "current result where none is expected";
      undefine result[l];
    elsif DEMOD & cap[l].ccount < CMD_DEPTH then
      undefine result[l];
      undefine c;
      c.kind := C_DEMOD;
      post_cmd(l, c);
      sch[l].demod := true;
      sch[l].state := S_RUN;
    endif;
  end;

  rule "sch result fails"
    !isundefined(result[l]) & result[l] = sch[l].epoch & sch[l].state = S_ACQ
    & !sch[l].demod & cap[l].ccount < CMD_DEPTH
  ==>
  var c: cmd_t;
  begin
    undefine result[l];
    undefine c;
    c.kind := C_END;
    post_cmd(l, c);
    sch[l].state := S_ENDING;
  end;

  ruleset k: 1..BND_REACH do
  ruleset kind: bnd_kind_t do
  rule "sch boundary"
    sch[l].state = S_RUN & !sch[l].bnd_out & !sch[l].paused
    & cap[l].ccount < CMD_DEPTH & !isundefined(cap[l].rd)
  ==>
  var c: cmd_t;
  begin
    undefine c;
    c.kind := C_BND;
    c.seq := (cap[l].rd + k) % SEQ_MOD;
    c.bkind := kind;
    c.lag := 0;
    post_cmd(l, c);
    sch[l].bnd_out := true;
    sch[l].bnd_end := kind = B_END;
  end;
  endruleset;
  endruleset;

  rule "sch resume"
    sch[l].state = S_RUN & sch[l].paused & cap[l].ccount < CMD_DEPTH
  ==>
  var c: cmd_t;
  begin
    undefine c;
    c.kind := C_RESUME;
    post_cmd(l, c);
    sch[l].paused := false;
  end;

  rule "sch restart"
    (sch[l].state = S_ENDING | sch[l].state = S_RESETTING) & sch[l].ended
    & (!EPOCH_AFTER_CLOSE | flags_out[l] = 0) & cap[l].ccount < CMD_DEPTH
  ==>
  var c: cmd_t;
  begin
    if sch[l].state = S_ENDING & cap[l].rd_en then
      assert !llr[l].open "restart with the burst still open";
      assert llr[l].pcount = 0 & cap[l].fcount = 0 "restart with old samples in flight";
      assert !isundefined(llr[l].next) & llr[l].next = g_end[l]
        "burst did not end at its last intact sample";
    endif;
    if sch[l].state = S_RESETTING then
      assert !llr[l].open "reset left the burst open";
    endif;
    undefine g_end[l];
    undefine c;
    c.kind := C_RESTART;
    if sch[l].state = S_ENDING then
      advance_epoch(l);
    endif;
    c.epoch := sch[l].epoch;
    post_cmd(l, c);
    sch[l].state := S_ACQ;
    sch[l].bnd_out := false;
    sch[l].bnd_end := false;
    sch[l].paused := false;
    sch[l].ended := false;
    sch[l].demod := false;
    sch[l].ring_pend := false;
  end;

  rule "sch reset"
    RESETS & sch[l].state != S_RESETTING & cap[l].ccount < CMD_DEPTH
  ==>
  var c: cmd_t;
  begin
    undefine c;
    c.kind := C_RESET;
    advance_epoch(l);
    c.epoch := sch[l].epoch;
    post_cmd(l, c);
    undefine g_end[l];
    sch[l].state := S_RESETTING;
    sch[l].bnd_out := false;
    sch[l].bnd_end := false;
    sch[l].paused := false;
    sch[l].ended := false;
    sch[l].demod := false;
  end;

  -- a free region, one that overlaps both rings, and lane 0's first ring
  ruleset b: base_t do
  rule "ring request"
    MOVES & (b = 0 | b = 3 | b = MEM_UNITS - RING_UNITS) & !sch[l].ring_pend
  ==>
  begin
    if !conflict(b) then
      cap[l].pend := b;
      sch[l].ring_pend := true;
    endif;
  end;
  endruleset;

endruleset;

invariant "rings of two lanes never overlap"
  forall l: lane_t do forall m: lane_t do
    l = m
    | (!overlaps(cap[l].base, cap[m].base)
       & (isundefined(cap[l].pend) | !overlaps(cap[l].pend, cap[m].base))
       & (isundefined(cap[l].old) | !overlaps(cap[l].old, cap[m].base))
       & (isundefined(cap[l].pend) | isundefined(cap[m].pend) | !overlaps(cap[l].pend, cap[m].pend)))
  endforall endforall;

invariant "live cells lie in their own lane's ring"
  forall a: addr_t do
    isundefined(mem[a].lane)
    | in_region(a, cap[mem[a].lane].base)
    | (!isundefined(cap[mem[a].lane].old) & in_region(a, cap[mem[a].lane].old))
  endforall;

invariant "epochs in flight stay distinguishable"
  forall l: lane_t do
    forall i: 0..PIPE_DEPTH-1 do
      i >= llr[l].pcount
      | llr[l].pipe[i].epoch = llr[l].epoch
      | (llr[l].pipe[i].epoch + 1) % EPOCHS = llr[l].epoch
    endforall
  endforall;

liveness "lane 0 can start a new capture"
  cap[0].phase = P_CAPTURE;

liveness "last lane can start a new capture"
  cap[LANES - 1].phase = P_CAPTURE;
