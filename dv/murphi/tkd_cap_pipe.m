-- to fold equivalent states, sequence numbers are kept relative to the lane
-- writer, the lane generation is kept at zero with older ones counting down,
-- and a word is cleared once every sample in it has been requested

const
  LANES: 2;
  WORD: 2;
  RING_WORDS: 4;
  RING: 8;
  MEM_WORDS: LANES * RING_WORDS;
  FIFO: 4;
  GAP: 1;
  SEQ_MOD: 32;
  BND_REACH: 3;
  SPACING: 4;
  WAIT_MAX: 4;
  ANA_WAIT_MAX: 8;
  CHECK_WAIT: true;
  BOUNDARIES: true;
  RESETS: true;
  GEN_CHECK: true;
  GENS: 4;
  LATE_CHECK_NEXT: true;
  OVERFLOW_SLACK: 0;

type
  lane_t: 0..LANES-1;
  seq_t: 0..SEQ_MOD-1;
  rword_t: 0..RING_WORDS-1;
  addr_t: 0..MEM_WORDS-1;
  fifo_t: 0..FIFO;
  count_t: 0..WORD;
  wait_t: 0..WAIT_MAX;
  ana_wait_t: 0..ANA_WAIT_MAX;
  gap_t: 0..SPACING-1;
  gen_t: 0..GENS-1;
  phase_t: enum { P_CAPTURE, P_SKIP, P_RUN, P_STOP };
  kind_t: enum { K_DEMOD, K_ANA };
  event_t: enum { E_NONE, E_BND1, E_BND2, E_BND3, E_END1, E_RESUME, E_RESET };

  cell_t: record
    lane: lane_t;
    seq0: seq_t;
  end;

  stage_t: record
    kind: kind_t;
    lane: lane_t;
    gen: gen_t;
    seq0: seq_t;
    n: count_t;
    flag: boolean;
    want: seq_t;
    tag: cell_t;
  end;

  lane_st: record
    phase: phase_t;
    gen: gen_t;
    wseq: seq_t;
    stg: 0..WORD-1;
    wb: boolean;
    wb_seq0: seq_t;
    wb_cap: boolean;
    wtop: seq_t;
    cap_seq0: seq_t;
    cap_held: boolean;
    cap_in_ring: boolean;
    ana_ready: boolean;
    anchor: seq_t;
    rd_en: boolean;
    rd: seq_t;
    inflight: 0..2*WORD;
    bnd: seq_t;
    bnd_end: boolean;
    ended: boolean;
    fcount: fifo_t;
    fhead: seq_t;
    fflag: seq_t;
    expect: seq_t;
    g_due: seq_t;
    wait: wait_t;
  end;

var
  mem: array [addr_t] of cell_t;
  lane: array [lane_t] of lane_st;
  s1: stage_t;
  s2: stage_t;
  wr_rr: lane_t;
  rd_rr: lane_t;
  ana_rr: lane_t;
  ana_wait: ana_wait_t;
  gap: array [lane_t] of gap_t;

function inc(x: seq_t; n: 0..SEQ_MOD): seq_t;
begin
  return (x + n) % SEQ_MOD;
end;

function ahead(origin: seq_t; target: seq_t): seq_t;
begin
  return (target + SEQ_MOD - origin) % SEQ_MOD;
end;

-- post-anchor data starts at ring word 1, the capture holds word 0
function ring_word(l: lane_t; q: seq_t): rword_t;
begin
  return (1 + (ahead(lane[l].anchor, q) % RING) / WORD) % RING_WORDS;
end;

function address(l: lane_t; w: rword_t): addr_t;
begin
  return l * RING_WORDS + w;
end;

function demod_ready(l: lane_t): boolean;
begin
  return lane[l].rd_en & !lane[l].ended & !isundefined(lane[l].wtop)
    & ahead(lane[l].rd, lane[l].wtop) > 0
    & ahead(lane[l].rd, lane[l].wtop) <= RING
    & (isundefined(lane[l].bnd) | lane[l].rd != lane[l].bnd)
    & lane[l].fcount + lane[l].inflight + WORD <= FIFO;
end;

