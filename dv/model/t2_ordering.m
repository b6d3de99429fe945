-- SIZES
const
  NumGroups: 2;
  NumWords: 2;
  NumWrites: 2;           -- one full and one partial write per group
  LookupAge: 1;           -- acceptance to the pending-write buffer lookup
  LaunchAge: 3;           -- acceptance to flit launch, T2FetchSlots in the design
  MergeAge: 4;            -- acceptance to the merged word of an RMW or a write-back
  LeaveTime: 3;           -- push to leaving the pending-write buffer
  BufferDepth: 3;         -- one place is kept for the write-back
  StoreDepth: 5;          -- entries whose DRAM write is still open, left ones included
  CrossWords: false;      -- writes to both words, else every write to word 0
  NumReads: 1;            -- processor reads per run
  NumWritebacks: 1;       -- scrub or rebuild write-backs per run
  CheckRestart: false;    -- a restart run is made on its own

-- RULES UNDER TEST
-- Each one set to false brings back a failing case.
  LookupBeforeIssue: true;  -- a DRAM read is sent no earlier than its lookup, else at acceptance
  SnoopUntilLaunch: true;   -- a read takes every push to its word from its lookup to its launch
  LeaveAfterB: true;        -- a DRAM write is answered before its entry leaves, else a slot later
  OneWriteId: true;         -- DRAM writes go out on one ID, so they complete in push order
  DropUntilPush: true;      -- the write-back drop window runs to its own push, else to its launch
  PushWaitsForRmw: true;    -- a push waits for another group's RMW in flight on its word
  RmwWaitsForPush: true;    -- an RMW read start waits for another group's ready push to its word
  RmwWaitsForRmw: true;     -- an RMW read start waits for another group's RMW in flight on its word
  CheckBeforePort: true;    -- a full word that waits for an RMW waits before its group's push port
  KeepBuffer: true;         -- a restart keeps the buffer, else its entries leave lookups at once
  RestartTag: true;         -- a DRAM read's tag tells a flushed read, whose data is then dropped

  -- readers 0 to NumGroups-1 are the groups' RMW reads
  ReadReader: NumGroups;
  WritebackReader: NumGroups + 1;
  NumReaders: NumGroups + 2;
  NumOrphans: NumGroups + 1;
  AllData: (1 << NumGroups) - 1;

type
  Group: 0..NumGroups-1;
  Word: 0..NumWords-1;
  WriteIndex: 0..NumWrites-1;
  PortIndex: 0..NumWrites;                -- NumWrites when the port is free
  ByteVal: 0..NumGroups*NumWrites;        -- writer of the byte, 0 before any write
  WordVal: array[0..1] of ByteVal;
  DataMask: 0..(1 << NumGroups) - 1;      -- bit g set when group g has data
  Reader: 0..NumReaders-1;
  Age: 0..MergeAge;
  StoreIndex: 0..StoreDepth-1;
  OrphanIndex: 0..NumOrphans-1;

  Script: record
    full_index: WriteIndex;               -- the other write is partial
    word: array[WriteIndex] of Word;
  end;

  Front: record
    next: PortIndex;                      -- next write the front end hands on
    port: PortIndex;                      -- write presented to the pending-write buffer
    rmw_active: boolean;
    rmw_value: WordVal;                   -- read share of the RMW, from its launch
  end;

  Fetch: record
    active: boolean;
    word: Word;
    age: Age;
    issued: boolean;                      -- DRAM read sent
    served: boolean;                      -- DRAM data landed
    dram: WordVal;
    hit: boolean;                         -- a share from the lookup or a snooped push
    share: WordVal;                       -- also the launched value of a write-back
    dirty: boolean;                       -- write-back only
  end;

  Entry: record
    word: Word;
    value: WordVal;
    age: 0..LeaveTime;                    -- LeaveTime once the entry has left
    written: boolean;                     -- DRAM write answered
    flushed: boolean;                     -- dropped from lookups by a restart
  end;

  Orphan: record
    tag: Reader;
    word: Word;
  end;

