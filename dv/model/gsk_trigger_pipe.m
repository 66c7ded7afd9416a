-- sizes
const
  IDS: 2;
  ENTRIES: 2;
  SESSIONS: 2;
  SETS: 3;
  TAGS: 4;
  ORDERS_MAX: 4;
  SWAPS: 1;

-- the drain check is slow with swaps, so it runs in a configuration of its own
  CHECK_DRAIN: false;

-- design rules, each one false gives the design without it
  ALLOCATE_ON_COMPARE: true;
  SCRUB_AFTER_DRAIN: true;
  COPY_OWN_SESSION: true;
  DROP_LEAVES_COMPARE: true;

type
  id_t: 0..IDS-1;
  feed_t: 0..1;
  entry_t: 0..ENTRIES-1;
  session_t: 0..SESSIONS-1;
  set_t: 0..SETS-1;
  tag_t: 0..TAGS-1;
  count_t: 0..ORDERS_MAX;
  queue_count_t: 0..ENTRIES;

  verdict_t: enum {PENDING, GOOD, BAD};

  entry_state_t: enum {E_FREE, E_LOOKUP, E_EXACT, E_QUEUED, E_ISSUED, E_COMMITTED, E_DROPPED};

  -- F_HEADER holds a header event that lost the tie to feed A
  feed_phase_t: enum {F_IDLE, F_HEADER, F_FIELDS, F_VERDICT, F_DONE};

  copy_r: record
    present: boolean;
    session: session_t;
    fields: boolean;
    verdict: verdict_t;
    inside: boolean;
  end;

  entry_r: record
    state: entry_state_t;
    in_compare: boolean;
    id: id_t;
    session: session_t;
    active: feed_t;
    copies: array [feed_t] of copy_r;
    bloom_hit: boolean;
    tag: tag_t;
    exact_stage: 0..2;
    exact_found: boolean;
    insert_left: 0..2;
    insert_set: set_t;
    insert_tag: tag_t;
  end;

  feed_r: record
    phase: feed_phase_t;
    next: 0..IDS;
    id: id_t;
    session: session_t;
    bad: boolean;
    attached: boolean;
    entry: entry_t;
    overloaded: boolean;
  end;

  queue_r: record
    slot: array [entry_t] of entry_t;
    count: queue_count_t;
  end;

  -- checks only
  ghost_r: record
    good_copy: array [id_t] of boolean;
    recorded: array [id_t] of count_t;
    reports: array [id_t] of count_t;
    live: array [id_t] of boolean;
    live_tag: array [id_t] of tag_t;
    takeover: boolean;
    moved: boolean;
  end;

  pipe_r: record
    feeds: array [feed_t] of feed_r;
    entries: array [entry_t] of entry_r;
    queues: array [session_t] of queue_r;
    frame_active: boolean;
    frame_entry: entry_t;
    frame_copy: feed_t;
    frame_session: session_t;
    bloom: array [set_t] of array [id_t] of boolean;
    exact_valid: array [id_t] of boolean;
    exact_tag: array [id_t] of tag_t;
    current_set: set_t;
    previous_set: set_t;
    tag: tag_t;
    clean_pending: boolean;
    swaps_left: 0..SWAPS;
    dead_tag: tag_t;
    issue_nxt: array [session_t] of count_t;
    snd_nxt: array [session_t] of count_t;
    g: ghost_r;
  end;


var
  s: pipe_r;

-- trigger session bytes as the strategy sends them
function true_session(i: id_t): session_t;
begin
  return 0;
end;

function tag_live(t: tag_t; sampled: tag_t): boolean;
begin
  return t = sampled | t = (sampled + TAGS - 1) % TAGS;
end;

function standby_set(): set_t;
begin
  return 3 - s.current_set - s.previous_set;
end;

-- session queues
procedure queue_remove(var p: pipe_r; q: session_t; e: entry_t);
var
  k: queue_count_t;
begin
  k := 0;
  for j: entry_t do
    if j < p.queues[q].count then
      if p.queues[q].slot[j] != e then
        p.queues[q].slot[k] := p.queues[q].slot[j];
        k := k + 1;
      end;
    end;
  end;
  for j: entry_t do
    if j >= k then
      undefine p.queues[q].slot[j];
    end;
  end;
  p.queues[q].count := k;
