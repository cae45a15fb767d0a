-- ============================================================================
-- nk_sync_startup.m : startup, integration and clique resolution
-- ============================================================================
--
-- Time is abstracted to integration cycles. Every rule firing is one cycle in
-- which the masters send, the compression master collects and answers, and the
-- masters and the client take the answer. A time base is a phase number; two
-- nodes with the same phase agree, and a frame is inside the receiver's
-- acceptance window exactly when the phases agree.

const
  NUM_MASTERS       : 4;
  FAULTY            : 3;
  NUM_PHASES        : 3;
  CS_THRESHOLD      : 2;
  INT_THRESHOLD     : 2;
  SYNC_THRESHOLD    : 2;
  LISTEN_TIMEOUT    : 2;
  CS_WINDOW         : 3;
  TENTATIVE_TIMEOUT : 2;
  CLIQUE_CYCLES     : 2;

type
  master_t  : 0 .. NUM_MASTERS - 1;
  correct_t : 0 .. NUM_MASTERS - 2;
  phase_t   : 1 .. NUM_PHASES;
  state_t   : enum { INTEGRATE, COLDSTART, TENTATIVE, SYNC };
  frame_t   : enum { F_NONE, F_IN, F_CS, F_CA, F_CP };
  timer_t   : 0 .. 3;
  count_t   : 0 .. NUM_MASTERS;
  mask_t    : array [master_t] of boolean;

  node_t : record
    state   : state_t;
    phase   : phase_t;
    timer   : timer_t;
    members : count_t;
    mask    : mask_t;
    fails   : timer_t;
  end;

  -- one frame on a master VL or on the CP VL
  frame_rec_t : record
    kind  : frame_t;
    phase : phase_t;
    mask  : mask_t;
  end;

