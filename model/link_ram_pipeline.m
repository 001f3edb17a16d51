-- Link-RAM pipeline of one bank, cycle by cycle

const
  CELLS: 5;
  ROWS: 2;               -- cell c sits in row c mod ROWS
  LINKS: 2;
  LISTS: 2;              -- closed lists held by the directory
  SLOTS: 2;              -- matcher walk slots on this bank
  PREFETCH: 2;
  URGENT_LEVEL: 2;       -- walks wait while fewer cells are prefetched
  WAIT_LIMIT: 3;         -- most cycles a hit waits for a cell

type
  cell_t: 0..CELLS-1;
  count_t: 0..CELLS;
  pos_t: 0..CELLS-1;
  link_t: scalarset(LINKS);
  list_idx_t: scalarset(LISTS);
  slot_idx_t: scalarset(SLOTS);
  prefetch_idx_t: 0..PREFETCH-1;
  prefetch_count_t: 0..PREFETCH;
  kind_t: enum { HIT, MARKER };

  -- Head, tail and count are the registers of the design. The cells in
  -- append order belong to the model and are what the checks compare with.
  list_t: record
    count: count_t;
    head: cell_t;
    tail: cell_t;
    cells: array [pos_t] of cell_t;
  end;

  -- A walk read carries the cell that the slot chose and, for the checks,
  -- the list position it should be
  walk_t: record
    valid: boolean;
    slot: slot_idx_t;
    list: list_idx_t;
    pos: pos_t;
    cell: cell_t;
    next: cell_t;
  end;

  -- Matcher slot walking one closed list from its head. pos is the next
  -- read to issue and cell the slot's own copy of the pointer, taken from
  -- the registered answer.
  slot_t: record
    active: boolean;
    list: list_idx_t;
    pos: count_t;
    cell: cell_t;
  end;

var
  -- Front end
  word_valid: boolean;
  word_kind: kind_t;
  word_link: link_t;
  cell_wait: 0..WAIT_LIMIT;
  open_lists: array [link_t] of list_t;
  write_data: boolean;
  write_link: boolean;
  write_cell: cell_t;
  write_next: cell_t;

  -- Directory
  closed_lists: array [list_idx_t] of list_t;

  -- Walk reads
  slots: array [slot_idx_t] of slot_t;
  walk_request: walk_t;
  walk_issued: walk_t;
  walk_answer: walk_t;

  -- Cell allocator
  never_used: count_t;
  prefetch: array [prefetch_idx_t] of cell_t;
  prefetch_count: prefetch_count_t;
  free_head: cell_t;
  head_pending: boolean;
  free_tail: cell_t;
  free_count: count_t;
  free_cells: array [pos_t] of cell_t;
  splice_valid: boolean;
  splice: list_t;
  splice_offer: boolean;
  splice_from: list_idx_t;
  pop_urgent: boolean;

  -- Link RAM
  link_ram: array [cell_t] of cell_t;
  read_data: cell_t;

  -- Requests stop while the bank drains
  draining: boolean;

function Row(cell: cell_t): 0..ROWS-1;
begin
  return cell % ROWS;
end;

procedure ClearList(var list: list_t);
begin
  undefine list;
  list.count := 0;
end;

procedure ClearWalk(var walk: walk_t);
begin
  undefine walk;
  walk.valid := false;
end;

function DirectoryRoom(): boolean;
begin
  for list: list_idx_t do
    if closed_lists[list].count = 0 then
      return true;
    end;
  end;
  return false;
end;

procedure ClearSlot(var slot: slot_t);
begin
  undefine slot;
  slot.active := false;
end;

-- A slot holds its list from allocation until its last answer is in
function WalkOn(list: list_idx_t): boolean;
begin
  for s: slot_idx_t do
    if slots[s].active & slots[s].list = list then
      return true;
    end;
  end;
  return false;
end;

function SlotInFlight(s: slot_idx_t): boolean;
begin
  return (walk_issued.valid & walk_issued.slot = s) |
         (walk_answer.valid & walk_answer.slot = s);
end;

function SlotsIdle(): boolean;
begin
  for s: slot_idx_t do
    if slots[s].active then
      return false;
    end;
  end;
  return true;
end;

function Idle(): boolean;
begin
  return !word_valid & !write_link & !write_data & !walk_request.valid &
         !walk_issued.valid & !walk_answer.valid & !splice_valid & SlotsIdle() &
         !head_pending &
         (prefetch_count = PREFETCH | (never_used = CELLS & free_count = 0));
