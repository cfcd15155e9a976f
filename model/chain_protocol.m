-- =============================================================================
-- chain_protocol.m : SYNC, command and calibration messages on a chain
-- =============================================================================
--
-- A master and two modules, A (hop 1) and B (hop 2). The master emits one SYNC
-- frame per boundary. A forwards it to B and calibrates the hop A to B with
-- CAL_REQ and CAL_RESP on the same links. Frames can be lost or corrupted, the
-- master's sequence can jump, and frames can arrive after the next local
-- boundary. Local boundaries of locked modules tick with the master's.
--
-- Left out: timing inside a period, the servo arithmetic, window widths (an
-- edge outside the window is a loss here), more than two modules, more than
-- one phase-count command per run (two commands took three minutes), N above 2,
-- the 64-frame back-off before a failed first calibration run is repeated, and
-- a responder that loses FREQ_SETTLED again once it has it.

const
  SEQ_MOD   : 8;
  HALF      : 4;
  NMAX      : 2;
  QCAP      : 4;
  LOSS_MAX  : 2;
  JUMP_MAX  : 1;
  CMD_MAX   : 1;
  EXCH      : 2;
  RETRY_MAX : 1;
  HOLD_MAX  : 2;
  TAG_MOD   : 2;

type
  seq_t   : 0..SEQ_MOD-1;
  n_t     : 1..NMAX;
  mod_t   : 0..1;
  kind_t  : enum { SYNC, CALREQ, CALRESP };
  state_t : enum { ACQ, TRACK, HOLD, LOS };
  cal_t   : enum { CAL_IDLE, CAL_ARMED, CAL_WAIT, CAL_DONE };
  tag_t   : 0..TAG_MOD-1;

  frame_t : record
    kind       : kind_t;
    seq        : seq_t;
    n          : n_t;
    cmd_valid  : boolean;
    cmd_n      : n_t;
    cmd_s      : seq_t;
    corr_valid : boolean;
    cal_follows: boolean;
    tag        : tag_t;
    settled    : boolean;
    age        : 0..1;
  end;

  queue_t : record
    len : 0..QCAP;
    q   : array [0..QCAP-1] of frame_t;
  end;

  -- one window per local boundary, with the N in force there
  window_t : record
    seq : seq_t;
    n   : n_t;
  end;

  wqueue_t : record
    len : 0..2;
    w   : array [0..1] of window_t;
  end;

var
  -- master
  m_seq       : seq_t;
  m_n         : n_t;
  m_pend      : boolean;
  m_pend_n    : n_t;
  m_pend_s    : seq_t;
  m_apply_seq : seq_t;
  m_applied   : boolean;
  cmds        : 0..CMD_MAX;
  losses      : 0..LOSS_MAX;
  jumps       : 0..JUMP_MAX;

  -- links: 0 master to A, 1 A to B, 2 B to A
  link : array [0..2] of queue_t;

  -- modules
  st       : array [mod_t] of state_t;
  stepped  : array [mod_t] of boolean;
  locked   : array [mod_t] of boolean;
  seq      : array [mod_t] of seq_t;
  n        : array [mod_t] of n_t;
  pend     : array [mod_t] of boolean;
  pend_n   : array [mod_t] of n_t;
  pend_s   : array [mod_t] of seq_t;
  late     : array [mod_t] of boolean;
  late_n   : array [mod_t] of n_t;
  flagged  : array [mod_t] of boolean;
  wins     : array [mod_t] of wqueue_t;
  nomiss   : array [mod_t] of 0..HOLD_MAX;
  fresh    : array [mod_t] of boolean;

  -- calibration of the hop A to B
  cal      : cal_t;
  cal_exch : 0..EXCH;
  cal_try  : 0..RETRY_MAX;
  cal_tag  : tag_t;
  cal_ok   : boolean;
  b_rx_on  : boolean;
  b_settled: boolean;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure push(var l: queue_t; f: frame_t);
begin
  assert l.len < QCAP "link queue overflow";
  l.q[l.len] := f;
  l.len := l.len + 1;
end;

procedure pop(var l: queue_t);
begin
  for i: 0..QCAP-2 do
    l.q[i] := l.q[i+1];
  end;
  undefine l.q[QCAP-1];
  l.len := l.len - 1;
end;

function seq_add(a: seq_t; b: seq_t): seq_t;
begin
  return (a + b) % SEQ_MOD;