var
  script: array[Group] of Script;
  front: array[Group] of Front;
  fetch: array[Reader] of Fetch;
  store: array[StoreIndex] of Entry;      -- in push order
  store_count: 0..StoreDepth;
  dram: array[Word] of WordVal;
  orphan: array[OrphanIndex] of Orphan;   -- DRAM reads of flushed readers
  orphan_count: 0..NumOrphans;
  memory: array[Word] of WordVal;         -- newest value pushed, the reference
  last_slot_grant: Group;
  last_push: Group;
  reads_issued: 0..NumReads;
  writebacks_issued: 0..NumWritebacks;
  restarted: boolean;

-- DATA HELPERS
function write_id(g: Group; i: WriteIndex): ByteVal;
begin
  return g * NumWrites + i + 1;
end;

function is_full(g: Group; i: WriteIndex): boolean;
begin
  return script[g].full_index = i;
end;

-- Group 0 writes the low byte lane in its partial write, group 1 the high one.
function merged(old: WordVal; g: Group; i: WriteIndex): WordVal;
var result: WordVal;
begin
  result := old;
  if is_full(g, i) then
    result[0] := write_id(g, i);
    result[1] := write_id(g, i);
  else
    result[g % 2] := write_id(g, i);
  end;
  return result;
end;

function partial_index(g: Group): WriteIndex;
begin
  return NumWrites - 1 - script[g].full_index;
end;

function rmw_word(g: Group): Word;
begin
  return script[g].word[partial_index(g)];
end;

function has_data(mask: DataMask; g: Group): boolean;
var rest: DataMask;
begin
  rest := mask;
  for h: Group do
    if h < g then rest := rest / 2; end;
  end;
  return rest % 2 = 1;
end;

function write_done(g: Group; i: WriteIndex): boolean;
begin
  return i < front[g].next & front[g].port != i
         & !(i = partial_index(g) & front[g].rmw_active);
end;

-- PENDING-WRITE BUFFER
function level(): 0..StoreDepth;
var count: 0..StoreDepth;
begin
  count := 0;
  for i: StoreIndex do
    if i < store_count then
      if store[i].age < LeaveTime & !store[i].flushed then count := count + 1; end;
    end;
  end;
  return count;
end;

procedure remove_entry(i: StoreIndex);
begin
  for j: StoreIndex do
    if j >= i & j + 1 < store_count then store[j] := store[j + 1]; end;
  end;
  store_count := store_count - 1;
  undefine store[store_count];
end;

-- A write is answered before the slot in which its entry leaves. Without LeaveAfterB the
-- controller may answer it one slot later.
function write_overdue(i: StoreIndex): boolean;
begin
  if store[i].written then return false; end;
  if LeaveAfterB then return store[i].age + 1 >= LeaveTime; end;
  return store[i].age >= LeaveTime;
end;

-- HAZARD TABLE
-- An RMW is granted its read at age 0 and is in flight from the next slot until its merged
-- word is pushed. One granted in this slot is not yet in the table.
function in_flight(g: Group; w: Word): boolean;
begin
  return front[g].rmw_active & rmw_word(g) = w & fetch[g].age > 0;
end;

function other_in_flight(g: Group; w: Word): boolean;
begin
  for h: Group do
    if h != g & in_flight(h, w) then return true; end;
  end;
  return false;
end;

function port_word(g: Group): Word;
begin
  return script[g].word[front[g].port];
end;

function other_port_on(g: Group; w: Word): boolean;
begin
  for h: Group do
    if h != g & front[h].port < NumWrites then
      if port_word(h) = w then return true; end;
    end;
  end;
  return false;
end;

function rmw_ready_to_start(g: Group): boolean;
var w: Word;
begin
  if front[g].next >= NumWrites | is_full(g, front[g].next) | front[g].rmw_active then
    return false;
  end;
  w := script[g].word[front[g].next];
  if front[g].port < NumWrites then
    if port_word(g) = w then return false; end;
  end;
  if RmwWaitsForPush & other_port_on(g, w) then return false; end;
  if RmwWaitsForRmw & other_in_flight(g, w) then return false; end;
  return true;
end;

function deadline_due(): boolean;
begin
  for r: Reader do
    if fetch[r].active then
      if fetch[r].age + 1 = LaunchAge & !fetch[r].served then return true; end;
    end;
  end;
  for i: StoreIndex do
    if i < store_count then
      if write_overdue(i) then return true; end;
    end;
  end;
  return false;