end;

-- Every cell is fresh, prefetched, free, in a list or in the pending splice,
-- and in exactly one of these
function OwnersExact(): boolean;
var
  owned: array [cell_t] of boolean;
  cell: cell_t;
begin
  for c: cell_t do
    owned[c] := c >= never_used;
  end;
  for i: prefetch_idx_t do
    if i < prefetch_count then
      cell := prefetch[i];
      if owned[cell] then return false; end;
      owned[cell] := true;
    end;
  end;
  for i: pos_t do
    if i < free_count then
      cell := free_cells[i];
      if owned[cell] then return false; end;
      owned[cell] := true;
    end;
  end;
  for link: link_t do
    for i: pos_t do
      if i < open_lists[link].count then
        cell := open_lists[link].cells[i];
        if owned[cell] then return false; end;
        owned[cell] := true;
      end;
    end;
  end;
  for list: list_idx_t do
    for i: pos_t do
      if i < closed_lists[list].count then
        cell := closed_lists[list].cells[i];
        if owned[cell] then return false; end;
        owned[cell] := true;
      end;
    end;
  end;
  for i: pos_t do
    if i < splice.count then
      cell := splice.cells[i];
      if owned[cell] then return false; end;
      owned[cell] := true;
    end;
  end;
  for c: cell_t do
    if !owned[c] then return false; end;
  end;
  return true;
end;

-- One clock cycle. The requests of this cycle are already in word_*,
-- walk_request and splice_offer.
procedure Cycle();
var
  store: boolean;
  wait_cell: boolean;
  close: boolean;
  free_valid: boolean;
  free_pending: boolean;
  new_cell: cell_t;
  walk_ready: boolean;
  walk_accept: boolean;
  walk_cell: cell_t;
  expected: cell_t;
  front_write: boolean;
  fresh_left: boolean;
  room: boolean;
  head: cell_t;
  write_blocked: boolean;
  splice_write: boolean;
  splice_done: boolean;
  write_valid: boolean;
  write_address: cell_t;
  write_value: cell_t;
  read_pop: boolean;
  row_clash: boolean;
  pop_fresh: boolean;
  pop_list: boolean;
  pop_read: boolean;
  read_enable: boolean;
  read_address: cell_t;
  read_value: cell_t;
  target: list_idx_t;
  found: boolean;
  answer_newer: boolean;
