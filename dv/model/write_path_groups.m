-- SIZES
const
  NumGroups: 2;
  NumWords: 2;
  NumWrites: 2;           -- one full and one partial write per group
  RmwLatency: 3;          -- slot grant to merged word, about 31 slots in the design
  WritebackLatency: 3;    -- write-back read request to its push
  NumWritebacks: 1;       -- scrub or rebuild write-backs per run
  CheckRestart: false;    -- a restart run is made on its own

-- RULES UNDER TEST
-- Each one set to false brings back a failing case.
  InFlightFromQueue: true;  -- an RMW is in flight from its slot grant, else from its exchange slot
  PushWaitsForRmw: true;    -- a push waits for another group's RMW in flight on its word
  RmwWaitsForPush: true;    -- an RMW read start waits for another group's ready push to its word
  RmwWaitsForRmw: true;     -- an RMW read start waits for another group's RMW in flight on its word
  CheckBeforePort: true;    -- a full word that waits for an RMW waits before its group's queue port
  DropFromLookup: true;     -- a write-back is dropped for a push from its lookup on, else from its exchange slot

type
  Group: 0..NumGroups-1;
  Word: 0..NumWords-1;
  WriteIndex: 0..NumWrites-1;
  PortIndex: 0..NumWrites;                -- NumWrites when the port is free
  ByteVal: 0..NumGroups*NumWrites;        -- writer of the byte, 0 before any write
  WordVal: array[0..1] of ByteVal;
  DataMask: 0..(1 << NumGroups) - 1;      -- bit g set when group g has data
  RmwAge: 0..RmwLatency;
  WritebackAge: 0..WritebackLatency;

  Script: record
    full_index: WriteIndex;               -- the other write is partial
    word: array[WriteIndex] of Word;
  end;

  Front: record
    next: PortIndex;                      -- next write the front end hands on
    port: PortIndex;                      -- write presented to the share write queue
    rmw_active: boolean;
    rmw_age: RmwAge;
    rmw_value: WordVal;
    rmw_bad: boolean;
  end;

  Writeback: record
    word: Word;
    age: WritebackAge;
    value: WordVal;
    dirty: boolean;
  end;

var
  script: array[Group] of Script;
  front: array[Group] of Front;
  memory: array[Word] of WordVal;         -- newest value pushed, the reference order
  last_slot_grant: Group;
  last_push: Group;
  writeback: Writeback;
  writeback_active: boolean;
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

-- HAZARD TABLE
-- An RMW is granted its slot at age 0, looks up the write queue at age 1 and takes its
-- exchange slot at age 2. One granted in this slot is not yet in the table.
function in_flight(g: Group; w: Word): boolean;
begin
  return front[g].rmw_active & rmw_word(g) = w & front[g].rmw_age > 0
         & (InFlightFromQueue | front[g].rmw_age >= 2);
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

function all_done(): boolean;
begin
  for g: Group do
    if front[g].next < NumWrites | front[g].port < NumWrites | front[g].rmw_active then
      return false;
    end;
  end;
  return true;
end;

procedure clear_rmw(g: Group);
begin
  front[g].rmw_active := false;
  undefine front[g].rmw_age;
  undefine front[g].rmw_value;
  undefine front[g].rmw_bad;
end;

procedure clear_front(g: Group);
begin
  front[g].next := 0;
  front[g].port := NumWrites;
  clear_rmw(g);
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
      assert write_done(g, j) "writes of one group to a word enter the queue out of AW order";
    end;
  end;

  memory[w] := value;
  front[g].port := NumWrites;
  if !is_full(g, i) then clear_rmw(g); end;
  last_push := g;

  -- The lookup does not see a push of its own slot, so that slot counts.
  if writeback_active & writeback.word = w
     & writeback.age >= 1 & (DropFromLookup | writeback.age >= 2) then
    writeback.dirty := true;
  end;
end;

-- ONE SLOT
-- slot_use is a write-back read of that word, or NumWords for a processor slot. Bit g of
-- data_valid is set when group g's front end has the data of its next write in this slot.
ruleset data_valid: DataMask; slot_use: 0..NumWords; refuse: boolean; bad: boolean do
rule "slot"
  true
==>
var
  handed: array[Group] of boolean;  -- the front end hands on one word a slot
  retiring: array[Group] of boolean;
  granted: boolean;
  grant: Group;
  pushed: boolean;
  g: Group;
  w: Word;
begin
  -- AGES AND LOOKUPS
  for h: Group do
    if front[h].rmw_active & front[h].rmw_age < RmwLatency then
      front[h].rmw_age := front[h].rmw_age + 1;
      if front[h].rmw_age = 1 then
        front[h].rmw_bad := bad;
        if !bad then front[h].rmw_value := memory[rmw_word(h)]; end;
      end;
    end;
  end;
  if writeback_active then
    writeback.age := writeback.age + 1;
    if writeback.age = 1 then writeback.value := memory[writeback.word]; end;
  end;

  -- MERGES TAKE THE PORT FIRST
  -- The arbiter registers the waits on an RMW in flight and does not see an uncorrectable
  -- retire, so such an RMW holds its word through the pushes and starts of its last slot.
  for h: Group do
    retiring[h] := false;
    if front[h].rmw_active & front[h].rmw_age = RmwLatency then
      if front[h].rmw_bad then
        retiring[h] := true;
      elsif front[h].port = NumWrites then
        front[h].port := partial_index(h);
      end;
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
        end;
      end;
    end;
  end;

  -- PROCESSOR SLOT, ROUND ROBIN
  if slot_use = NumWords then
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
      front[grant].rmw_age := 0;
      front[grant].next := front[grant].next + 1;
    end;
  end;

  -- WRITE QUEUE, ONE PROCESSOR PUSH
  if !refuse then
    pushed := false;
    for step: 1..NumGroups do
      g := (last_push + step) % NumGroups;
      if !pushed & front[g].port < NumWrites then
        if !(PushWaitsForRmw & other_in_flight(g, port_word(g))) then
          queue_push(g);
          pushed := true;
        end;
      end;
    end;
  end;

  for h: Group do
    if retiring[h] then clear_rmw(h); end;
  end;

  -- WRITE-BACK
  if writeback_active & writeback.age = WritebackLatency then
    if !writeback.dirty then
      assert writeback.value = memory[writeback.word] "write-back would overwrite newer data";
    end;
    writeback_active := false;
    undefine writeback;
  end;
  if slot_use < NumWords & !writeback_active & writebacks_issued < NumWritebacks then
    writeback_active := true;
    writebacks_issued := writebacks_issued + 1;
    writeback.word := slot_use;
    writeback.age := 0;
    writeback.dirty := false;
  end;
end;
end;

-- RESTART
-- Every group is flushed at the same edge. A refused push is withdrawn, and the clusters
-- run their writes again from the start.
rule "restart"
  CheckRestart & !restarted
==>
begin
  for g: Group do
    clear_front(g);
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
  for g: Group do
    clear_front(g);
  end;
  for w: Word do
    memory[w][0] := 0;
    memory[w][1] := 0;
  end;
  last_slot_grant := NumGroups - 1;
  last_push := NumGroups - 1;
  writeback_active := false;
  writebacks_issued := 0;
  restarted := false;
end;
end;

-- CHECKS
liveness "every write is queued or retired"
  all_done();