procedure shift_lane(l: lane_t);
var d: seq_t;
begin
  d := lane[l].wseq;
  lane[l].wseq := 0;
  if !isundefined(lane[l].wb_seq0) then lane[l].wb_seq0 := ahead(d, lane[l].wb_seq0); endif;
  if !isundefined(lane[l].wtop) then lane[l].wtop := ahead(d, lane[l].wtop); endif;
  if !isundefined(lane[l].cap_seq0) then lane[l].cap_seq0 := ahead(d, lane[l].cap_seq0); endif;
  if !isundefined(lane[l].anchor) then
    lane[l].anchor := ahead(d, lane[l].anchor);
    if lane[l].rd_en then
      lane[l].anchor := lane[l].anchor % RING;
    endif;
  endif;
  if !isundefined(lane[l].rd) then lane[l].rd := ahead(d, lane[l].rd); endif;
  if !isundefined(lane[l].bnd) then lane[l].bnd := ahead(d, lane[l].bnd); endif;
  if !isundefined(lane[l].fhead) then lane[l].fhead := ahead(d, lane[l].fhead); endif;
  if !isundefined(lane[l].fflag) then lane[l].fflag := ahead(d, lane[l].fflag); endif;
  if !isundefined(lane[l].expect) then lane[l].expect := ahead(d, lane[l].expect); endif;
  if !isundefined(lane[l].g_due) then lane[l].g_due := ahead(d, lane[l].g_due); endif;
  for a: addr_t do
    if !isundefined(mem[a].lane) then
      if mem[a].lane = l then mem[a].seq0 := ahead(d, mem[a].seq0); endif;
    endif;
  endfor;
  if !isundefined(s1.lane) then
    if s1.lane = l then
      if !isundefined(s1.seq0) then s1.seq0 := ahead(d, s1.seq0); endif;
      if !isundefined(s1.want) then s1.want := ahead(d, s1.want); endif;
    endif;
    if !isundefined(s1.tag.lane) then
      if s1.tag.lane = l then s1.tag.seq0 := ahead(d, s1.tag.seq0); endif;
    endif;
  endif;
  if !isundefined(s2.lane) then
    if s2.lane = l then
      if !isundefined(s2.seq0) then s2.seq0 := ahead(d, s2.seq0); endif;
      if !isundefined(s2.want) then s2.want := ahead(d, s2.want); endif;
    endif;
    if !isundefined(s2.tag.lane) then
      if s2.tag.lane = l then s2.tag.seq0 := ahead(d, s2.tag.seq0); endif;
    endif;
  endif;
end;

procedure restart_lane(l: lane_t);
begin
  lane[l].phase := P_CAPTURE;
  if !isundefined(s1.lane) then
    if s1.lane = l then s1.gen := (s1.gen + GENS - 1) % GENS; endif;
  endif;
  if !isundefined(s2.lane) then
    if s2.lane = l then s2.gen := (s2.gen + GENS - 1) % GENS; endif;
  endif;
  lane[l].stg := 0;
  lane[l].wb := false;
  undefine lane[l].wb_seq0;
  undefine lane[l].wb_cap;
  undefine lane[l].wtop;
  undefine lane[l].cap_seq0;
  lane[l].cap_held := false;
  lane[l].cap_in_ring := false;
  lane[l].ana_ready := false;
  undefine lane[l].anchor;
  lane[l].rd_en := false;
  undefine lane[l].rd;
  lane[l].inflight := 0;
  undefine lane[l].bnd;
  lane[l].bnd_end := false;
  lane[l].ended := false;
  lane[l].fcount := 0;
  undefine lane[l].fhead;
  undefine lane[l].fflag;
  undefine lane[l].expect;
  undefine lane[l].g_due;
  lane[l].wait := 0;
end;

-- the burst ends at the last sample written, or at an earlier pending boundary
procedure overflow(l: lane_t);
begin
  lane[l].phase := P_STOP;
  lane[l].wb := false;
  undefine lane[l].wb_seq0;
  undefine lane[l].wb_cap;
  lane[l].stg := 0;
  if !lane[l].rd_en then
    lane[l].ended := true;
  elsif !isundefined(lane[l].bnd)
        & ahead(lane[l].rd, lane[l].bnd) <= ahead(lane[l].rd, lane[l].wtop) then
    lane[l].bnd_end := true;
    if lane[l].rd = lane[l].bnd then lane[l].ended := true; endif;
  else
    assert lane[l].rd != lane[l].wtop "overflow with the last intact sample already read";
    lane[l].bnd := lane[l].wtop;
    lane[l].bnd_end := true;
  endif;
end;

startstate "reset"
begin
  undefine mem;
  undefine s1;
  undefine s2;
  wr_rr := 0;
  rd_rr := 0;
  ana_rr := 0;
  ana_wait := 0;
  for l: lane_t do
    gap[l] := 0;
    undefine lane[l];
    lane[l].gen := 0;
    lane[l].wseq := 0;
    restart_lane(l);
  endfor;
