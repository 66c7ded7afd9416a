-- sizes
const
  SEQ_SIZE: 16;
  ISS: 15;
  ORDERS: 3;
  BLOCKS: 3;
  PEER_BUFFER: 2;
  TO_PEER_CHANNEL: 1;
  TO_SESSION_CHANNEL: 2;
  RETRY_LIMIT: 1;
  DUP_ACKS: 3;

-- design rules, each one false gives the design without it
  PIN_ON_SELECT: true;
  DRAIN_ON_CLOSE: true;
  ACK_DUE_ON_ABORT: true;
  PERSIST_ON_SHORT_WINDOW: true;
  WINDOW_EDGE_KEPT: true;

-- host remove and peer FIN
  CLOSE_EVENTS: false;

type
  seq_t: 0..SEQ_SIZE-1;
  delta_t: -SEQ_SIZE..SEQ_SIZE;
  order_t: 0..ORDERS;
  len_t: 0..2;
  wnd_t: 0..PEER_BUFFER;
  pos_t: 0..2*ORDERS;
  value_t: 0..2*ORDERS+1;
  block_t: scalarset(BLOCKS);
  count_t: 0..BLOCKS;
  segment_index_t: 1..BLOCKS;
  channel_index_t: 1..2;
  channel_count_t: 0..2;
  retry_t: 0..RETRY_LIMIT+1;
  dup_t: 0..DUP_ACKS;
  peer_seq_t: 0..1;

  block_r: record
    owner: order_t;
    head: boolean;
    seq: seq_t;
    len: len_t;
    value: value_t;
    link: block_t;
  end;

  segment_r: record
    order: order_t;
    seq: seq_t;
    len: len_t;
    first: block_t;
  end;

  frame_r: record
    active: boolean;
    order: order_t;
    seq: seq_t;
    len: len_t;
    first: block_t;
    ack: peer_seq_t;
  end;

  retx_state_t: enum {RETX_IDLE, RETX_SELECTED, RETX_READING};

  retx_r: record
    state: retx_state_t;
    order: order_t;
    first: block_t;
    release: boolean;
    source: order_t;
    next: block_t;
    seq: seq_t;
    len: len_t;
    value0: value_t;
    stale: boolean;
    ack: peer_seq_t;
  end;

  to_peer_kind_t: enum {TO_PEER_DATA, TO_PEER_STALE, TO_PEER_PROBE, TO_PEER_ACK};

  to_peer_r: record
    kind: to_peer_kind_t;
    seq: seq_t;
    len: len_t;
    value0: value_t;
    value1: value_t;
    ack: peer_seq_t;
  end;

  to_session_r: record
    seq: peer_seq_t;
    data: boolean;
    ack: seq_t;
    wnd: wnd_t;
  end;

var
  -- scheduler
  next_order: 1..ORDERS+1;
  issue_nxt: seq_t;

  -- tcp transmit
  snd_una: seq_t;
  snd_nxt: seq_t;
  snd_wnd: wnd_t;
  snd_wl1: peer_seq_t;
  snd_wl2: seq_t;
  rcv_nxt: peer_seq_t;
  ack_sent: peer_seq_t;
  ack_forced: boolean;
  frame: frame_r;
  closing: boolean;
  halted: boolean;
  retired: boolean;

  -- retransmit manager
  blocks: array [block_t] of block_r;
  ring: array [segment_index_t] of block_t;
  ring_count: count_t;
  segments: array [segment_index_t] of segment_r;
  segment_count: count_t;
  retx: retx_r;
  sweep: boolean;
  sweep_after: order_t;
  fast_pending: boolean;
  retries: retry_t;
  dup_count: dup_t;

  -- network
  to_peer: array [channel_index_t] of to_peer_r;
  to_peer_count: channel_count_t;
  to_session: array [channel_index_t] of to_session_r;
  to_session_count: channel_count_t;

  -- peer
  peer_rcv_nxt: seq_t;
  peer_buffered: wnd_t;
  peer_data_sent: boolean;
  peer_data_acked: boolean;

  -- checks only
  committed: array [pos_t] of value_t;
  handed: boolean;
  last_good_ack: peer_seq_t;

-- sequence arithmetic
function seq_add(a: seq_t; b: delta_t): seq_t;
begin
  return (a + b + SEQ_SIZE) % SEQ_SIZE;
end;

function seq_sub(a: seq_t; b: seq_t): delta_t;
var
  d: delta_t;