end;

procedure queue_push_back(var p: pipe_r; q: session_t; e: entry_t);
begin
  p.queues[q].slot[p.queues[q].count] := e;
  p.queues[q].count := p.queues[q].count + 1;
end;

procedure queue_push_front(var p: pipe_r; q: session_t; e: entry_t);
begin
  for j: entry_t do
    if ENTRIES - 1 - j < p.queues[q].count then
      p.queues[q].slot[ENTRIES - j] := p.queues[q].slot[ENTRIES - 1 - j];
    end;
  end;
  p.queues[q].slot[0] := e;
  p.queues[q].count := p.queues[q].count + 1;
end;

function linked(st: entry_state_t): boolean;
begin
  return st = E_EXACT | st = E_QUEUED | st = E_ISSUED | st = E_DROPPED;
end;

-- copies lose their entry
procedure detach(var p: pipe_r; e: entry_t);
begin
  for f: feed_t do
    if p.feeds[f].attached & p.feeds[f].entry = e then
      p.feeds[f].attached := false;
      undefine p.feeds[f].entry;
    end;
  end;
end;

procedure drop_entry(var p: pipe_r; e: entry_t);
begin
  p.entries[e].state := E_DROPPED;
  undefine p.entries[e].exact_stage;
  undefine p.entries[e].exact_found;
  if DROP_LEAVES_COMPARE then
    p.entries[e].in_compare := false;
  end;
end;

procedure free_entry(var p: pipe_r; e: entry_t);
begin
  detach(p, e);
  undefine p.entries[e];
  p.entries[e].state := E_FREE;
  p.entries[e].in_compare := false;
end;

-- the active copy failed: take over with the other copy or drop
procedure takeover_or_drop(var p: pipe_r; e: entry_t);
var
  other: feed_t;
  was_linked: boolean;
begin
  other := 1 - p.entries[e].active;
  was_linked := linked(p.entries[e].state);
  if p.entries[e].copies[other].present & p.entries[e].copies[other].verdict != BAD then
    p.g.takeover := true;
    p.entries[e].active := other;
    if p.entries[e].state = E_ISSUED then
      p.entries[e].state := E_QUEUED;
    end;
    if COPY_OWN_SESSION & p.entries[e].copies[other].session != p.entries[e].session then
      p.g.moved := true;
      if was_linked then
        queue_remove(p, p.entries[e].session, e);
        queue_push_front(p, p.entries[e].copies[other].session, e);
      end;
      p.entries[e].session := p.entries[e].copies[other].session;
    end;
  else
    if p.entries[e].state = E_LOOKUP then
      free_entry(p, e);
    else
      drop_entry(p, e);
    end;
  end;
end;

-- outcome that records the ID
procedure record_id(var p: pipe_r; i: id_t; t: tag_t);
begin
  if p.g.live[i] then
    error "second order for one trigger ID within the dedup window";
  end;
  p.g.recorded[i] := p.g.recorded[i] + 1;
  p.g.live[i] := true;
  p.g.live_tag[i] := t;
end;

function quiescent(): boolean;
begin
  return !s.frame_active
       & (forall f: feed_t do s.feeds[f].phase = F_DONE end)
       & (forall e: entry_t do s.entries[e].state = E_FREE end);
end;

function drained(): boolean;
begin
  return forall e: entry_t do
           (s.entries[e].state = E_LOOKUP -> s.entries[e].tag = s.tag)
           & (s.entries[e].state = E_EXACT & s.entries[e].exact_stage = 1 -> s.entries[e].tag = s.tag)
           & (s.entries[e].state = E_COMMITTED & s.entries[e].insert_left > 0 -> s.entries[e].insert_tag = s.tag)
         end;
end;

function swap_allowed(): boolean;
begin
  return !s.clean_pending & s.swaps_left > 0;
end;