begin
  -- Walk answer
  if walk_answer.valid then
    assert closed_lists[walk_answer.list].count > 0 "walk answer for a list no longer held";
    alias list: closed_lists[walk_answer.list] do
      if walk_answer.pos = list.count - 1 then
        expected := list.cells[walk_answer.pos];
      else
        expected := list.cells[walk_answer.pos + 1];
      end;
    end;
    assert walk_answer.next = expected "walk read returned the wrong next cell";
  end;

  -- Decide stage
  free_valid := prefetch_count > 0;
  free_pending := never_used < CELLS | free_count > 0 | splice_valid;
  store := word_valid & word_kind = HIT & free_valid;
  wait_cell := word_valid & word_kind = HIT & !free_valid & free_pending;
  close := word_valid & word_kind = MARKER;
  if store then
    new_cell := prefetch[0];
  end;

  -- Walk issue
  walk_ready := !write_data & !write_link & !pop_urgent;
  walk_accept := walk_request.valid & walk_ready;
  if walk_accept then
    walk_cell := walk_request.cell;
    slots[walk_request.slot].pos := walk_request.pos + 1;
  end;
  answer_newer := walk_answer.valid &
      ((walk_issued.valid & walk_issued.slot = walk_answer.slot) |
       (walk_accept & walk_request.slot = walk_answer.slot));

  -- Free-list head and splice
  front_write := write_link;
  fresh_left := never_used < CELLS;
  room := prefetch_count < PREFETCH;
  if free_count > 0 then
    if head_pending then
      head := read_data;
    else
      head := free_head;
    end;
    assert head = free_cells[0] "free-list head is not the oldest free cell";
    write_blocked := front_write |
        (walk_accept & Row(walk_cell) = Row(free_tail) & walk_cell != free_tail);
  else
    write_blocked := front_write;
  end;
  splice_write := splice_valid & free_count != 0 & !write_blocked;
  splice_done := splice_valid & (free_count = 0 | !write_blocked);

  write_valid := front_write | splice_write;
  if front_write then
    write_address := write_cell;
    write_value := write_next;
  elsif splice_write then
    write_address := free_tail;
    write_value := splice.head;
  end;

  -- Prefetch pops. The last free cell leaves without a read unless a
  -- splice writes its link in this cycle, when the read takes the bypass.
  read_pop := free_count > 1 | (free_count = 1 & splice_write);
  pop_fresh := room & fresh_left;
  pop_list := false;
  row_clash := false;
  if room & !fresh_left then
    if read_pop then
      row_clash := write_valid & Row(write_address) = Row(head) & write_address != head;
      pop_list := !walk_accept & !row_clash;
    else
      pop_list := free_count = 1;
    end;
  end;
  pop_read := pop_list & read_pop;

  -- Link RAM ports
  assert !(front_write & splice_write) "two writes of the link RAM in one cycle";
  assert !(walk_accept & pop_read) "two reads of the link RAM in one cycle";
  read_enable := walk_accept | pop_read;
  if read_enable then
    if walk_accept then
      read_address := walk_cell;
    else
      read_address := head;
    end;
    if write_valid & write_address = read_address then
      read_value := write_value;
    else
      assert !(write_valid & Row(write_address) = Row(read_address))
          "read of a row while another pointer of it is written";
      assert !isundefined(link_ram[read_address])
          "read of a link word that is unwritten or no longer live";
      read_value := link_ram[read_address];
    end;
  end;
  if write_valid then
    link_ram[write_address] := write_value;
  end;

  if splice_done & free_count = 0 then
    cover "splice into an empty free list" true;
  end;
  if pop_read & free_count = 1 then
    cover "pop of the last free cell during a splice" true;
  end;
  if read_enable & write_valid & read_address = write_address then
    cover "read bypassed from a write of the same cell" true;
  end;
  if splice_valid & write_blocked & !front_write then
    cover "splice waits for a walk read of its row" true;
  end;
  if room & !fresh_left & read_pop & !walk_accept & row_clash then
    cover "pop waits for a write of its row" true;
  end;
  if walk_accept & splice_write then
    cover "walk read and splice write in one cycle" true;
  end;
  if wait_cell then
    cover "hit waits for a free cell" true;
  end;
  if walk_request.valid & !write_data & !write_link & pop_urgent then
    cover "walk waits for an urgent pop" true;
  end;

  -- Walk pipeline. A refused offer is dropped, and the slot offers again
  -- in a later cycle. The answer's next cell is the slot's own copy from
  -- the next cycle on. The copy is used only once the slot's newest read
  -- has been answered, so we leave it undefined until then.
  if walk_accept then
    undefine slots[walk_request.slot].cell;
  end;
  if walk_answer.valid & !answer_newer then
    alias slot: slots[walk_answer.slot] do
      if slot.pos < closed_lists[slot.list].count then
        slot.cell := walk_answer.next;
      end;
    end;
  end;
  if walk_issued.valid then
    walk_answer := walk_issued;
    walk_answer.next := read_data;
  else
    ClearWalk(walk_answer);
  end;
  if walk_accept then
    walk_issued := walk_request;
  else
    ClearWalk(walk_issued);
  end;
  ClearWalk(walk_request);
  for s: slot_idx_t do
    if slots[s].active then
      if slots[s].pos = closed_lists[slots[s].list].count & !SlotInFlight(s) then
        ClearSlot(slots[s]);
      end;
    end;
  end;

  -- Write stage and open-list table
  if store then
    alias list: open_lists[word_link] do
      write_data := true;
      write_link := list.count != 0;
      if list.count != 0 then
        write_cell := list.tail;
        write_next := new_cell;
      else
        undefine write_cell;
        undefine write_next;
        list.head := new_cell;
      end;
      list.tail := new_cell;
      list.cells[list.count] := new_cell;
      list.count := list.count + 1;
    end;
    for i: prefetch_idx_t do
      if i + 1 < prefetch_count then
        prefetch[i] := prefetch[i + 1];
      end;
    end;
    undefine prefetch[prefetch_count - 1];
    prefetch_count := prefetch_count - 1;
  elsif close then
    found := false;
    for list: list_idx_t do
      if closed_lists[list].count = 0 & !found then
        target := list;
        found := true;
      end;
    end;
    assert found "marker with no directory entry free";
    alias list: open_lists[word_link] do
      write_data := false;
      write_link := true;
      write_cell := list.tail;
      write_next := list.tail;
      closed_lists[target] := list;
      ClearList(list);
    end;
  else
    write_data := false;
    write_link := false;
    undefine write_cell;
    undefine write_next;
  end;
  if wait_cell then
    assert cell_wait < WAIT_LIMIT "hit waits too long for a free cell";
    cell_wait := cell_wait + 1;
  else
    word_valid := false;
    undefine word_kind;
    undefine word_link;
    cell_wait := 0;
  end;

  -- Prefetch fill. The link words of a popped cell and of the new free tail
  -- are dead, so we undefine them and any later read of them fails the run.
  if pop_fresh then
    prefetch[prefetch_count] := never_used;
    prefetch_count := prefetch_count + 1;
    never_used := never_used + 1;
  elsif pop_list then
    prefetch[prefetch_count] := head;
    prefetch_count := prefetch_count + 1;
    undefine link_ram[head];
    for i: pos_t do
      if i + 1 < free_count then
        free_cells[i] := free_cells[i + 1];
      end;
    end;
    undefine free_cells[free_count - 1];
  end;

  -- Free list
  if splice_done & free_count = 0 then
    free_head := splice.head;
    head_pending := false;
  elsif pop_list then
    head_pending := pop_read;
    undefine free_head;
  elsif head_pending then
    free_head := read_data;
    head_pending := false;
  end;
  if splice_done then
    free_tail := splice.tail;
  end;
  if pop_list then
    free_count := free_count - 1;
  end;
  if splice_done then
    for i: pos_t do
      if i < splice.count then
        free_cells[free_count + i] := splice.cells[i];
      end;
    end;
    free_count := free_count + splice.count;
    undefine link_ram[splice.tail];
    splice_valid := false;
    ClearList(splice);
  end;
  if free_count = 0 then
    undefine free_head;
    undefine free_tail;
  end;

  if read_enable then
    read_data := read_value;
  else
    undefine read_data;
  end;

  -- Splice accepted at the edge
  if splice_offer then
    assert !splice_valid "splice accepted while one is pending";
    splice_valid := true;
    splice := closed_lists[splice_from];
    ClearList(closed_lists[splice_from]);
    splice_offer := false;
    undefine splice_from;
  end;

  pop_urgent := prefetch_count < URGENT_LEVEL & never_used = CELLS & free_count > 1;