begin
  d := (a - b + SEQ_SIZE) % SEQ_SIZE;
  if d >= SEQ_SIZE / 2 then
    d := d - SEQ_SIZE;
  end;
  return d;
end;

function position(s: seq_t): delta_t;
begin
  return seq_sub(s, ISS);
end;

function order_len(o: order_t): len_t;
begin
  if o = 1 then
    return 1;
  end;
  return 2;
end;

-- ack due
function ack_due(): boolean;
begin
  return ack_sent != rcv_nxt | ack_forced;
end;

procedure frame_left(ack: peer_seq_t);
begin
  if ack > last_good_ack then
    last_good_ack := ack;
  end;
  if ack = rcv_nxt then
    ack_forced := false;
  end;
end;

-- channels, kept sorted so that order alone never makes a new state
function peer_key(m: to_peer_r): 0..65535;
var
  k: 0..65535;
begin
  k := 0;
  switch m.kind
  case TO_PEER_DATA:
    k := 1;
  case TO_PEER_STALE:
    k := 2;
  case TO_PEER_PROBE:
    k := 3;
  end;
  k := (k * SEQ_SIZE + (isundefined(m.seq) ? 0 : m.seq)) * 3;
  k := (k + (isundefined(m.len) ? 0 : m.len)) * (2 * ORDERS + 2);
  k := (k + (isundefined(m.value0) ? 0 : m.value0)) * (2 * ORDERS + 2);
  k := (k + (isundefined(m.value1) ? 0 : m.value1)) * 2;
  return k + m.ack;
end;

function session_key(m: to_session_r): 0..1023;
begin
  return ((m.seq * 2 + (m.data ? 1 : 0)) * SEQ_SIZE + m.ack) * (PEER_BUFFER + 1) + m.wnd;
end;

procedure send_to_peer(m: to_peer_r);
var
  at: channel_index_t;
begin
  if to_peer_count < TO_PEER_CHANNEL then
    at := to_peer_count + 1;
    for j: channel_index_t do
      if j <= to_peer_count & at > j then
        if peer_key(to_peer[j]) > peer_key(m) then
          at := j;
        end;
      end;
    end;
    for j: channel_index_t do
      if TO_PEER_CHANNEL + 1 - j > at & TO_PEER_CHANNEL + 1 - j <= to_peer_count + 1 then
        to_peer[TO_PEER_CHANNEL + 1 - j] := to_peer[TO_PEER_CHANNEL - j];
      end;
    end;
    to_peer[at] := m;
    to_peer_count := to_peer_count + 1;
  end;
end;

procedure send_to_session(m: to_session_r);
var
  at: channel_index_t;
begin
  if to_session_count < TO_SESSION_CHANNEL then
    at := to_session_count + 1;
    for j: channel_index_t do
      if j <= to_session_count & at > j then
        if session_key(to_session[j]) > session_key(m) then
          at := j;
        end;
      end;
    end;
    for j: channel_index_t do
      if TO_SESSION_CHANNEL + 1 - j > at & TO_SESSION_CHANNEL + 1 - j <= to_session_count + 1 then
        to_session[TO_SESSION_CHANNEL + 1 - j] := to_session[TO_SESSION_CHANNEL - j];
      end;
    end;
    to_session[at] := m;
    to_session_count := to_session_count + 1;
  end;
end;

procedure remove_to_peer(i: channel_index_t);
begin
  for j: channel_index_t do
    if j >= i & j < to_peer_count then
      to_peer[j] := to_peer[j + 1];
    end;
  end;
  undefine to_peer[to_peer_count];
  to_peer_count := to_peer_count - 1;
end;

procedure remove_to_session(i: channel_index_t);
begin
  for j: channel_index_t do
    if j >= i & j < to_session_count then
      to_session[j] := to_session[j + 1];
    end;
  end;
  undefine to_session[to_session_count];
  to_session_count := to_session_count - 1;
end;

-- free-block ring
procedure free_chain(first: block_t; len: len_t);
var
  b: block_t;
  next: block_t;
begin
  b := first;
  for k: 1..2 do
    if k <= len then
      if k < len then
        next := blocks[b].link;
      end;
      undefine blocks[b];
      blocks[b].owner := 0;
      ring_count := ring_count + 1;
      ring[ring_count] := b;
      if k < len then
        b := next;
      end;
    end;
  end;
end;

function take_block(): block_t;
var
  b: block_t;
begin
  b := ring[1];
  for j: segment_index_t do
    if j < ring_count then
      ring[j] := ring[j + 1];
    end;
  end;
  undefine ring[ring_count];
  ring_count := ring_count - 1;
  return b;