end;

ruleset in0: boolean do
ruleset in1: boolean do
ruleset pop: 0..LANES do
ruleset el: lane_t do
ruleset ev: event_t do
rule "cycle"
  (in0 -> gap[0] = 0) & (in1 -> (LANES > 1 & gap[LANES-1] = 0))
  & (pop = LANES | lane[pop].fcount > 0)
  & (ev = E_NONE -> el = 0)
  & (ev = E_RESET -> RESETS)
  & ((ev = E_BND1 | ev = E_BND2 | ev = E_BND3 | ev = E_END1)
     -> (BOUNDARIES & lane[el].rd_en & !lane[el].ended & lane[el].phase != P_STOP
         & isundefined(lane[el].bnd) & isundefined(lane[el].g_due)))
  & (ev = E_RESUME -> (!isundefined(lane[el].bnd) & !lane[el].bnd_end
                       & lane[el].rd = lane[el].bnd))
==>
var
  wr_go: boolean;
  wr_lane: lane_t;
  rd_go: boolean;
  rd_lane: lane_t;
  an_go: boolean;
  an_lane: lane_t;
  issue: stage_t;
  have_issue: boolean;
  ret: stage_t;
  a: addr_t;
  w: rword_t;
  q: seq_t;
  n: count_t;
  stop: seq_t;
  room: seq_t;
  arrive: array [lane_t] of boolean;
  rd_next: array [lane_t] of seq_t;
  k: seq_t;