end;

startstate
begin
  word_valid := false;
  undefine word_kind;
  undefine word_link;
  cell_wait := 0;
  for link: link_t do
    ClearList(open_lists[link]);
  end;
  write_data := false;
  write_link := false;
  undefine write_cell;
  undefine write_next;
  for list: list_idx_t do
    ClearList(closed_lists[list]);
  end;
  for s: slot_idx_t do
    ClearSlot(slots[s]);
  end;
  ClearWalk(walk_request);
  ClearWalk(walk_issued);
  ClearWalk(walk_answer);
  never_used := 0;
  undefine prefetch;
  prefetch_count := 0;
  undefine free_head;
  head_pending := false;
  undefine free_tail;
  free_count := 0;
  undefine free_cells;
  splice_valid := false;
  ClearList(splice);
  splice_offer := false;
  undefine splice_from;
  pop_urgent := false;
  undefine link_ram;
  undefine read_data;
  draining := false;
end;

-- Requests of one cycle
procedure OfferWord(kind: kind_t; link: link_t);
begin
  word_valid := true;
  word_kind := kind;
  word_link := link;
end;

-- The slot reads the newest pointer the bank has given it: the link RAM's
-- read data (rsp_link) in the cycle after an accepted read, the registered
-- answer (rsp_next) a cycle later, and its own copy after that.
procedure OfferWalk(s: slot_idx_t);
var
  cell: cell_t;
begin
  alias slot: slots[s] do
    if walk_issued.valid & walk_issued.slot = s then
      assert !isundefined(read_data) "chase from undefined link RAM read data";
      cell := read_data;
      cover "chase from the link RAM read data" true;
    elsif walk_answer.valid & walk_answer.slot = s then
      cell := walk_answer.next;
      cover "chase from the registered answer" true;
    else
      cell := slot.cell;
      if slot.pos > 0 then
        cover "chase from the slot's own copy" true;
      end;
    end;
    assert cell = closed_lists[slot.list].cells[slot.pos] "chased pointer is stale";
    walk_request.valid := true;
    walk_request.slot := s;
    walk_request.list := slot.list;
    walk_request.pos := slot.pos;
    walk_request.cell := cell;
  end;