end;

-- a segment leaves the session list
procedure release_segment(s: segment_r);
begin
  if PIN_ON_SELECT & retx.state != RETX_IDLE & retx.order = s.order then
    retx.release := true;
  else
    free_chain(s.first, s.len);
  end;
end;

procedure drop_first_segment();
begin
  release_segment(segments[1]);
  for j: segment_index_t do
    if j < segment_count then
      segments[j] := segments[j + 1];
    end;
  end;
  undefine segments[segment_count];
  segment_count := segment_count - 1;
end;

procedure retire();
begin
  while segment_count > 0 do
    drop_first_segment();
  end;
  retired := true;
  closing := true;
  sweep := false;
  undefine sweep_after;
  fast_pending := false;
end;

-- ack event
procedure ack_event(m: to_session_r);
var
  advanced: delta_t;
  outstanding: delta_t;
  take_window: boolean;
  edge: seq_t;
begin
  advanced := seq_sub(m.ack, snd_una);
  outstanding := seq_sub(snd_nxt, snd_una);
  edge := seq_add(snd_una, snd_wnd);

  if seq_sub(m.ack, snd_nxt) > 0 then
    error "ack above snd_nxt from a peer that acknowledges only what it received";
  end;

  if advanced < 0 then
    return;
  end;

  -- duplicate ack as RFC 5681 counts it
  if advanced = 0 & !m.data & m.wnd = snd_wnd & outstanding > 0 then
    if dup_count < DUP_ACKS then
      dup_count := dup_count + 1;
      if dup_count = DUP_ACKS then
        fast_pending := true;
      end;
    end;
  end;

  -- new data acknowledged
  if advanced > 0 then
    snd_una := m.ack;
    if WINDOW_EDGE_KEPT then
      snd_wnd := seq_sub(edge, snd_una) >= 0 ? seq_sub(edge, snd_una) : 0;
    end;
    dup_count := 0;
    retries := 0;
    while segment_count > 0 & seq_sub(seq_add(segments[1].seq, segments[1].len), snd_una) <= 0 do
      drop_first_segment();
    end;
    if segment_count = 0 then
      sweep := false;
      undefine sweep_after;
      fast_pending := false;
    end;
  end;

  -- window update by the snd_wl1 and snd_wl2 rule
  take_window := snd_wl1 < m.seq | (snd_wl1 = m.seq & seq_sub(m.ack, snd_wl2) >= 0);
  if take_window then
    -- a late update must not pull the right edge back
    if WINDOW_EDGE_KEPT & seq_sub(seq_add(m.ack, m.wnd), edge) < 0 then
      snd_wnd := seq_sub(edge, snd_una);
    else
      snd_wnd := m.wnd;
    end;
    snd_wl1 := m.seq;
    snd_wl2 := m.ack;
  end;
end;

-- head segment against the usable window
function head_fits(): boolean;
begin
  return seq_sub(issue_nxt, snd_una) + order_len(next_order) <= snd_wnd;
end;

function progress_done(): boolean;
begin
  return retired
       | (next_order > ORDERS & snd_una = snd_nxt & !frame.active
          & retx.state = RETX_IDLE & !ack_due());
end;

startstate "installed"
begin
  undefine blocks;
  undefine ring;
  undefine segments;
  undefine to_peer;
  undefine to_session;
  undefine committed;
  undefine frame;
  undefine retx;
  undefine sweep_after;

  next_order := 1;
  issue_nxt := ISS;
  snd_una := ISS;
  snd_nxt := ISS;
  snd_wnd := PEER_BUFFER;
  snd_wl1 := 0;
  snd_wl2 := ISS;
  rcv_nxt := 0;
  ack_sent := 0;
  ack_forced := false;
  frame.active := false;
  closing := false;
  halted := false;
  retired := false;

  ring_count := 0;
  for b: block_t do
    blocks[b].owner := 0;
    ring_count := ring_count + 1;
    ring[ring_count] := b;
  end;
  segment_count := 0;
  retx.state := RETX_IDLE;
  retx.release := false;
  sweep := false;
  fast_pending := false;
  retries := 0;
  dup_count := 0;

  to_peer_count := 0;
  to_session_count := 0;

  peer_rcv_nxt := ISS;
  peer_buffered := 0;
  peer_data_sent := false;
  peer_data_acked := false;

  handed := false;
  last_good_ack := 0;
end;