end;

function seq_sub(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

procedure arm(i: mod_t; f: frame_t);
begin
  if f.cmd_valid then
    if seq_sub(f.cmd_s, seq[i]) = 0 | seq_sub(f.cmd_s, seq[i]) >= HALF then
      -- S has passed: apply at the next boundary, flagged late
      late[i]   := true;
      late_n[i] := f.cmd_n;
      pend[i]   := false;
    else
      pend[i]   := true;
      pend_n[i] := f.cmd_n;
      pend_s[i] := f.cmd_s;
    end;
  end;
end;

-- accepted SYNC frame in a window of boundary w
procedure accept(i: mod_t; f: frame_t; w: window_t);
begin
  fresh[i] := f.age = 0;
  if f.seq != w.seq then
    -- sequence jump: drop the pending command, move the counter
    if pend[i] then flagged[i] := true; end;
    pend[i] := false;
    seq[i]  := seq_add(f.seq, seq_sub(seq[i], w.seq));
    flagged[i] := true;
    -- windows still queued are renumbered by the same amount
    for k: 0..1 do
      if k < wins[i].len then
        wins[i].w[k].seq := seq_add(wins[i].w[k].seq, seq_sub(f.seq, w.seq));
      end;
    end;
  end;
  if !locked[i] then
    -- before lock N follows every frame at once
    n[i] := f.n;
    late[i] := false;
  elsif f.n != w.n then
    -- active count against the N in force at the window's boundary
    late[i]   := true;
    late_n[i] := f.n;
  end;
  arm(i, f);
  -- servo: once locked, a frame without CORR_VALID only holds
  if f.corr_valid then
    nomiss[i] := 0;
    if st[i] = ACQ then
      st[i] := TRACK;
      locked[i] := true;
    else
      st[i] := TRACK;
    end;
  else
    -- before lock the loop runs on it, once locked it only holds
    if locked[i] then
      if nomiss[i] = HOLD_MAX - 1 then
        st[i] := LOS; locked[i] := false; stepped[i] := false;
        wins[i].len := 0; undefine wins[i].w;
      else
        nomiss[i] := nomiss[i] + 1;
        st[i] := HOLD;
      end;
    end;
  end;
end;

-- The oldest window ends without a frame
procedure miss(i: mod_t);
begin
  wins[i].w[0] := wins[i].w[1];
  undefine wins[i].w[1];
  wins[i].len := wins[i].len - 1;
  if locked[i] then
    if nomiss[i] = HOLD_MAX - 1 then
      st[i] := LOS; locked[i] := false; stepped[i] := false;
      wins[i].len := 0; undefine wins[i].w;
    else
      nomiss[i] := nomiss[i] + 1;
      st[i] := HOLD;
    end;
  end;
end;

procedure boundary(i: mod_t);
begin
  seq[i] := seq_add(seq[i], 1);
  if late[i] then
    n[i]    := late_n[i];
    late[i] := false;
    flagged[i] := true;
  end;
  -- a command due at this boundary is applied after a late change and wins
  if pend[i] & pend_s[i] = seq[i] then
    n[i]    := pend_n[i];
    pend[i] := false;
    -- a command applied on time must meet the master's own apply point
    assert (m_applied & m_apply_seq = seq[i] & m_n = n[i]) | flagged[i]
      "command applied at another sequence without a flag";
  end;
  if stepped[i] then
    if wins[i].len = 2 then
      miss(i);
    end;
    if stepped[i] then
      wins[i].w[wins[i].len].seq := seq[i];
      wins[i].w[wins[i].len].n   := n[i];
      wins[i].len := wins[i].len + 1;
    end;
  end;
end;

procedure acquire(i: mod_t; f: frame_t);
begin
  -- the step refers the frame to its own boundary; the counter takes the
  -- received sequence plus the boundaries passed since then
  seq[i]     := seq_add(f.seq, f.age);
  n[i]       := f.n;
  pend[i]    := false;
  late[i]    := false;
  flagged[i] := false;
  stepped[i] := true;
  st[i]      := ACQ;
  nomiss[i]  := 0;
  wins[i].len := 0;
  undefine wins[i].w;
  arm(i, f);
  -- a frame reported after the next boundary: that boundary passes in the
  -- catch-up, and its window is opened because its frame is still to come
  if f.age = 1 then
    wins[i].w[0].seq := seq[i];
    wins[i].w[0].n   := n[i];
    wins[i].len      := 1;
  end;
end;

-- Idle fields are undefined so that equal states compare equal
procedure tidy();
begin
  if !m_pend then undefine m_pend_n; undefine m_pend_s; end;
  if !m_applied then undefine m_apply_seq; end;
  for i: mod_t do
    if !pend[i] then undefine pend_n[i]; undefine pend_s[i]; end;
    if !late[i] then undefine late_n[i]; end;
  end;
end;

-- SYNC frame into a module. A frame belongs to the window of the boundary at
-- which it was sent; older windows have closed by then and are misses.
procedure take_sync(i: mod_t; f: frame_t);
var w: window_t;
begin
  if !stepped[i] then
    acquire(i, f);
  else
    while stepped[i] & wins[i].len > f.age + 1 do
      miss(i);
    end;
    if stepped[i] & wins[i].len = f.age + 1 then
      w := wins[i].w[0];
      wins[i].w[0] := wins[i].w[1];
      undefine wins[i].w[1];
      wins[i].len := wins[i].len - 1;
      accept(i, f, w);
    end;
  end;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "cold chain"
  m_seq := 0; m_n := 2; m_pend := false; m_pend_n := 1; m_pend_s := 0;
  m_apply_seq := 0; m_applied := false;
  cmds := 0; losses := 0; jumps := 0;
  for l: 0..2 do link[l].len := 0; undefine link[l].q; end;
  for i: mod_t do
    st[i] := ACQ; stepped[i] := false; locked[i] := false; seq[i] := 0;
    n[i] := 1; pend[i] := false; pend_n[i] := 1; pend_s[i] := 0;
    late[i] := false; late_n[i] := 1; flagged[i] := false;
    wins[i].len := 0; undefine wins[i].w; nomiss[i] := 0; fresh[i] := false;
  end;
  cal := CAL_IDLE; cal_exch := 0; cal_try := 0; cal_tag := 0; cal_ok := false;
  b_rx_on := false; b_settled := false;
  tidy();
endstartstate;

-- =============================================================================
-- Master
-- =============================================================================

-- A boundary. Frames of the previous boundary must have been delivered or lost
-- by now (M periods exceed the chain latency).
rule "master boundary"
  forall l: 0..1 do
    forall k: 0..QCAP-1 do
      k >= link[l].len | link[l].q[k].kind != SYNC | link[l].q[k].age = 0
    end
  end
==>
var f: frame_t;
begin
  for l: 0..1 do
    for k: 0..QCAP-1 do
      if k < link[l].len then
        if link[l].q[k].kind = SYNC then link[l].q[k].age := 1; end;
      end;
    end;
  end;
  m_seq := seq_add(m_seq, 1);
  m_applied := false;
  if m_pend & m_pend_s = m_seq then
    m_n := m_pend_n; m_pend := false;
    m_apply_seq := m_seq; m_applied := true;
    for i: mod_t do flagged[i] := false; end;
  end;
  for i: mod_t do
    boundary(i);
    -- a module that took the last frame in time holds the master's N now
    assert !(locked[i] & fresh[i]) | n[i] = m_n
      "locked module disagrees on N after a frame in time";
    fresh[i] := false;
  end;
  f.kind := SYNC; f.seq := m_seq; f.n := m_n;
  f.cmd_valid := m_pend;
  if m_pend then f.cmd_n := m_pend_n; f.cmd_s := m_pend_s; end;
  f.corr_valid := true; f.cal_follows := false; f.tag := 0; f.settled := false; f.age := 0;
  if !m_pend then f.cmd_n := 1; f.cmd_s := 0; end;
  push(link[0], f);
  tidy();
endrule;

ruleset nn: n_t; d: 2..3 do
  rule "master issues a command"
    !m_pend & cmds < CMD_MAX & nn != m_n
  ==>
  begin
    m_pend := true; m_pend_n := nn; m_pend_s := seq_add(m_seq, d);
    cmds := cmds + 1;
    tidy();
endrule;
endruleset;

rule "master sequence jump"
  jumps < JUMP_MAX & !m_pend
==>
begin
  m_seq := seq_add(m_seq, 2);
  jumps := jumps + 1;
  tidy();
endrule;

-- =============================================================================
-- Links
-- =============================================================================

ruleset l: 0..2 do
  rule "frame lost or corrupted"
    link[l].len > 0 & losses < LOSS_MAX
  ==>
  begin
    pop(link[l]);
    losses := losses + 1;
    tidy();
endrule;
endruleset;

-- =============================================================================
-- Module A: receives from the master, forwards, calibrates the hop below
-- =============================================================================

rule "A receives SYNC"
  link[0].len > 0 & link[0].q[0].kind = SYNC
==>
var f: frame_t; g: frame_t; r: frame_t;
begin
  f := link[0].q[0];
  pop(link[0]);
  -- forward first, flagged for a calibration exchange when one is armed
  g := f;
  g.corr_valid := f.corr_valid & cal_ok;
  g.cal_follows := cal = CAL_ARMED | cal = CAL_WAIT;
  push(link[1], g);
  if cal = CAL_ARMED then
    cal_tag := (cal_tag + 1) % TAG_MOD;
    r.kind := CALREQ; r.seq := 0; r.n := 1; r.cmd_valid := false; r.cmd_n := 1;
    r.cmd_s := 0; r.corr_valid := false; r.cal_follows := false; r.tag := cal_tag;
    r.settled := false;
    r.age := 0;
    push(link[1], r);
    cal := CAL_WAIT;
  end;
  take_sync(0, f);
  tidy();
endrule;

rule "A starts calibration"
  cal = CAL_IDLE & stepped[0]
==>
begin
  cal := CAL_ARMED;
  tidy();
endrule;

rule "A receives CAL_RESP"
  link[2].len > 0
==>
var f: frame_t; r: frame_t;
begin
  f := link[2].q[0];
  pop(link[2]);
  assert f.kind = CALRESP "unexpected frame on the response link";
  if cal = CAL_WAIT & f.tag = cal_tag & !f.settled then
    -- unsettled: repeated after the next forwarded SYNC, no retry counted
    cal := CAL_ARMED;
  elsif cal = CAL_WAIT & f.tag = cal_tag then
    cal_exch := cal_exch + 1;
    if cal_exch = EXCH then
      cal := CAL_DONE; cal_ok := true;
    else
      -- next request at once, B holds its receiver on after a response
      if link[1].len < QCAP then
        cal_tag := (cal_tag + 1) % TAG_MOD;
        r.kind := CALREQ; r.seq := 0; r.n := 1; r.cmd_valid := false; r.cmd_n := 1;
        r.cmd_s := 0; r.corr_valid := false; r.cal_follows := false; r.tag := cal_tag;
    r.settled := false;
    r.age := 0;
        push(link[1], r);
      else
        cal := CAL_ARMED;
      end;
    end;
  end;
  -- a response with an old tag is discarded
  tidy();
endrule;

-- The time-out (TIMEOUT cycles) is longer than a request takes on the link, so
-- it falls only once the request has been delivered or lost.
rule "A calibration time-out"
  cal = CAL_WAIT & link[2].len = 0 &
  forall k: 0..QCAP-1 do k >= link[1].len | link[1].q[k].kind != CALREQ end
==>
begin
  if cal_try = RETRY_MAX then
    -- CAL_FAIL with no run done: the hop stays incomplete and the run is
    -- repeated later (the back-off of 64 frames is not modelled)
    cal := CAL_IDLE; cal_exch := 0; cal_try := 0;
  else
    cal_try := cal_try + 1;
    cal := CAL_ARMED;
  end;
  tidy();
endrule;

-- =============================================================================
-- Module B: receives from A, answers calibration requests
-- =============================================================================

rule "B receives"
  link[1].len > 0
==>
var f: frame_t; r: frame_t;
begin
  f := link[1].q[0];
  pop(link[1]);
  if f.kind = SYNC then
    b_rx_on := f.cal_follows;
    take_sync(1, f);
  elsif f.kind = CALREQ then
    if b_rx_on & link[2].len < QCAP then
      r := f;
      r.kind := CALRESP;
      r.settled := b_settled;
      push(link[2], r);
    end;
  else
    error "CAL_RESP on the downstream link";
  end;
  tidy();
endrule;

rule "B settles"
  stepped[1] & !b_settled
==>
begin
  b_settled := true;
  tidy();
endrule;

rule "B receiver hold ends"
  b_rx_on
==>
begin
  b_rx_on := false;
  tidy();
endrule;

-- =============================================================================
-- Properties
-- =============================================================================

liveness "the calibration run ends"
  cal = CAL_DONE;