end;

procedure OfferSplice(list: list_idx_t);
begin
  splice_offer := true;
  splice_from := list;
end;

function WordAllowed(kind: kind_t; link: link_t): boolean;
begin
  return !draining & !word_valid &
         (kind = HIT | (open_lists[link].count > 0 & DirectoryRoom()));
end;

function WalkAllowed(s: slot_idx_t): boolean;
begin
  return !draining & slots[s].active & slots[s].pos < closed_lists[slots[s].list].count;
end;

-- Pins keep the collector off a list until its walk reads are answered
function SpliceAllowed(list: list_idx_t): boolean;
begin
  return !draining & !splice_valid & closed_lists[list].count > 0 & !WalkOn(list);
end;

rule "quiet cycle"
  !draining
==>
begin
  Cycle();
end;

-- Once requests stop, every pending one must finish and the prefetch must
-- refill. A drain that never ends is a deadlock or a livelock.
procedure Drain();
begin
  draining := true;
  Cycle();
  if Idle() then
    draining := false;
  end;
end;

rule "drain"
  true
==>
begin
  Drain();
end;

-- Slots with reads left keep offering while the bank drains
ruleset s: slot_idx_t do
  rule "drain with a walk read"
    slots[s].active & slots[s].pos < closed_lists[slots[s].list].count
  ==>
  begin
    OfferWalk(s);
    Drain();
  end;
end;

-- A slot takes a list between two cycles and offers its first read in the
-- next one. Two slots never walk one list here: reads change nothing, so
-- this only saves states.
ruleset s: slot_idx_t; list: list_idx_t do
  rule "allocate slot"
    !draining & !slots[s].active & closed_lists[list].count > 0 & !WalkOn(list)
  ==>
  begin
    slots[s].active := true;
    slots[s].list := list;
    slots[s].pos := 0;
    slots[s].cell := closed_lists[list].head;
  end;
end;

ruleset kind: kind_t; link: link_t do
  rule "word"
    WordAllowed(kind, link)
  ==>
  begin
    OfferWord(kind, link);
    Cycle();
  end;
end;

ruleset s: slot_idx_t do
  rule "walk"
    WalkAllowed(s)
  ==>
  begin
    OfferWalk(s);
    Cycle();
  end;
end;

ruleset list: list_idx_t do
  rule "splice"
    SpliceAllowed(list)
  ==>
  begin
    OfferSplice(list);
    Cycle();
  end;
end;

ruleset kind: kind_t; link: link_t; s: slot_idx_t do
  rule "word and walk"
    WordAllowed(kind, link) & WalkAllowed(s)
  ==>
  begin
    OfferWord(kind, link);
    OfferWalk(s);
    Cycle();
  end;
end;

ruleset kind: kind_t; link: link_t; list: list_idx_t do
  rule "word and splice"
    WordAllowed(kind, link) & SpliceAllowed(list)
  ==>
  begin
    OfferWord(kind, link);
    OfferSplice(list);
    Cycle();
  end;
end;

ruleset s: slot_idx_t; list: list_idx_t do
  rule "walk and splice"
    WalkAllowed(s) & SpliceAllowed(list)
  ==>
  begin
    OfferWalk(s);
    OfferSplice(list);
    Cycle();
  end;
end;

ruleset kind: kind_t; link: link_t; s: slot_idx_t; list: list_idx_t do
  rule "word, walk and splice"
    WordAllowed(kind, link) & WalkAllowed(s) & SpliceAllowed(list)
  ==>
  begin
    OfferWord(kind, link);
    OfferWalk(s);
    OfferSplice(list);
    Cycle();
  end;
end;

-- Ownership
invariant "every cell has exactly one owner"
  OwnersExact();

-- Free list
invariant "free list empty while its head is read"
  free_count = 0 -> !head_pending;
invariant "free tail is the newest free cell"
  free_count > 0 -> free_tail = free_cells[free_count - 1];
invariant "free list linked in order"
  forall i: pos_t do
    i + 1 < free_count -> link_ram[free_cells[i]] = free_cells[i + 1]
  end;

-- Open-list table
invariant "table head and tail match the appended cells"
  forall link: link_t do
    open_lists[link].count > 0 ->
      (open_lists[link].head = open_lists[link].cells[0] &
       open_lists[link].tail = open_lists[link].cells[open_lists[link].count - 1])
  end;

-- Progress
liveness "a quiet bank drains" !draining;