-- scheduler issues the head order, possibly speculatively
rule "issue"
  !closing & !frame.active & next_order <= ORDERS
  & ring_count >= order_len(next_order) & head_fits()
==>
var
  b: block_t;
  previous: block_t;
begin
  frame.active := true;
  frame.order := next_order;
  frame.seq := issue_nxt;
  frame.len := order_len(next_order);
  frame.ack := rcv_nxt;
  ack_sent := rcv_nxt;

  for k: 0..1 do
    if k < frame.len then
      b := take_block();
      blocks[b].owner := frame.order;
      blocks[b].head := k = 0;
      blocks[b].seq := seq_add(frame.seq, k);
      blocks[b].value := 2 * frame.order + k;
      if k = 0 then
        blocks[b].len := frame.len;
        frame.first := b;
      else
        blocks[previous].link := b;
      end;
      previous := b;
    end;
  end;

  issue_nxt := seq_add(issue_nxt, frame.len);
end;

-- good fcs and good verdict
rule "commit"
  frame.active
==>
var
  m: to_peer_r;
  b: block_t;
begin
  segment_count := segment_count + 1;
  segments[segment_count].order := frame.order;
  segments[segment_count].seq := frame.seq;
  segments[segment_count].len := frame.len;
  segments[segment_count].first := frame.first;

  committed[position(frame.seq)] := 2 * frame.order;
  if frame.len = 2 then
    committed[position(frame.seq) + 1] := 2 * frame.order + 1;
  end;
  snd_nxt := seq_add(snd_nxt, frame.len);

  m.kind := TO_PEER_DATA;
  m.seq := frame.seq;
  m.len := frame.len;
  m.value0 := 2 * frame.order;
  if frame.len = 2 then
    m.value1 := 2 * frame.order + 1;
  end;
  m.ack := frame.ack;
  send_to_peer(m);
  frame_left(frame.ack);

  next_order := next_order + 1;
  undefine frame;
  frame.active := false;
  assert issue_nxt = snd_nxt "issue_nxt and snd_nxt disagree after commit";
end;

-- bad verdict after the frame started, with or without a takeover copy
ruleset takeover: boolean do
  rule "abort"
    frame.active
  ==>
  begin
    free_chain(frame.first, frame.len);
    issue_nxt := seq_add(issue_nxt, -frame.len);
    if ACK_DUE_ON_ABORT then
      ack_forced := true;
    end;
    if !takeover then
      next_order := next_order + 1;
    end;
    undefine frame;
    frame.active := false;
    assert issue_nxt = snd_nxt "abort left issued sequence behind";
  end;
end;

-- retransmission timeout
rule "rto"
  !retired & !halted & seq_sub(snd_nxt, snd_una) > 0 & !sweep
==>
begin
  retries := retries + 1;
  if retries > RETRY_LIMIT then
    halted := true;
    closing := true;
    if DRAIN_ON_CLOSE then
      handed := true;
    end;
    fast_pending := false;
  else
    sweep := true;
    sweep_after := 0;
  end;
end;

-- select a segment to resend
rule "retx select"
  retx.state = RETX_IDLE & !retired & segment_count > 0 & (fast_pending | sweep)
==>
var
  chosen: 0..BLOCKS;
begin
  chosen := 0;
  if fast_pending then
    chosen := 1;
    fast_pending := false;
  else
    for j: segment_index_t do
      if chosen = 0 & j <= segment_count then
        if segments[j].order > sweep_after then
          chosen := j;
        end;
      end;
    end;
  end;

  if chosen = 0 then
    sweep := false;
    undefine sweep_after;
  else
    if sweep & segments[chosen].order > sweep_after then
      sweep_after := segments[chosen].order;
    end;
    retx.state := RETX_SELECTED;
    retx.order := segments[chosen].order;
    retx.first := segments[chosen].first;
    retx.release := false;
  end;
end;

procedure retx_finish();
var
  m: to_peer_r;
begin
  if retx.stale then
    m.kind := TO_PEER_STALE;
  else
    m.kind := TO_PEER_DATA;
    m.seq := retx.seq;
    m.len := retx.len;
    m.value0 := retx.value0;
  end;
  m.ack := retx.ack;
  if retx.len = 2 & !retx.stale then
    m.value1 := blocks[retx.next].value;
  end;
  send_to_peer(m);
  frame_left(retx.ack);

  if retx.release then
    assert blocks[retx.first].owner = retx.order "pinned blocks changed owner";
    free_chain(retx.first, blocks[retx.first].len);
  end;
  undefine retx;
  retx.state := RETX_IDLE;
  retx.release := false;