begin
  arrive[0] := in0;
  arrive[LANES-1] := (LANES = 1 & in0) | (LANES > 1 & in1);
  have_issue := false;
  undefine issue;

  -- arbitration, writes first
  wr_go := false;
  for i: 0..LANES-1 do
    if !wr_go then
      if lane[(wr_rr + i) % LANES].wb then
        wr_go := true;
        wr_lane := (wr_rr + i) % LANES;
      endif;
    endif;
  endfor;

  rd_go := false;
  if !wr_go then
    for i: 0..LANES-1 do
      if !rd_go then
        if demod_ready((rd_rr + i) % LANES) then
          rd_go := true;
          rd_lane := (rd_rr + i) % LANES;
        endif;
      endif;
    endfor;
  endif;

  an_go := false;
  if !wr_go & !rd_go then
    for i: 0..LANES-1 do
      if !an_go then
        if lane[(ana_rr + i) % LANES].ana_ready then
          an_go := true;
          an_lane := (ana_rr + i) % LANES;
        endif;
      endif;
    endfor;
  endif;

  -- progress bounds
  for l: lane_t do
    if CHECK_WAIT & demod_ready(l) & !(rd_go & rd_lane = l) then
      assert lane[l].wait < WAIT_MAX "demod prefetch starved";
      lane[l].wait := lane[l].wait + 1;
    else
      lane[l].wait := 0;
    endif;
  endfor;
  if CHECK_WAIT & (lane[0].ana_ready | lane[LANES-1].ana_ready) & !an_go then
    assert ana_wait < ANA_WAIT_MAX "analysis read starved";
    ana_wait := ana_wait + 1;
  else
    ana_wait := 0;
  endif;

  for l: lane_t do
    if isundefined(lane[l].rd) then undefine rd_next[l]; else rd_next[l] := lane[l].rd; endif;
  endfor;

  -- sram write
  if wr_go then
    wr_rr := (wr_lane + 1) % LANES;
    if lane[wr_lane].wb_cap then
      w := 0;
    else
      w := ring_word(wr_lane, lane[wr_lane].wb_seq0);
    endif;
    q := lane[wr_lane].wb_seq0;
    if !lane[wr_lane].wb_cap
       & ((w = 0 & lane[wr_lane].cap_in_ring & lane[wr_lane].cap_held)
          | (lane[wr_lane].rd_en & ahead(lane[wr_lane].rd, q) > RING - WORD + OVERFLOW_SLACK)
          | (!lane[wr_lane].rd_en & ahead(lane[wr_lane].anchor, q) > RING - WORD + OVERFLOW_SLACK)) then
      overflow(wr_lane);
    else
      a := address(wr_lane, w);
      assert isundefined(mem[a].lane) "write over a word still needed";
      mem[a].lane := wr_lane;
      mem[a].seq0 := q;
      if lane[wr_lane].wb_cap then
        lane[wr_lane].cap_in_ring := true;
        lane[wr_lane].cap_held := true;
        lane[wr_lane].ana_ready := true;
      else
        if w = 0 then lane[wr_lane].cap_in_ring := false; endif;
        lane[wr_lane].wtop := inc(q, WORD);
      endif;
      lane[wr_lane].wb := false;
      undefine lane[wr_lane].wb_seq0;
      undefine lane[wr_lane].wb_cap;
    endif;
  endif;

  -- sram demod read, the pointer moves at issue
  if rd_go then
    rd_rr := (rd_lane + 1) % LANES;
    q := lane[rd_lane].rd;
    w := ring_word(rd_lane, q);
    room := WORD - (ahead(lane[rd_lane].anchor, q) % WORD);
    n := room;
    if ahead(q, lane[rd_lane].wtop) < n then n := ahead(q, lane[rd_lane].wtop); endif;
    if !isundefined(lane[rd_lane].bnd) then
      if ahead(q, lane[rd_lane].bnd) < n then n := ahead(q, lane[rd_lane].bnd); endif;
    endif;
    assert n > 0 "empty demod read";
    a := address(rd_lane, w);
    issue.kind := K_DEMOD;
    issue.lane := rd_lane;
    issue.gen := lane[rd_lane].gen;
    issue.seq0 := q;
    issue.n := n;
    issue.flag := !isundefined(lane[rd_lane].bnd) & inc(q, n) = lane[rd_lane].bnd;
    issue.want := inc(q, SEQ_MOD - (ahead(lane[rd_lane].anchor, q) % WORD));
    issue.tag := mem[a];
    have_issue := true;
    if n = room then undefine mem[a]; endif;
    rd_next[rd_lane] := inc(q, n);
    lane[rd_lane].inflight := lane[rd_lane].inflight + WORD;
  endif;

  -- sram analysis read, the capture is released at issue
  if an_go then
    ana_rr := (an_lane + 1) % LANES;
    a := address(an_lane, 0);
    issue.kind := K_ANA;
    issue.lane := an_lane;
    issue.gen := lane[an_lane].gen;
    issue.want := lane[an_lane].cap_seq0;
    issue.tag := mem[a];
    undefine mem[a];
    have_issue := true;
    lane[an_lane].ana_ready := false;
    lane[an_lane].cap_held := false;
  endif;

  -- read data returns two cycles after issue
  ret := s2;
  s2 := s1;
  if have_issue then s1 := issue; else undefine s1; endif;

  if !isundefined(ret.lane) then
    if GEN_CHECK & ret.gen != lane[ret.lane].gen then
    else
      assert !isundefined(ret.tag.lane) "read of an empty word";
      assert ret.tag.lane = ret.lane "read of another lane's word";
      assert ret.tag.seq0 = ret.want "read returned a word that was overwritten";
      if ret.kind = K_ANA then
        if lane[ret.lane].phase != P_STOP then
        lane[ret.lane].rd_en := true;
        lane[ret.lane].rd := lane[ret.lane].anchor;
        rd_next[ret.lane] := lane[ret.lane].anchor;
        lane[ret.lane].expect := lane[ret.lane].anchor;
        endif;
      else
        lane[ret.lane].inflight := lane[ret.lane].inflight - WORD;
        assert lane[ret.lane].fcount + ret.n <= FIFO "prefetch fifo overrun";
        if lane[ret.lane].fcount = 0 then
          lane[ret.lane].fhead := ret.seq0;
        else
          assert inc(lane[ret.lane].fhead, lane[ret.lane].fcount) = ret.seq0
            "prefetch fifo out of order";
        endif;
        lane[ret.lane].fcount := lane[ret.lane].fcount + ret.n;
        if ret.flag then
          assert isundefined(lane[ret.lane].fflag) "two flags in the prefetch fifo";
          lane[ret.lane].fflag := inc(ret.seq0, ret.n - 1);
        endif;
      endif;
    endif;
  endif;

  -- tkd_tim pops one sample in the cycle over all lanes
  if pop != LANES then
    assert lane[pop].fhead = lane[pop].expect "demod sample lost or duplicated";
    if !isundefined(lane[pop].g_due) then
      if lane[pop].g_due = lane[pop].fhead then
        assert !isundefined(lane[pop].fflag) "boundary sample left without its flag";
        assert lane[pop].fflag = lane[pop].fhead "boundary sample left without its flag";
        undefine lane[pop].g_due;
      endif;
    endif;
    if !isundefined(lane[pop].fflag) then
      if lane[pop].fflag = lane[pop].fhead then
        undefine lane[pop].fflag;
        if lane[pop].bnd_end then
          lane[pop].ended := true;
        endif;
      endif;
    endif;
    lane[pop].expect := inc(lane[pop].expect, 1);
    lane[pop].fcount := lane[pop].fcount - 1;
    if lane[pop].fcount = 0 then
      undefine lane[pop].fhead;
    else
      lane[pop].fhead := inc(lane[pop].fhead, 1);
    endif;
  endif;

  -- tkd_sch boundary requests are checked against the pointer
  if ev = E_BND1 | ev = E_BND2 | ev = E_BND3 | ev = E_END1 then
    switch ev
    case E_BND1, E_END1: k := 1;
    case E_BND2: k := 2;
    else k := 3;
    endswitch;
    if LATE_CHECK_NEXT then
      if ahead(rd_next[el], inc(lane[el].rd, k)) >= 1
         & ahead(rd_next[el], inc(lane[el].rd, k)) <= BND_REACH then
        lane[el].bnd := inc(lane[el].rd, k);
        lane[el].bnd_end := ev = E_END1;
        lane[el].g_due := inc(lane[el].rd, k - 1);
      endif;
    else
      lane[el].g_due := inc(lane[el].rd, k - 1);
      lane[el].bnd := inc(lane[el].rd, k);
      lane[el].bnd_end := ev = E_END1;
    endif;
  endif;
  if ev = E_RESUME then
    undefine lane[el].bnd;
  endif;

  for l: lane_t do
    if isundefined(rd_next[l]) then undefine lane[l].rd; else lane[l].rd := rd_next[l]; endif;
    if lane[l].rd_en & !isundefined(lane[l].bnd) & lane[l].bnd_end & lane[l].rd = lane[l].bnd
       & lane[l].phase != P_STOP then
      lane[l].phase := P_STOP;
      lane[l].stg := 0;
    endif;
  endfor;

  -- lane samples into the staging registers
  for l: lane_t do
    if arrive[l] then
      gap[l] := SPACING - 1;
    elsif gap[l] > 0 then
      gap[l] := gap[l] - 1;
    endif;
  endfor;

  for l: lane_t do
    if arrive[l] & lane[l].phase != P_STOP then
      q := lane[l].wseq;
      lane[l].wseq := inc(q, 1);
      switch lane[l].phase
      case P_CAPTURE:
        if lane[l].stg = 0 then lane[l].cap_seq0 := q; endif;
        if lane[l].stg = WORD - 1 then
          assert !lane[l].wb "capture word lost";
          lane[l].wb := true;
          lane[l].wb_seq0 := lane[l].cap_seq0;
          lane[l].wb_cap := true;
          lane[l].stg := 0;
          lane[l].phase := P_SKIP;
          lane[l].anchor := inc(q, GAP + 1);
        else
          lane[l].stg := lane[l].stg + 1;
        endif;
      case P_SKIP:
        if q = lane[l].anchor then
          lane[l].phase := P_RUN;
          lane[l].wtop := q;
          if WORD = 1 then
            assert !lane[l].wb "write lost";
            lane[l].wb := true;
            lane[l].wb_seq0 := q;
            lane[l].wb_cap := false;
          else
            lane[l].stg := 1;
          endif;
        endif;
      case P_RUN:
        if lane[l].stg = WORD - 1 then
          assert !lane[l].wb "write lost";
          lane[l].wb := true;
          lane[l].wb_seq0 := inc(q, SEQ_MOD - (WORD - 1));
          lane[l].wb_cap := false;
          lane[l].stg := 0;
        else
          lane[l].stg := lane[l].stg + 1;
        endif;
      else
      endswitch;
    endif;
  endfor;

  if ev = E_RESET then
    restart_lane(el);
    for b: addr_t do
      if b / RING_WORDS = el then undefine mem[b]; endif;
    endfor;
  endif;

  for l: lane_t do
    shift_lane(l);
  endfor;
end;
endruleset;
endruleset;
endruleset;
endruleset;
endruleset;

invariant "prefetch credit covers the fifo"
  forall l: lane_t do
    lane[l].fcount + lane[l].inflight <= FIFO
  endforall;

invariant "a lane writes only its own ring"
  forall a: addr_t do
    isundefined(mem[a].lane) | a / RING_WORDS = mem[a].lane
  endforall;