end;

function writes_done(): boolean;
begin
  for g: Group do
    if front[g].next < NumWrites | front[g].port < NumWrites | front[g].rmw_active then
      return false;
    end;
  end;
  return true;
end;

procedure clear_fetch(r: Reader);
begin
  undefine fetch[r];
  fetch[r].active := false;
end;

procedure start_fetch(r: Reader; w: Word);
begin
  fetch[r].active := true;
  fetch[r].word := w;
  fetch[r].age := 0;
  fetch[r].served := false;
  fetch[r].hit := false;
  fetch[r].issued := !LookupBeforeIssue;
end;

procedure clear_rmw(g: Group);
begin
  front[g].rmw_active := false;
  undefine front[g].rmw_value;
  clear_fetch(g);
end;

procedure clear_front(g: Group);
begin
  front[g].next := 0;
  front[g].port := NumWrites;
  clear_rmw(g);
end;

-- Every push enters the buffer, and its DRAM write goes out at once. Readers between
-- their lookup and their launch take it.
procedure push_entry(w: Word; value: WordVal);
begin
  assert store_count < StoreDepth "pending-write buffer overflow";
  store[store_count].word := w;
  store[store_count].value := value;
  store[store_count].age := 0;
  store[store_count].written := false;
  store[store_count].flushed := false;
  store_count := store_count + 1;

  for r: Reader do
    if fetch[r].active & fetch[r].word = w
       & fetch[r].age >= LookupAge & fetch[r].age < LaunchAge & SnoopUntilLaunch then
      fetch[r].hit := true;
      fetch[r].share := value;
      undefine fetch[r].dram;
    end;
  end;
end;

procedure queue_push(g: Group);
var
  i: WriteIndex;
  w: Word;
  value: WordVal;
begin
  i := front[g].port;
  w := script[g].word[i];
  if is_full(g, i) then
    value := merged(memory[w], g, i);
  else
    value := merged(front[g].rmw_value, g, i);
    assert value = merged(memory[w], g, i) "merged RMW result lands on a later write";
  end;

  for j: WriteIndex do
    if j < i & script[g].word[j] = w then
      assert write_done(g, j) "writes of one group to a word enter the buffer out of AW order";
    end;
  end;

  push_entry(w, value);
  memory[w] := value;
  front[g].port := NumWrites;
  if !is_full(g, i) then clear_rmw(g); end;
  last_push := g;

  -- The lookup does not see a push of its own slot, so that slot counts.
  if fetch[WritebackReader].active then
    if fetch[WritebackReader].word = w & fetch[WritebackReader].age >= LookupAge
       & (DropUntilPush | fetch[WritebackReader].age < LaunchAge) then
      fetch[WritebackReader].dirty := true;
    end;
  end;
end;

-- Newest share of the launch. Every channel must take the newest value pushed before it.
function launch_share(r: Reader): WordVal;
var share: WordVal;
begin
  if fetch[r].hit then share := fetch[r].share; else share := fetch[r].dram; end;
  assert share = memory[fetch[r].word] "read share depends on DRAM service order";
  return share;
end;

-- ONE SLOT
-- start is a processor read of word start, a write-back read of word start - NumWords, or
-- an RMW read when it is 2 * NumWords. Bit g of data_valid is set when group g's front end
-- has the data of its next write. refuse stands for a buffer filled by other words.
ruleset data_valid: DataMask; start: 0..2*NumWords; refuse: boolean do
rule "slot"
  !deadline_due()
==>
var
  handed: array[Group] of boolean;  -- the front end hands on one word a slot
  granted: boolean;
  grant: Group;
  pushed: boolean;
  g: Group;
  w: Word;
  i: 0..StoreDepth;
  value: WordVal;
  moved: boolean;                   -- a write, an RMW or the buffer moved on