function feed_move_ok(f: feed_t; a: 0..4): boolean;
begin
  switch s.feeds[f].phase
  case F_IDLE:
    return true;
  case F_FIELDS, F_VERDICT:
    return a <= 1;
  else
    return a = 0;
  end;
end;

function header_feed(a: 0..4; b: 0..4): 0..2;
begin
  if s.feeds[0].phase = F_IDLE & a >= 1 & a <= 3 then
    return 0;
  end;
  if s.feeds[1].phase = F_HEADER | (s.feeds[1].phase = F_IDLE & b >= 1 & b <= 3) then
    return 1;
  end;
  return 2;
end;

-- a false positive matters only to a header that misses everywhere
function false_positive_possible(a: 0..4; b: 0..4): boolean;
var
  f: 0..2;
  i: id_t;
begin
  f := header_feed(a, b);
  if f = 2 then
    return false;
  end;
  if f = 1 & s.feeds[1].phase = F_HEADER then
    i := s.feeds[1].id;
  else
    i := s.feeds[f].next;
  end;
  if s.bloom[s.current_set][i] | s.bloom[s.previous_set][i] then
    return false;
  end;
  if exists x: entry_t do s.entries[x].in_compare & s.entries[x].id = i end then
    return false;
  end;
  return exists x: entry_t do s.entries[x].state = E_FREE end;
end;

function head_ready(q: session_t): boolean;
var
  e: entry_t;
  c: feed_t;
begin
  if s.frame_active | s.queues[q].count = 0 then
    return false;
  end;
  e := s.queues[q].slot[0];
  if s.entries[e].state != E_QUEUED then
    return false;
  end;
  c := s.entries[e].active;
  return s.entries[e].copies[c].fields & s.entries[e].copies[c].verdict != BAD;
end;

function issue_session(pick: session_t): session_t;
begin
  if pick = 1 | !head_ready(0) then
    return 1;
  end;
  return 0;
end;

function head_pending(q: session_t): boolean;
var
  e: entry_t;
begin
  if !head_ready(q) then
    return false;
  end;
  e := s.queues[q].slot[0];
  return s.entries[e].copies[s.entries[e].active].verdict = PENDING;
end;

ruleset history: boolean do
startstate "reset"
begin
  undefine s;

  for f: feed_t do
    s.feeds[f].phase := F_IDLE;
    s.feeds[f].next := 0;
    s.feeds[f].attached := false;
    s.feeds[f].overloaded := false;
  end;
  for e: entry_t do
    s.entries[e].state := E_FREE;
    s.entries[e].in_compare := false;
  end;
  for q: session_t do
    s.queues[q].count := 0;
    s.issue_nxt[q] := 0;
    s.snd_nxt[q] := 0;
  end;
  s.frame_active := false;
  for k: set_t do
    for i: id_t do
      s.bloom[k][i] := false;
    end;
  end;
  for i: id_t do
    s.exact_valid[i] := false;
    s.g.good_copy[i] := false;
    s.g.recorded[i] := 0;
    s.g.reports[i] := 0;
    s.g.live[i] := false;
  end;
  s.current_set := 0;
  s.previous_set := 1;
  s.tag := 1;
  s.clean_pending := false;
  s.swaps_left := SWAPS;

  -- the first ID was recorded one generation ago
  if history then
    s.bloom[s.previous_set][0] := true;
    s.exact_valid[0] := true;
    s.exact_tag[0] := 0;
    s.g.recorded[0] := 1;
    s.g.live[0] := true;
    s.g.live_tag[0] := 0;
  end;

  s.g.takeover := false;
  s.g.moved := false;
end;
end;

-- one clock cycle
-- feed actions: 0 wait, 1 next event, 2 header of a bad copy,
-- 3 header of a bad copy with a corrupted session byte, 4 copy lost on the feed
ruleset a: 0..4; b: 0..4; false_positive: boolean; swap: boolean;
        speculate: boolean; pick: session_t do
rule "cycle"
  feed_move_ok(0, a) & feed_move_ok(1, b)
  & (swap -> swap_allowed())
  & (false_positive -> false_positive_possible(a, b))
  & (pick = 1 -> (head_ready(0) & head_ready(1)))
  & (speculate -> head_pending(issue_session(pick)))
