-- Crossing lifecycle: two links, two banks, a ring of four slots, two triggers
--
-- Crossings are counted from the collector pointer g, so time runs on while
-- the state stays finite. A message that a state does not expect is an
-- error. The model leaves out:
--  * the network and the head-window steering. A word reaches its bank in
--    the step it leaves the queue, and each lane sends in crossing order.
--  * queue depth. Closes are never lost, and a hit dropped at a full queue is
--    the same to the lifecycle as a hit that was never sent.
--  * truncation, the policer, quotas, flags and dropped counts, which move no
--    pointer.
--  * the bcid and its extension. A header names its crossing, and an order
--    error is one more way to unlock.
--  * the seal span, and the pipelines behind S and the pin counts.
--  * more than one hit per list, or hits in more than one list at a time.
--  * now more than MAX_LEAD crossings ahead of g, and a strobe before the
--    horizon pipeline has caught up (8 cycles against 10).
-- Queue output leaves as soon as deskew and the ring guard let it. Every
-- other rule commutes with it, and it only enables them (through S), so this
-- hides no order of these rules. Backpressure is kept for the marker of g in
-- runs without hits, which is what the collector's seal test needs.
-- A window is pinned and unpinned in one step, because the collector sees
-- only the pin of g, and it is read in the step that finds it complete,
-- because a sealed and pinned list never changes.

const
  LINKS: 2;
  BANKS: 2;
  RING: 4;
  WINDOW: 2;
  LATENCY: 1;
  MARGIN: 1;
  RETENTION: 4;          -- LATENCY + WINDOW + MARGIN
  MAX_LEAD: 6;
  MAX_HITS: 1;
  HIT_LISTS: 1;
  TRIGGERS: 2;
  SILENT_LINK: 1;

type
  link_t: 0..LINKS-1;
  bank_t: 0..BANKS-1;
  slot_t: 0..RING-1;
  xing_t: 0..MAX_LEAD;
  back_t: -1..MAX_LEAD;      -- -1: behind g
  count_t: 0..MAX_HITS;
  trig_t: 0..TRIGGERS-1;

  -- open: oldest crossing not closed, the current one while locked
  -- sent: oldest crossing whose marker has not left the queue
  -- link_xing: the crossing the link is sending, kept while locked
  lane_t: record
    locked: boolean;
    open: xing_t;
    sent: xing_t;
    link_xing: xing_t;
  end;

  -- Open-list table entry. The crossing belongs to the model.
  table_t: record
    hits: count_t;
    xing: xing_t;
  end;

  trig_state_t: enum { T_IDLE, T_WAIT, T_PINNED };

  -- Index 0 is the oldest trigger in flight
  trig_rec_t: record
    state: trig_state_t;
    first: back_t;
  end;

var
  now: xing_t;
  horizon: back_t;
  committing: boolean;
  held: 0..LINKS;            -- lane whose queue output is held, LINKS: none
  silent: boolean;           -- link SILENT_LINK sends nothing more
  lanes: array [link_t] of lane_t;
  queued: array [link_t] of array [xing_t] of boolean;

  -- Banks are numbered from g, so bank b holds link (b - c) mod BANKS at
  -- crossing c, and the numbers turn over when g moves
  table: array [bank_t] of array [link_t] of table_t;
  dir: array [bank_t] of array [slot_t] of count_t;
  pins: array [slot_t] of 0..TRIGGERS;
  trig: array [trig_t] of trig_rec_t;

  -- Hits that each lane took, per crossing, for the data checks
  taken: array [link_t] of array [xing_t] of count_t;

function bank_of(c: xing_t; l: link_t): bank_t;
begin
  return (c + l) % BANKS;
end;

function link_of(c: xing_t; b: bank_t): link_t;
begin
  return (b + BANKS * MAX_LEAD - c) % BANKS;
end;

function slot_of(c: xing_t): slot_t;
begin
  return c % RING;
end;

-- Closed record of a bank: a marker has arrived for every crossing below
function bank_frontier(b: bank_t): xing_t;
var c: xing_t;
begin
  c := 0;
  while c < MAX_LEAD & c < lanes[link_of(c, b)].sent do
    c := c + 1;
  end;
  return c;
end;

-- The list of link l that bank b expects next
function next_list(b: bank_t; l: link_t): xing_t;
begin
  if bank_of(lanes[l].sent, l) = b then
    return lanes[l].sent;
  end;
  return lanes[l].sent + 1;
end;