begin
  moved := false;

  -- AGES
  for r: Reader do
    if fetch[r].active & fetch[r].age < MergeAge then
      fetch[r].age := fetch[r].age + 1;
      if r < NumGroups then moved := true; end;
    end;
  end;
  for j: StoreIndex do
    if j < store_count then
      if store[j].age < LeaveTime then
        store[j].age := store[j].age + 1;
        moved := true;
      end;
    end;
  end;

  -- LEAVE
  i := 0;
  while i < store_count do
    if store[i].age = LeaveTime & store[i].written then
      remove_entry(i);
      moved := true;
    else
      i := i + 1;
    end;
  end;

  -- LAUNCH
  for r: Reader do
    if fetch[r].active & fetch[r].age = LaunchAge then
      value := launch_share(r);
      if r < NumGroups then
        front[r].rmw_value := value;
      end;
      if r = WritebackReader then
        fetch[r].share := value;
        undefine fetch[r].dram;
        undefine fetch[r].served;
        undefine fetch[r].issued;
        undefine fetch[r].hit;
      elsif r = ReadReader then
        clear_fetch(r);
      else
        undefine fetch[r].dram;
        undefine fetch[r].served;
        undefine fetch[r].issued;
        undefine fetch[r].hit;
        undefine fetch[r].share;
      end;
    end;
  end;

  -- LOOKUP
  -- Entries pushed in this slot are not seen. The DRAM read goes out after the lookup.
  for r: Reader do
    if fetch[r].active & fetch[r].age = LookupAge then
      for j: StoreIndex do
        if j < store_count then
          if store[j].word = fetch[r].word & store[j].age < LeaveTime & !store[j].flushed then
            fetch[r].hit := true;
            fetch[r].share := store[j].value;
            undefine fetch[r].dram;
          end;
        end;
      end;
      fetch[r].issued := true;
    end;
  end;

  -- MERGES TAKE THE PORT FIRST
  for h: Group do
    if front[h].rmw_active & fetch[h].age = MergeAge & front[h].port = NumWrites then
      front[h].port := partial_index(h);
      moved := true;
    end;
  end;

  -- FULL WORDS
  for h: Group do
    handed[h] := false;
    if has_data(data_valid, h) & front[h].next < NumWrites & front[h].port = NumWrites then
      if is_full(h, front[h].next) then
        w := script[h].word[front[h].next];
        if !(front[h].rmw_active & rmw_word(h) = w)
           & !(PushWaitsForRmw & CheckBeforePort & other_in_flight(h, w)) then
          front[h].port := front[h].next;
          front[h].next := front[h].next + 1;
          handed[h] := true;
          moved := true;
        end;
      end;
    end;
  end;

  -- NEW READ
  if start = 2 * NumWords then
    granted := false;
    for step: 1..NumGroups do
      g := (last_slot_grant + step) % NumGroups;
      if !granted & has_data(data_valid, g) & !handed[g] & rmw_ready_to_start(g) then
        granted := true;
        grant := g;
      end;
    end;
    if granted then
      last_slot_grant := grant;
      front[grant].rmw_active := true;
      start_fetch(grant, rmw_word(grant));
      front[grant].next := front[grant].next + 1;
      moved := true;
    end;
  elsif start < NumWords then
    if !fetch[ReadReader].active & reads_issued < NumReads then
      reads_issued := reads_issued + 1;
      start_fetch(ReadReader, start);
    end;
  else
    if !fetch[WritebackReader].active & writebacks_issued < NumWritebacks then
      writebacks_issued := writebacks_issued + 1;
      start_fetch(WritebackReader, start - NumWords);
      fetch[WritebackReader].dirty := false;
    end;
  end;

  -- ONE PROCESSOR PUSH, ROUND ROBIN
  if !refuse & level() < BufferDepth - 1 then
    pushed := false;
    for step: 1..NumGroups do
      g := (last_push + step) % NumGroups;
      if !pushed & front[g].port < NumWrites then
        if !(PushWaitsForRmw & other_in_flight(g, port_word(g))) then
          queue_push(g);
          pushed := true;
          moved := true;
        end;
      end;
    end;
  end;

  -- WRITE-BACK
  -- A write-back never waits. It takes the place kept for it, or it is dropped.
  if fetch[WritebackReader].active then
    if fetch[WritebackReader].age = MergeAge then
      if !fetch[WritebackReader].dirty then
        w := fetch[WritebackReader].word;
        assert fetch[WritebackReader].share = memory[w] "write-back would overwrite newer data";
        assert level() < BufferDepth "pending-write buffer overflow";
        push_entry(w, fetch[WritebackReader].share);
      end;
      clear_fetch(WritebackReader);
    end;
  end;

  -- HANG
  -- The slot was offered every request and no refusal. Nothing in it depends on the DRAM or
  -- the write-back, so the same slot would find the same state again.
  if data_valid = AllData & start = 2 * NumWords & !refuse then
    assert moved | writes_done() "writes stop with every request offered";
  end;