==>
var
  n: pipe_r;
  act: array [feed_t] of 0..4;
  header: boolean;
  hf: feed_t;
  hit: boolean;
  he: entry_t;
  free_found: boolean;
  fe: entry_t;
  member: boolean;
  i: id_t;
  c: feed_t;
  e: entry_t;
  q: session_t;
begin
  n := s;
  act[0] := a;
  act[1] := b;
  n.g.takeover := false;
  n.g.moved := false;

  -- generation swap
  if swap then
    n.current_set := standby_set();
    n.previous_set := s.current_set;
    n.tag := (s.tag + 1) % TAGS;
    n.dead_tag := (s.tag + TAGS - 1) % TAGS;
    n.clean_pending := true;
    n.swaps_left := s.swaps_left - 1;
    for k: id_t do
      if n.g.live[k] & n.g.live_tag[k] = n.dead_tag then
        n.g.live[k] := false;
        undefine n.g.live_tag[k];
      end;
    end;
  end;

  -- standby clear and scrub of the dead tag
  if s.clean_pending & (!SCRUB_AFTER_DRAIN | drained()) then
    for k: id_t do
      n.bloom[standby_set()][k] := false;
      if s.exact_valid[k] & s.exact_tag[k] = s.dead_tag then
        n.exact_valid[k] := false;
        undefine n.exact_tag[k];
      end;
    end;
    n.clean_pending := false;
    undefine n.dead_tag;
  end;

  -- inserts land, then the entry leaves the compare
  for x: entry_t do
    if s.entries[x].state = E_COMMITTED then
      if s.entries[x].insert_left = 0 then
        free_entry(n, x);
      elsif s.entries[x].insert_left = 1 then
        n.bloom[s.entries[x].insert_set][s.entries[x].id] := true;
        n.exact_valid[s.entries[x].id] := true;
        n.exact_tag[s.entries[x].id] := s.entries[x].insert_tag;
        n.entries[x].insert_left := 0;
      else
        n.entries[x].insert_left := 1;
      end;
    end;
  end;

  -- scheduler unlinks dropped entries
  for x: entry_t do
    if s.entries[x].state = E_DROPPED then
      queue_remove(n, s.entries[x].session, x);
      free_entry(n, x);
    end;
  end;

  -- exact table
  for x: entry_t do
    if s.entries[x].state = E_EXACT then
      if s.entries[x].exact_stage = 1 then
        i := s.entries[x].id;
        n.entries[x].exact_found := s.exact_valid[i] & tag_live(s.exact_tag[i], s.entries[x].tag);
        n.entries[x].exact_stage := 2;
      else
        if s.entries[x].exact_found then
          drop_entry(n, x);
        else
          n.entries[x].state := E_QUEUED;
          undefine n.entries[x].exact_stage;
          undefine n.entries[x].exact_found;
        end;
      end;
    end;
  end;

  -- bloom result from the cycle before
  for x: entry_t do
    if s.entries[x].state = E_LOOKUP then
      if s.entries[x].bloom_hit then
        n.entries[x].state := E_EXACT;
        n.entries[x].exact_stage := 1;
      else
        n.entries[x].state := E_QUEUED;
        undefine n.entries[x].tag;
      end;
      undefine n.entries[x].bloom_hit;
      n.entries[x].in_compare := true;
      if COPY_OWN_SESSION then
        n.entries[x].session := s.entries[x].copies[s.entries[x].active].session;
      end;
      queue_push_back(n, n.entries[x].session, x);
    end;
  end;

  -- header event, feed A first
  header := false;
  if s.feeds[0].phase = F_IDLE & a >= 1 & a <= 3 then
    header := true;
    hf := 0;
  elsif s.feeds[1].phase = F_HEADER | (s.feeds[1].phase = F_IDLE & b >= 1 & b <= 3) then
    header := true;
    hf := 1;
  end;

  -- feed receive raises header events
  for f: feed_t do
    if s.feeds[f].phase = F_IDLE & act[f] >= 1 & act[f] <= 3 then
      n.feeds[f].id := s.feeds[f].next;
      n.feeds[f].next := s.feeds[f].next + 1;
      n.feeds[f].bad := act[f] >= 2;
      n.feeds[f].session := true_session(s.feeds[f].next);
      if act[f] = 3 then
        n.feeds[f].session := 1 - true_session(s.feeds[f].next);
      end;
      n.feeds[f].phase := F_HEADER;
      n.feeds[f].overloaded := false;
    elsif s.feeds[f].phase = F_IDLE & act[f] = 4 then
      n.feeds[f].next := s.feeds[f].next + 1;
      if n.feeds[f].next = IDS then
        n.feeds[f].phase := F_DONE;
      end;
    end;
  end;

  if header then
    i := n.feeds[hf].id;
    n.feeds[hf].phase := F_FIELDS;

    -- compare against the in-flight table
    hit := false;
    for x: entry_t do
      if s.entries[x].in_compare & s.entries[x].id = i then
        hit := true;
        he := x;
      end;
    end;

    if hit then
      if s.entries[he].state = E_COMMITTED then
        -- duplicate, dropped
      elsif s.entries[he].state = E_DROPPED then
        -- the entry is freed this cycle and the copy goes with it
      else
        n.entries[he].copies[hf].present := true;
        n.entries[he].copies[hf].session := n.feeds[hf].session;
        n.entries[he].copies[hf].fields := false;
        n.entries[he].copies[hf].verdict := PENDING;
        n.entries[he].copies[hf].inside := s.g.live[i];
        n.feeds[hf].attached := true;
        n.feeds[hf].entry := he;
      end;
    else
      -- allocate in the compare cycle and read the bloom sets
      free_found := false;
      for x: entry_t do
        if !free_found & s.entries[x].state = E_FREE then
          free_found := true;
          fe := x;
        end;
      end;
      if free_found then
        member := s.bloom[s.current_set][i] | s.bloom[s.previous_set][i];
        n.entries[fe].state := E_LOOKUP;
        n.entries[fe].in_compare := ALLOCATE_ON_COMPARE;
        n.entries[fe].id := i;
        n.entries[fe].session := n.feeds[hf].session;
        n.entries[fe].active := hf;
        for f: feed_t do
          n.entries[fe].copies[f].present := false;
        end;
        n.entries[fe].copies[hf].present := true;
        n.entries[fe].copies[hf].session := n.feeds[hf].session;
        n.entries[fe].copies[hf].fields := false;
        n.entries[fe].copies[hf].verdict := PENDING;
        n.entries[fe].copies[hf].inside := s.g.live[i];
        n.entries[fe].bloom_hit := member | false_positive;
        n.entries[fe].tag := s.tag;
        n.feeds[hf].attached := true;
        n.feeds[hf].entry := fe;
      else
        n.feeds[hf].overloaded := true;
      end;
    end;
  end;

  -- frame end, at the fcs
  if s.frame_active then
    e := s.frame_entry;
    c := s.frame_copy;
    q := s.frame_session;
    if s.entries[e].copies[c].verdict = GOOD then
      if q != true_session(s.entries[e].id) then
        error "order sent on a session other than the trigger's";
      end;
      if s.entries[e].copies[c].inside then
        error "a copy that arrived inside the dedup window was sent";
      end;
      record_id(n, s.entries[e].id, s.tag);
      n.snd_nxt[q] := s.snd_nxt[q] + 1;
      n.entries[e].state := E_COMMITTED;
      n.entries[e].in_compare := true;
      n.entries[e].insert_left := 2;
      n.entries[e].insert_set := s.current_set;
      n.entries[e].insert_tag := s.tag;
      queue_remove(n, n.entries[e].session, e);
      n.frame_active := false;
      undefine n.frame_entry;
      undefine n.frame_copy;
      undefine n.frame_session;
    elsif s.entries[e].copies[c].verdict = BAD then
      n.issue_nxt[q] := s.issue_nxt[q] - 1;
      n.frame_active := false;
      undefine n.frame_entry;
      undefine n.frame_copy;
      undefine n.frame_session;
      takeover_or_drop(n, e);
    end;
  end;

  -- scheduler issues a ready head, possibly before its verdict
  q := issue_session(pick);
  if head_ready(q) then
    e := s.queues[q].slot[0];
    c := s.entries[e].active;
    if s.entries[e].copies[c].verdict = GOOD | speculate then
      n.entries[e].state := E_ISSUED;
      n.frame_active := true;
      n.frame_entry := e;
      n.frame_copy := c;
      n.frame_session := q;
      n.issue_nxt[q] := s.issue_nxt[q] + 1;
    end;
  end;

  -- fields and verdict events
  for f: feed_t do
    if s.feeds[f].phase = F_FIELDS & act[f] = 1 then
      n.feeds[f].phase := F_VERDICT;
      if n.feeds[f].attached then
        n.entries[n.feeds[f].entry].copies[f].fields := true;
      end;
    elsif s.feeds[f].phase = F_VERDICT & act[f] = 1 then
      n.feeds[f].phase := n.feeds[f].next = IDS ? F_DONE : F_IDLE;
      if !s.feeds[f].bad then
        n.g.good_copy[s.feeds[f].id] := true;
        if s.feeds[f].overloaded then
          n.g.reports[s.feeds[f].id] := n.g.reports[s.feeds[f].id] + 1;
        end;
      end;
      if n.feeds[f].attached then
        e := n.feeds[f].entry;
        n.entries[e].copies[f].verdict := s.feeds[f].bad ? BAD : GOOD;
        if s.feeds[f].bad & n.entries[e].active = f
           & (n.entries[e].state = E_LOOKUP | n.entries[e].state = E_EXACT
              | n.entries[e].state = E_QUEUED) then
          takeover_or_drop(n, e);
        end;
      end;
      n.feeds[f].attached := false;
      undefine n.feeds[f].entry;
      undefine n.feeds[f].id;
      undefine n.feeds[f].session;
      undefine n.feeds[f].bad;
      n.feeds[f].overloaded := false;
    end;
  end;

  s := n;