function sealed(): xing_t;
var s: xing_t;
begin
  s := bank_frontier(0);
  for b: bank_t do
    if bank_frontier(b) < s then s := bank_frontier(b); end;
  end;
  return s;
end;

function late_floor(): xing_t;
begin
  if now >= MARGIN then return now - MARGIN; end;
  return 0;
end;

-- Unlocked lanes count as now - MARGIN
function horizon_target(): xing_t;
var low: xing_t;
begin
  low := now;
  for l: link_t do
    if !lanes[l].locked then
      if late_floor() < low then low := late_floor(); end;
    elsif lanes[l].open < low then
      low := lanes[l].open;
    end;
  end;
  if low < late_floor() then low := late_floor(); end;
  return low;
end;

function hit_lists(): 0..LINKS*(MAX_LEAD+1);
var n: 0..LINKS*(MAX_LEAD+1);
begin
  n := 0;
  for l: link_t do
    for c: xing_t do
      if taken[l][c] > 0 then n := n + 1; end;
    end;
  end;
  return n;
end;

-- Deskew and ring guard
function can_send(l: link_t): boolean;
var c: xing_t;
begin
  if held = l then return false; end;
  c := lanes[l].sent;
  if c > horizon | c >= RING then return false; end;
  return queued[l][c] | c < lanes[l].open;
end;

function queues_idle(): boolean;
begin
  for l: link_t do
    if can_send(l) then return false; end;
  end;
  return true;
end;

function talking(l: link_t): boolean;
begin
  return !silent | l != SILENT_LINK;
end;

procedure unlock(l: link_t);
begin
  lanes[l].locked := false;
  undefine lanes[l].link_xing;
end;

procedure retire(t: trig_t);
begin
  trig[t].state := T_IDLE;
  undefine trig[t].first;
  if t = 0 & trig[1].state != T_IDLE then
    trig[0] := trig[1];
    trig[1].state := T_IDLE;
    undefine trig[1].first;
  end;
end;

-- g moves on by one crossing
procedure shift();
var next_table: array [bank_t] of array [link_t] of table_t;
var next_dir: array [bank_t] of array [slot_t] of count_t;
begin
  assert now > 0 "collector reached now";
  now := now - 1;
  assert horizon >= 0 "collector passed the horizon";
  horizon := horizon - 1;

  -- lanes
  for l: link_t do
    assert lanes[l].sent > 0 "collector passed a lane";
    assert !queued[l][0] "queued hit behind the collector";
    lanes[l].open := lanes[l].open - 1;
    lanes[l].sent := lanes[l].sent - 1;
    if lanes[l].locked then
      lanes[l].link_xing := lanes[l].link_xing - 1;
    end;
    for c: xing_t do
      if c < MAX_LEAD then
        queued[l][c] := queued[l][c + 1];
        taken[l][c] := taken[l][c + 1];
      else
        queued[l][c] := false;
        taken[l][c] := 0;
      end;
    end;
  end;

  -- banks, renumbered from the new g
  for b: bank_t do
    for l: link_t do
      next_table[b][l] := table[(b + 1) % BANKS][l];
      if next_table[b][l].hits > 0 then
        assert next_table[b][l].xing > 0 "open list behind the collector";
        next_table[b][l].xing := next_table[b][l].xing - 1;
      end;
    end;
    for s: slot_t do
      if s < RING - 1 & !isundefined(dir[(b + 1) % BANKS][s + 1]) then
        next_dir[b][s] := dir[(b + 1) % BANKS][s + 1];
      else
        undefine next_dir[b][s];
      end;
    end;
  end;
  table := next_table;
  dir := next_dir;

  -- pins and triggers
  for s: slot_t do
    if s < RING - 1 then
      pins[s] := pins[s + 1];
    else
      pins[s] := 0;
    end;
  end;
  for t: trig_t do
    if trig[t].state != T_IDLE & trig[t].first >= 0 then
      if trig[t].first = 0 then
        assert RETENTION <= now + 1 "trigger expired inside the retention";
      end;
      trig[t].first := trig[t].first - 1;
    end;
  end;
end;