var
  master : array [correct_t] of node_t;
  cm     : node_t;
  client : node_t;
  cs_seen   : mask_t;
  cs_window : timer_t;
  agreed    : boolean;
  silent    : boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function count_mask (m : mask_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : master_t do
    if m[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function correct_in_mask (m : mask_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : correct_t do
    if m[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function reports_sync (n : node_t) : boolean;
begin
  return n.state = SYNC & n.members >= SYNC_THRESHOLD;
end;

function empty_mask () : mask_t;
var m : mask_t;
begin
  for i : master_t do m[i] := false; endfor;
  return m;
end;

function all_agree () : boolean;
begin
  return
    forall m : correct_t do
      (reports_sync(master[m]) & reports_sync(cm) -> master[m].phase = cm.phase) &
      (reports_sync(master[m]) & reports_sync(client) -> master[m].phase = client.phase) &
      forall n : correct_t do
        reports_sync(master[m]) & reports_sync(master[n]) -> master[m].phase = master[n].phase
      endforall
    endforall &
    (reports_sync(cm) & reports_sync(client) -> cm.phase = client.phase);
end;

-- Idle fields are left undefined, so states that differ only there merge
procedure tidy (var n : node_t);
begin
  switch n.state
  case INTEGRATE, COLDSTART:
    undefine n.phase;
    undefine n.members;
    undefine n.mask;
    undefine n.fails;
  case TENTATIVE:
    undefine n.members;
    undefine n.mask;
    undefine n.fails;
  case SYNC:
    undefine n.timer;
  endswitch;
end;

procedure enter_integrate (var n : node_t);
begin
  n.state := INTEGRATE;
  n.timer := LISTEN_TIMEOUT;
end;

procedure enter_sync (var n : node_t; p : phase_t; m : mask_t);
begin
  n.state   := SYNC;
  n.phase   := p;
  n.mask    := m;
  n.members := count_mask(m);
  n.fails   := 0;
end;

-- ============================================================================
-- Correct master: what it sends
-- ============================================================================

function master_send (n : node_t) : frame_rec_t;
var f : frame_rec_t;
begin
  f.kind := F_NONE;
  undefine f.phase;
  undefine f.mask;
  switch n.state
  case INTEGRATE:
    if n.timer = 0 then f.kind := F_CS; endif;
  case TENTATIVE, SYNC:
    f.kind  := F_IN;
    f.phase := n.phase;
  case COLDSTART:
    error "master in COLDSTART";
  endswitch;
  return f;
end;

-- ============================================================================
-- Masters and the client: taking the CP VL
-- ============================================================================

-- A CP or CA that the node does not take counts as a cycle without one
procedure follower_receive (var n : node_t; f : frame_rec_t; is_master : boolean);
var taken : boolean;
var cnt   : count_t;
begin
  taken := false;
  switch n.state
  case INTEGRATE:
    switch f.kind
    case F_CP:
      if count_mask(f.mask) >= INT_THRESHOLD then
        assert correct_in_mask(f.mask) >= 1 "integrated to a CP of the faulty master alone";
        enter_sync(n, f.phase, f.mask);
        taken := true;
      endif;
    case F_CA:
      if is_master then
        n.state := TENTATIVE;
        n.phase := f.phase;
        n.timer := TENTATIVE_TIMEOUT;
        taken := true;
      endif;
    case F_NONE:
    else
      error "unexpected frame in INTEGRATE";
    endswitch;
    if !taken then
      if n.timer > 0 then n.timer := n.timer - 1;
      elsif is_master then n.timer := LISTEN_TIMEOUT;
      endif;
    endif;

  case TENTATIVE:
    switch f.kind
    case F_CP:
      if f.phase = n.phase & count_mask(f.mask) >= SYNC_THRESHOLD then
        enter_sync(n, f.phase, f.mask);
        taken := true;
      endif;
    case F_CA:
      n.phase := f.phase;
      n.timer := TENTATIVE_TIMEOUT;
      taken := true;
    case F_NONE:
    else
      error "unexpected frame in TENTATIVE";
    endswitch;
    if !taken then
      if n.timer > 0 then n.timer := n.timer - 1;
      else enter_integrate(n);
      endif;
    endif;

  case SYNC:
    switch f.kind
    case F_CP:
      cnt := count_mask(f.mask);
      if f.phase = n.phase then
        n.mask    := f.mask;
        n.members := cnt;
        if cnt >= SYNC_THRESHOLD then n.fails := 0;
        elsif n.fails < CLIQUE_CYCLES then n.fails := n.fails + 1;
        endif;
        taken := true;
      elsif cnt > n.members & cnt >= INT_THRESHOLD then
        -- larger clique outside the window: reintegrate to it
        enter_sync(n, f.phase, f.mask);
        taken := true;
      endif;
    case F_CA, F_NONE:
    else
      error "unexpected frame in SYNC";
    endswitch;
    if !taken then
      n.members := 0;
      n.mask    := empty_mask();
      if n.fails < CLIQUE_CYCLES then n.fails := n.fails + 1; endif;
    endif;
    if n.fails >= CLIQUE_CYCLES then enter_integrate(n); endif;

  case COLDSTART:
    error "follower in COLDSTART";
  endswitch;
end;

-- ============================================================================
-- Compression master: one cycle
-- ============================================================================

-- Returns the frame sent on the CP VL this cycle
function cm_cycle (var c : node_t; var seen : mask_t; var window : timer_t;
                   frames : array [master_t] of frame_rec_t) : frame_rec_t;
var out      : frame_rec_t;
var in_mask  : array [phase_t] of mask_t;
var best     : phase_t;
var best_cnt : count_t;
var own_cnt  : count_t;
var p        : phase_t;
var used     : array [phase_t] of boolean;
begin
  out.kind := F_NONE;
  undefine out.phase;
  undefine out.mask;

  -- sort frames by VL and type; CA and CP on a master VL fail the VL check
  for q : phase_t do in_mask[q] := empty_mask(); endfor;
  for m : master_t do
    switch frames[m].kind
    case F_IN:
      in_mask[frames[m].phase][m] := true;
    case F_CS:
      if c.state = COLDSTART then
        if window = 0 then window := CS_WINDOW; endif;
        seen[m] := true;
      endif;
    case F_CA, F_CP:
      -- dropped by the VL check, logged as a payload fault
    case F_NONE:
    endswitch;
  endfor;

  best := 1;
  best_cnt := count_mask(in_mask[1]);
  for q : phase_t do
    if count_mask(in_mask[q]) > best_cnt then
      best := q;
      best_cnt := count_mask(in_mask[q]);
    endif;
  endfor;

  switch c.state
  case INTEGRATE, COLDSTART:
    if best_cnt >= INT_THRESHOLD then
      -- running cluster found
      assert correct_in_mask(in_mask[best]) >= 1 "integrated to the faulty master alone";
      enter_sync(c, best, in_mask[best]);
      seen := empty_mask();
      window := 0;
      out.kind := F_CP;
      out.phase := best;
      out.mask := in_mask[best];
    elsif c.state = COLDSTART & count_mask(seen) >= CS_THRESHOLD then
      assert correct_in_mask(seen) >= 1 "cluster started by the faulty master alone";
      for q : phase_t do used[q] := false; endfor;
      for m : correct_t do
        if master[m].state = TENTATIVE | master[m].state = SYNC then
          used[master[m].phase] := true;
        endif;
      endfor;
      p := 1;
      for q : phase_t do
        if used[p] & !used[q] then p := q; endif;
      endfor;
      c.state := TENTATIVE;
      c.phase := p;
      c.timer := TENTATIVE_TIMEOUT;
      seen := empty_mask();
      window := 0;
      out.kind := F_CA;
      out.phase := p;
    elsif c.state = COLDSTART then
      if window > 0 then
        window := window - 1;
        if window = 0 then seen := empty_mask(); endif;
      endif;
    else
      if c.timer > 0 then c.timer := c.timer - 1;
      else
        c.state := COLDSTART;
        seen := empty_mask();
        window := 0;
      endif;
    endif;

  case TENTATIVE:
    own_cnt := count_mask(in_mask[c.phase]);
    if own_cnt >= SYNC_THRESHOLD then
      enter_sync(c, c.phase, in_mask[c.phase]);
      out.kind := F_CP;
      out.phase := c.phase;
      out.mask := in_mask[c.phase];
    elsif c.timer > 0 then
      c.timer := c.timer - 1;
    else
      c.state := COLDSTART;
      seen := empty_mask();
      window := 0;
    endif;

  case SYNC:
    own_cnt := count_mask(in_mask[c.phase]);
    if best != c.phase & best_cnt > own_cnt & best_cnt >= INT_THRESHOLD then
      -- larger clique outside the window
      enter_sync(c, best, in_mask[best]);
    else
      c.mask := in_mask[c.phase];
      c.members := own_cnt;
      if own_cnt >= SYNC_THRESHOLD then c.fails := 0;
      elsif c.fails < CLIQUE_CYCLES then c.fails := c.fails + 1;
      endif;
    endif;
    out.kind := F_CP;
    out.phase := c.phase;
    out.mask := c.mask;
    if c.fails >= CLIQUE_CYCLES then
      enter_integrate(c);
      out.kind := F_NONE;
      undefine out.phase;
      undefine out.mask;
    endif;
  endswitch;

  return out;
end;

-- ============================================================================
-- Start states
-- ============================================================================

-- Cold start: every node integrating, masters at any listen offset, and the
-- faulty master either active or silent for the whole run
ruleset t0 : 0 .. LISTEN_TIMEOUT; t1 : 0 .. LISTEN_TIMEOUT; t2 : 0 .. LISTEN_TIMEOUT;
        quiet : boolean do
startstate "cold start"
  for m : correct_t do undefine master[m]; endfor;
  undefine cm;
  undefine client;
  enter_integrate(master[0]);
  enter_integrate(master[1]);
  enter_integrate(master[2]);
  master[0].timer := t0;
  master[1].timer := t1;
  master[2].timer := t2;
  enter_integrate(cm);
  enter_integrate(client);
  cs_seen := empty_mask();
  cs_window := 0;
  agreed := true;
  silent := quiet;
  for m : correct_t do tidy(master[m]); endfor;
  tidy(cm);
  tidy(client);
endstartstate;
endruleset;

-- Two cliques: the CM with masters 0 and 1 on one time base, master 2 and the
-- client on another, both believing themselves synchronized
startstate "two cliques"
  for m : correct_t do undefine master[m]; endfor;
  undefine cm;
  undefine client;
  cs_seen := empty_mask();
  cs_window := 0;
  cs_seen[0] := true;
  cs_seen[1] := true;
  enter_sync(cm, 1, cs_seen);
  enter_sync(master[0], 1, cs_seen);
  enter_sync(master[1], 1, cs_seen);
  cs_seen := empty_mask();
  cs_seen[2] := true;
  cs_seen[FAULTY] := true;
  enter_sync(master[2], 2, cs_seen);
  enter_sync(client, 2, cs_seen);
  cs_seen := empty_mask();
  agreed := false;
  silent := false;
  for m : correct_t do tidy(master[m]); endfor;
  tidy(cm);
  tidy(client);
endstartstate;

-- ============================================================================
-- One integration cycle
-- ============================================================================

-- The faulty master sends any frame type with any time base on its own VL
ruleset fault_kind : frame_t; fault_phase : phase_t do
rule "integration cycle"
  (fault_kind != F_IN -> fault_phase = 1) &
  (silent -> fault_kind = F_NONE)
==>
var frames : array [master_t] of frame_rec_t;
var cp     : frame_rec_t;
begin
  for m : correct_t do
    frames[m] := master_send(master[m]);
  endfor;
  frames[FAULTY].kind := fault_kind;
  frames[FAULTY].phase := fault_phase;
  undefine frames[FAULTY].mask;

  cp := cm_cycle(cm, cs_seen, cs_window, frames);

  for m : correct_t do
    follower_receive(master[m], cp, true);
  endfor;
  follower_receive(client, cp, false);

  for m : correct_t do tidy(master[m]); endfor;
  tidy(cm);
  tidy(client);
  if all_agree() then agreed := true; endif;
endrule;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

-- Once the synchronized nodes agree on one time base they never split again
invariant "one time base among synchronized nodes"
  agreed -> all_agree();

-- A synchronized report rests on the configured number of agreeing masters,
-- at most one of which can be the faulty one
invariant "synchronized only with enough agreeing masters"
  forall m : correct_t do
    reports_sync(master[m]) ->
      (count_mask(master[m].mask) >= SYNC_THRESHOLD &
       correct_in_mask(master[m].mask) >= SYNC_THRESHOLD - 1)
  endforall &
  (reports_sync(cm) ->
     (count_mask(cm.mask) >= SYNC_THRESHOLD & correct_in_mask(cm.mask) >= 1)) &
  (reports_sync(client) -> count_mask(client.mask) >= SYNC_THRESHOLD);

-- From every reachable state the whole cluster can still synchronize, also
-- in runs where the faulty master never sends
liveness "every correct node can reach synchronization"
  reports_sync(cm) & reports_sync(client) &
  forall m : correct_t do
    reports_sync(master[m]) & master[m].phase = cm.phase
  endforall &
  client.phase = cm.phase;