end;

-- first ring read: descriptor and first block, header built
rule "retx read descriptor"
  retx.state = RETX_SELECTED
==>
var
  b: block_t;
begin
  b := retx.first;
  retx.ack := rcv_nxt;
  ack_sent := rcv_nxt;
  retx.stale := false;

  if blocks[b].owner = 0 then
    -- freed and not reused, the peer has these bytes already
    retx.stale := true;
    retx.len := 1;
  else
    if !blocks[b].head then
      error "retransmission took its descriptor from a data block";
    end;
    if PIN_ON_SELECT then
      assert blocks[b].owner = retx.order "pinned descriptor block changed owner";
    end;
    retx.source := blocks[b].owner;
    retx.seq := blocks[b].seq;
    retx.len := blocks[b].len;
    retx.value0 := blocks[b].value;
    if retx.len = 2 then
      retx.next := blocks[b].link;
    end;
  end;

  if retx.len = 2 then
    retx.state := RETX_READING;
  else
    retx_finish();
  end;
end;

-- second ring read
rule "retx read data"
  retx.state = RETX_READING
==>
begin
  if blocks[retx.next].owner != retx.source then
    -- only a freed segment loses its blocks, so the peer has these bytes
    assert !PIN_ON_SELECT "pinned data block changed owner";
    retx.stale := true;
  end;
  retx_finish();
end;

-- persist probe
rule "persist"
  !closing & !frame.active & seq_sub(snd_nxt, snd_una) = 0 & next_order <= ORDERS
  & !head_fits() & (PERSIST_ON_SHORT_WINDOW | snd_wnd = 0)
==>
var
  m: to_peer_r;
begin
  m.kind := TO_PEER_PROBE;
  m.seq := seq_add(snd_una, -1);
  m.len := 0;
  m.ack := rcv_nxt;
  ack_sent := rcv_nxt;
  send_to_peer(m);
  frame_left(rcv_nxt);
end;

-- pure ack
rule "pure ack"
  !retired & ack_due()
==>
var
  m: to_peer_r;
begin
  m.kind := TO_PEER_ACK;
  m.ack := rcv_nxt;
  ack_sent := rcv_nxt;
  send_to_peer(m);
  frame_left(rcv_nxt);
end;

-- host remove or peer fin
rule "close request"
  CLOSE_EVENTS & !closing
==>
begin
  closing := true;
end;

rule "retire"
  closing & !retired & !frame.active
  & (!DRAIN_ON_CLOSE | halted | seq_sub(snd_nxt, snd_una) = 0)
==>
begin
  if seq_sub(snd_nxt, snd_una) != 0 & !handed then
    error "session retired with committed bytes neither acknowledged nor handed to the host";
  end;
  retire();
end;

-- segment from the peer
ruleset i: channel_index_t do
  rule "session receive"
    i <= to_session_count
  ==>
  var
    m: to_session_r;
  begin
    m := to_session[i];
    remove_to_session(i);
    if !retired then
      if m.data then
        if m.seq = rcv_nxt then
          rcv_nxt := 1;
        else
          ack_forced := true;
        end;
      end;
      ack_event(m);
    end;
  end;
end;

-- network faults
ruleset i: channel_index_t do
  rule "drop to peer"
    i <= to_peer_count
  ==>
  begin
    remove_to_peer(i);
  end;

  rule "duplicate to peer"
    i <= to_peer_count & to_peer_count < TO_PEER_CHANNEL
  ==>
  begin
    send_to_peer(to_peer[i]);
  end;

  rule "drop to session"
    i <= to_session_count
  ==>
  begin
    remove_to_session(i);
  end;

  rule "duplicate to session"
    i <= to_session_count & to_session_count < TO_SESSION_CHANNEL
  ==>
  begin
    send_to_session(to_session[i]);
  end;
end;

-- peer
procedure peer_ack();
var
  m: to_session_r;
begin
  m.seq := 0;
  if peer_data_sent then
    m.seq := 1;
  end;
  m.data := false;
  m.ack := peer_rcv_nxt;
  m.wnd := PEER_BUFFER - peer_buffered;
  send_to_session(m);
end;

procedure peer_accept(s: seq_t; v: value_t);
var
  p: delta_t;
begin
  p := position(s);
  if p >= position(snd_nxt) | committed[p] != v then
    error "peer received a byte that differs from the committed stream";
  end;
  peer_rcv_nxt := seq_add(peer_rcv_nxt, 1);
  peer_buffered := peer_buffered + 1;