startstate
begin
  now := 0;
  horizon := 0;
  committing := false;
  held := LINKS;
  silent := false;
  for l: link_t do
    lanes[l].locked := false;
    lanes[l].open := 0;
    lanes[l].sent := 0;
    undefine lanes[l].link_xing;
    for c: xing_t do
      queued[l][c] := false;
      taken[l][c] := 0;
    end;
  end;
  for b: bank_t do
    for l: link_t do
      table[b][l].hits := 0;
      undefine table[b][l].xing;
    end;
    for s: slot_t do
      undefine dir[b][s];
    end;
  end;
  for s: slot_t do
    pins[s] := 0;
  end;
  for t: trig_t do
    trig[t].state := T_IDLE;
    undefine trig[t].first;
  end;
end;

-- From here on the link sends nothing, locked or not
rule "link falls silent"
  queues_idle() & !silent
==>
begin
  silent := true;
end;

-- Crossing strobe, once the horizon has caught up
rule "strobe"
  queues_idle() & now < MAX_LEAD & horizon >= horizon_target()
==>
begin
  now := now + 1;
end;

-- Registered horizon, forward only. Every lane behind it closes at once.
ruleset v: xing_t do
  rule "horizon"
    queues_idle() & horizon < v & v <= horizon_target()
  ==>
  begin
    horizon := v;
    for l: link_t do
      if lanes[l].open < v then
        cover "late close of a locked lane" lanes[l].locked;
        cover "horizon closes a silent link" silent & l = SILENT_LINK;
        lanes[l].open := v;
        if lanes[l].locked then
          unlock(l);
        end;
      end;
    end;
  end;
end;

ruleset l: link_t do

  -- A header of crossing c. A locked lane closes the crossings before it.
  -- An unlocked lane locks when c is not before h and after every crossing
  -- it has closed, and closes the crossings it skipped.
  ruleset c: xing_t do
    rule "header"
      queues_idle() & talking(l) & c <= now
      & (lanes[l].locked -> c > lanes[l].open)
      & (!lanes[l].locked -> c >= horizon & c >= lanes[l].open)
    ==>
    begin
      cover "lock closes a run of skipped crossings" !lanes[l].locked & c > lanes[l].open;
      lanes[l].open := c;
      lanes[l].locked := true;
      lanes[l].link_xing := c;
    end;
  end;

  rule "hit"
    queues_idle() & talking(l) & lanes[l].locked & held = LINKS
    & taken[l][lanes[l].open] < MAX_HITS & hit_lists() < HIT_LISTS
  ==>
  var c: xing_t;
  begin
    c := lanes[l].open;
    assert c = lanes[l].link_xing "hit filed under another crossing";
    assert c >= horizon "hit behind the horizon";
    queued[l][c] := true;
    taken[l][c] := taken[l][c] + 1;
  end;

  -- link_error word, order error or resync
  rule "link error"
    queues_idle() & talking(l) & lanes[l].locked
  ==>
  begin
    unlock(l);
  end;

  -- Backpressure on the marker of g, in a run without hits
  rule "hold"
    held = LINKS & lanes[l].sent = 0 & lanes[l].open > 0 & hit_lists() = 0
  ==>
  begin
    held := l;
  end;

  rule "release"
    held = l
  ==>
  begin
    held := LINKS;
  end;

  -- Queue output
  rule "send hit"
    can_send(l) & queued[l][lanes[l].sent]
  ==>
  var c: xing_t; b: bank_t;
  begin
    c := lanes[l].sent;
    b := bank_of(c, l);
    assert c >= next_list(b, l) "hit after its marker";
    assert c <= next_list(b, l) "hit for another list";
    if table[b][l].hits > 0 then
      assert table[b][l].xing = c "hit for another list";
      assert table[b][l].hits < MAX_HITS "list overflow";
    else
      table[b][l].xing := c;
    end;
    table[b][l].hits := table[b][l].hits + 1;
    queued[l][c] := false;
  end;

  rule "send marker"
    can_send(l) & !queued[l][lanes[l].sent]
  ==>
  var c: xing_t; b: bank_t;
  begin
    c := lanes[l].sent;
    b := bank_of(c, l);
    assert c >= next_list(b, l) "second marker for a list";
    assert c <= next_list(b, l) "marker for another list";
    assert c < RING & isundefined(dir[b][slot_of(c)]) "slot written before it was freed";
    if table[b][l].hits > 0 then
      assert table[b][l].xing = c "marker for another list";
    end;
    dir[b][slot_of(c)] := table[b][l].hits;
    assert dir[b][slot_of(c)] = taken[l][c] "list lost or gained hits";
    table[b][l].hits := 0;
    undefine table[b][l].xing;
    lanes[l].sent := c + 1;
  end;
end;