end;
end;

-- checks
invariant "sequence state"
  forall q: session_t do
    s.issue_nxt[q] = s.snd_nxt[q] + ((s.frame_active & s.frame_session = q) ? 1 : 0)
  end;

invariant "arrays hold recorded IDs only"
  forall i: id_t do
    ((exists k: set_t do s.bloom[k][i] end) | s.exact_valid[i]) -> s.g.recorded[i] > 0
  end;

invariant "queues hold their own entries"
  forall q: session_t do
    forall j: entry_t do
      j < s.queues[q].count -> (linked(s.entries[s.queues[q].slot[j]].state) & s.entries[s.queues[q].slot[j]].session = q)
    end
  end;

invariant "every valid trigger has an outcome"
  quiescent() ->
    forall i: id_t do
      s.g.good_copy[i] -> (s.g.recorded[i] + s.g.reports[i] >= 1)
    end;

liveness "drains"
  quiescent() | !CHECK_DRAIN;

-- reached cases
cover "both copies in one cycle"
  s.feeds[1].phase = F_HEADER & s.feeds[0].phase = F_FIELDS & s.feeds[0].id = s.feeds[1].id;

cover "second copy due while the first is lookup-pending"
  exists x: entry_t do
    s.entries[x].state = E_LOOKUP & s.entries[x].active = 0
    & s.feeds[1].phase = F_IDLE & s.feeds[1].next = s.entries[x].id
  end;

cover "swap during an exact lookup"
  SWAPS = 0
  | exists x: entry_t do
    s.entries[x].state = E_EXACT & s.entries[x].exact_stage = 1 & s.entries[x].tag != s.tag
  end;

cover "takeover" s.g.takeover;

cover "takeover onto another session" s.g.moved | !COPY_OWN_SESSION;

cover "exact duplicate"
  exists x: entry_t do
    s.entries[x].state = E_EXACT & s.entries[x].exact_stage = 2 & s.entries[x].exact_found
  end;

cover "exact miss after a bloom hit"
  exists x: entry_t do
    s.entries[x].state = E_EXACT & s.entries[x].exact_stage = 2 & !s.entries[x].exact_found
  end;