end;

ruleset i: channel_index_t do
  rule "peer receive"
    i <= to_peer_count
  ==>
  var
    m: to_peer_r;
    offset: delta_t;
  begin
    m := to_peer[i];
    remove_to_peer(i);

    if m.ack = 1 then
      peer_data_acked := true;
    end;

    switch m.kind
    case TO_PEER_DATA:
      offset := seq_sub(peer_rcv_nxt, m.seq);
      if offset < 0 then
        -- gap, dropped
      else
        if offset = 0 & m.len >= 1 & peer_buffered < PEER_BUFFER then
          peer_accept(m.seq, m.value0);
        end;
        if offset <= 1 & m.len = 2 & peer_buffered < PEER_BUFFER then
          peer_accept(seq_add(m.seq, 1), m.value1);
        end;
      end;
      peer_ack();
    case TO_PEER_STALE:
      peer_ack();
    case TO_PEER_PROBE:
      if seq_sub(m.seq, peer_rcv_nxt) >= 0 then
        error "probe above the acknowledged sequence";
      end;
      peer_ack();
    case TO_PEER_ACK:
    end;
  end;
end;

rule "peer application reads"
  peer_buffered > 0
==>
begin
  peer_buffered := peer_buffered - 1;
  peer_ack();
end;

rule "peer sends data"
  !peer_data_acked
==>
var
  m: to_session_r;
begin
  peer_data_sent := true;
  m.seq := 0;
  m.data := true;
  m.ack := peer_rcv_nxt;
  m.wnd := PEER_BUFFER - peer_buffered;
  send_to_session(m);
end;

rule "quiescent"
  progress_done() & to_peer_count = 0 & to_session_count = 0
==>
begin
end;

-- checks
invariant "sequence order"
  seq_sub(snd_nxt, snd_una) >= 0 & seq_sub(issue_nxt, snd_nxt) >= 0;

invariant "send window"
  seq_sub(snd_nxt, snd_una) <= snd_wnd;

function ring_holds(b: block_t): 0..BLOCKS;
var
  n: 0..BLOCKS;
begin
  n := 0;
  for j: segment_index_t do
    if j <= ring_count then
      if ring[j] = b then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function owner_live(o: order_t): boolean;
begin
  if frame.active & frame.order = o then
    return true;
  end;
  if retx.release & retx.order = o then
    return true;
  end;
  for j: segment_index_t do
    if j <= segment_count then
      if segments[j].order = o then
        return true;
      end;
    end;
  end;
  return false;
end;

invariant "block ownership"
  forall b: block_t do
    (blocks[b].owner = 0 ? ring_holds(b) = 1 : (ring_holds(b) = 0 & owner_live(blocks[b].owner)))
  end;

invariant "segment chains"
  forall j: segment_index_t do
    j <= segment_count ->
      (blocks[segments[j].first].owner = segments[j].order
       & blocks[segments[j].first].head
       & (segments[j].len = 2 ->
            (blocks[segments[j].first].link != segments[j].first
             & blocks[blocks[segments[j].first].link].owner = segments[j].order)))
  end;

invariant "block count"
  ring_count
  + (frame.active ? frame.len : 0)
  + (retx.release ? blocks[retx.first].len : 0)
  + (segment_count >= 1 ? segments[1].len : 0)
  + (segment_count >= 2 ? segments[2].len : 0)
  + (segment_count >= 3 ? segments[3].len : 0)
  = BLOCKS;

invariant "acknowledgment sent"
  (!retired & !frame.active & retx.state != RETX_READING & !ack_due())
    -> last_good_ack = rcv_nxt;

liveness "progress"
  progress_done();

-- reached cases
-- dup acks need a channel that can duplicate, a zero window needs three orders
cover "fast retransmit"
  fast_pending | (TO_PEER_CHANNEL = 1 & TO_SESSION_CHANNEL = 1);

cover "probe on a short open window"
  !closing & !frame.active & snd_nxt = snd_una & next_order <= ORDERS
  & !head_fits() & snd_wnd > 0;

cover "zero window with data queued"
  (snd_wnd = 0 & next_order <= ORDERS) | ORDERS < 3;

cover "retry limit"
  halted;

cover "two-block retransmission"
  retx.state = RETX_READING;

cover "acknowledged while pinned"
  retx.release;

cover "sequence wrap"
  snd_una < ISS & segment_count > 0;