-- Collector. Commit closes admission to g, and the free that follows moves
-- g on, which opens the slot to the ring guard.
rule "commit"
  queues_idle() & !committing & now >= RETENTION & sealed() > 0 & pins[0] = 0
==>
begin
  committing := true;
end;

rule "free"
  queues_idle() & committing
==>
begin
  for b: bank_t do
    assert !isundefined(dir[b][0]) "collecting a list that is not there";
  end;
  assert pins[0] = 0 "freeing a pinned crossing";
  shift();
  committing := false;
end;

-- Accept, with its window's first crossing anywhere up to now - LATENCY or
-- already behind g
ruleset f: back_t do
  rule "accept"
    queues_idle() & f + LATENCY <= now & trig[TRIGGERS-1].state = T_IDLE
  ==>
  var t: trig_t;
  begin
    if trig[0].state = T_IDLE then t := 0; else t := 1; end;
    trig[t].state := T_WAIT;
    trig[t].first := f;
  end;
end;

ruleset t: trig_t do

  -- In trigger order, once the window's last crossing is within the ring.
  -- Expiry is decided against the committed pointer.
  rule "admit"
    queues_idle() & trig[t].state = T_WAIT
    & (t = 0 | trig[0].state != T_WAIT)
    & trig[t].first + WINDOW - 1 < RING
  ==>
  begin
    if trig[t].first < 0 | (trig[t].first = 0 & committing) then
      if trig[t].first = 0 then
        cover "admission meets the free of its first crossing" true;
        assert RETENTION <= now "trigger expired inside the retention";
      end;
      retire(t);
    else
      for w: 0..WINDOW-1 do
        pins[slot_of(trig[t].first + w)] := pins[slot_of(trig[t].first + w)] + 1;
      end;
      trig[t].state := T_PINNED;
    end;
  end;

  -- Window-complete, read and unpin
  rule "read"
    queues_idle() & trig[t].state = T_PINNED
    & trig[t].first + WINDOW - 1 < sealed()
  ==>
  var c: back_t;
  begin
    for w: 0..WINDOW-1 do
      c := trig[t].first + w;
      assert c >= 0 & c < RING "window list collected or of another lap";
      for b: bank_t do
        assert !isundefined(dir[b][slot_of(c)]) "window list not written";
        assert dir[b][slot_of(c)] = taken[link_of(c, b)][c] "window list lost or gained hits";
        cover "window read with a hit" dir[b][slot_of(c)] > 0;
      end;
      assert pins[slot_of(c)] > 0 "unpinning an unpinned slot";
      pins[slot_of(c)] := pins[slot_of(c)] - 1;
    end;
    retire(t);
  end;
end;

invariant "pins match the pinned windows"
  forall s: slot_t do
    pins[s] = (trig[0].state = T_PINNED & trig[0].first <= s & s < trig[0].first + WINDOW ? 1 : 0)
            + (trig[1].state = T_PINNED & trig[1].first <= s & s < trig[1].first + WINDOW ? 1 : 0)
  end;

invariant "horizon never passes now"
  horizon <= now;

invariant "lane pointers in order"
  forall l: link_t do
    lanes[l].sent <= lanes[l].open & lanes[l].open <= now
    & (lanes[l].locked -> horizon <= lanes[l].open)
  end;

invariant "triggers admitted in order"
  (trig[1].state != T_IDLE -> trig[0].state != T_IDLE)
  & !(trig[0].state = T_WAIT & trig[1].state = T_PINNED);

cover "ring guard holds a closed crossing"
  exists l: link_t do
    lanes[l].sent = RING & lanes[l].sent < lanes[l].open & lanes[l].sent <= horizon
  end;

cover "trigger waits for the ring"
  exists t: trig_t do
    trig[t].state = T_WAIT & trig[t].first + WINDOW - 1 >= RING
  end;

cover "two windows pin one slot"
  exists s: slot_t do pins[s] = TRIGGERS end;

cover "pin holds g past its retention"
  !committing & now > RETENTION & sealed() > 0 & pins[0] > 0;

cover "marker of g held past the retention"
  held != LINKS & now >= RETENTION;

cover "bank closed a crossing past its frontier"
  exists b: bank_t do
    bank_frontier(b) < MAX_LEAD
    & lanes[link_of(bank_frontier(b) + 1, b)].sent > bank_frontier(b) + 1
  end;

liveness "collector keeps moving"
  committing;

liveness "every trigger finishes"
  trig[0].state = T_IDLE;