end;
end;

-- DRAM
-- The controller serves reads and writes of one word in either order, between slots.
ruleset i: StoreIndex do
rule "DRAM write"
  i < store_count & !store[i].written
  & (!OneWriteId | forall j: StoreIndex do j >= i | store[j].written end)
==>
var w: Word;
begin
  w := store[i].word;
  for j: StoreIndex do
    if j > i & j < store_count then
      if store[j].word = w then
        assert !store[j].written "writes to one word reach DRAM out of push order";
      end;
    end;
  end;
  dram[w] := store[i].value;
  store[i].written := true;
end;
end;

ruleset r: Reader do
rule "DRAM read"
  fetch[r].active & fetch[r].age < LaunchAge & fetch[r].issued & !fetch[r].served
==>
begin
  fetch[r].served := true;
  if !fetch[r].hit then fetch[r].dram := dram[fetch[r].word]; end;
end;
end;

-- A read flushed by the restart still completes at the controller. Its data is dropped,
-- unless the tag leaves it to the reader now in its landing entry.
ruleset o: OrphanIndex do
rule "DRAM read of a flushed reader"
  o < orphan_count
==>
var r: Reader;
begin
  r := orphan[o].tag;
  if !RestartTag & fetch[r].active then
    if fetch[r].age < LaunchAge then
      if !fetch[r].served then
        fetch[r].served := true;
        if !fetch[r].hit then fetch[r].dram := dram[orphan[o].word]; end;
      end;
    end;
  end;

  for j: OrphanIndex do
    if j >= o & j + 1 < orphan_count then orphan[j] := orphan[j + 1]; end;
  end;
  orphan_count := orphan_count - 1;
  undefine orphan[orphan_count];
end;
end;

-- RESTART
-- Every group's front end is flushed at the same edge, and the clusters run their writes
-- again from the start. The buffer and the write-back are kept.
rule "restart"
  CheckRestart & !restarted
==>
begin
  for r: Reader do
    if r != WritebackReader & fetch[r].active then
      if fetch[r].age < LaunchAge then
        if fetch[r].issued & !fetch[r].served then
          orphan[orphan_count].tag := r;
          orphan[orphan_count].word := fetch[r].word;
          orphan_count := orphan_count + 1;
        end;
      end;
      clear_fetch(r);
    end;
  end;
  for g: Group do
    clear_front(g);
  end;
  if !KeepBuffer then
    for j: StoreIndex do
      if j < store_count then store[j].flushed := true; end;
    end;
  end;
  last_slot_grant := NumGroups - 1;
  last_push := NumGroups - 1;
  restarted := true;
end;

ruleset full0: WriteIndex; word00: Word; word01: Word;
        full1: WriteIndex; word10: Word; word11: Word do
startstate
begin
  script[0].full_index := full0;
  script[0].word[0] := word00;
  script[0].word[1] := word01;
  script[1].full_index := full1;
  script[1].word[0] := word10;
  script[1].word[1] := word11;
  if !CrossWords then
    for g: Group do
      for i: WriteIndex do
        script[g].word[i] := 0;
      end;
    end;
  end;
  for g: Group do
    clear_front(g);
  end;
  for r: Reader do
    clear_fetch(r);
  end;
  for w: Word do
    memory[w][0] := 0;
    memory[w][1] := 0;
    dram[w][0] := 0;
    dram[w][1] := 0;
  end;
  undefine store;
  store_count := 0;
  undefine orphan;
  orphan_count := 0;
  last_slot_grant := NumGroups - 1;
  last_push := NumGroups - 1;
  reads_issued := 0;
  writebacks_issued := 0;
  restarted := false;
end;
end;

-- CHECKS
invariant "DRAM holds the newest push of every word whose writes are answered"
  forall w: Word do
    (forall j: StoreIndex do j >= store_count | store[j].word != w | store[j].written end)
    -> dram[w] = memory[w]
  end;

