-- SIZES
const
  NumWords: 2;            -- word w sits in bank w
  NumBursts: 3;           -- write bursts per run, sequence numbers 1..NumBursts
  ExchangeLatency: 3;     -- read request to decoded word, 30 slots in the design
  QueueDepth: 3;          -- entries per bank
  QueuePorts: 3;          -- AXI, scrub and rebuild pushes per slot
  RmwSlots: 2;            -- RMWs in flight
  FrameSlots: 5;
  CheckProgress: false;   -- the liveness pass is run at a smaller size

-- RULES UNDER TEST
-- Each one set to false brings back a failing case.
  RmwAddressCheck: true;  -- every written word waits for an RMW in flight to the same word
  DropSameSlot: true;     -- a processor push in the write-back's read slot drops the write-back
  SuppressUncorr: true;   -- an uncorrectable scrub or rebuild read writes nothing back
  ConsecutiveWords: true; -- scrub and rebuild step through consecutive words, else any word

type
  Word: 0..NumWords-1;
  Seq: 1..NumBursts;
  ByteVal: 0..NumBursts;  -- sequence number of the last burst that wrote the byte
  WordVal: array[0..1] of ByteVal;
  Strobe: enum {StrobeFull, StrobeLow, StrobeHigh};
  SlotKind: enum {KindCommand, KindProc, KindScrub, KindRebuild};
  Slot: 0..FrameSlots-1;
  Countdown: 0..ExchangeLatency;
  QueueCount: 0..QueueDepth;
  BurstWords: 1..2;

  Shape: record
    words: BurstWords;
    first: Word;
    strobe: array[0..1] of Strobe;
  end;

  Front: record
    seq: Seq;
    index: 0..1;
  end;

  Rmw: record
    word: Word;
    strobe: Strobe;
    seq: Seq;
    countdown: Countdown;
    value: WordVal;
    bad: boolean;
  end;

  Writeback: record
    word: Word;
    countdown: Countdown;
    value: WordVal;
    bad: boolean;
    dirty: boolean;       -- a processor write to the word was pushed since the read
  end;

  Burst: record
    pending: 0..2;        -- words not yet queued or retired
    slverr: boolean;
  end;

var
  slot: Slot;
  frame_odd: boolean;
  rebuild_offset: Word;   -- rebuild pointer relative to the scrub pointer

  -- share array and write queue
  array_value: array[Word] of WordVal;
  queue: array[Word] of array[0..QueueDepth-1] of WordVal;
  queue_count: array[Word] of QueueCount;

  -- AXI front end
  accepted: 0..NumBursts;
  answered: 0..NumBursts;
  shape: array[Seq] of Shape;
  burst: array[Seq] of Burst;
  front: Front;
  front_valid: boolean;

  -- RMWs in issue order, head at 0
  rmw: array[0..RmwSlots-1] of Rmw;
  rmw_count: 0..RmwSlots;

  scrub: Writeback;
  scrub_valid: boolean;
  rebuild: Writeback;
  rebuild_valid: boolean;

  -- reference state
  ghost: array[Word] of WordVal;       -- AXI-order value of every write pushed so far
  last_seq: array[Word] of 0..NumBursts;
  answered_seq: array[Word] of 0..NumBursts;

-- SCHEDULE
function slot_kind(s: Slot): SlotKind;
begin
  switch s
    case 0: return KindCommand;
    case 2: return KindScrub;
    case 4: return KindRebuild;
    else return KindProc;
  end;
end;

-- DATA HELPERS
function merge(old: WordVal; strobe: Strobe; seq: Seq): WordVal;
var result: WordVal;
begin
  result := old;
  if strobe != StrobeHigh then result[0] := seq; end;
  if strobe != StrobeLow then result[1] := seq; end;
  return result;
end;

function zero_word(): WordVal;
var result: WordVal;
begin
  result[0] := 0;
  result[1] := 0;
  return result;
end;

-- Newest queued entry, else the array. Entries pushed in this slot are not yet in the queue.
function lookup(w: Word): WordVal;
begin
  if queue_count[w] > 0 then
    return queue[w][queue_count[w] - 1];
  end;
  return array_value[w];
end;

function front_word(): Word;
begin
  return (shape[front.seq].first + front.index) % NumWords;
end;

function front_strobe(): Strobe;
begin
  return shape[front.seq].strobe[front.index];
end;

function rmw_match(w: Word): boolean;
begin
  for i: 0..RmwSlots-1 do
    if i < rmw_count & rmw[i].word = w then return true; end;
  end;
  return false;
end;

-- AXI pushes only while every bank keeps room for one push per port.
function axi_space(): boolean;
begin
  for w: Word do
    if queue_count[w] > QueueDepth - QueuePorts then return false; end;
  end;
  return true;
end;

procedure advance_front();
begin
  if front.index + 1 < shape[front.seq].words then
    front.index := front.index + 1;
  else
    front_valid := false;
    undefine front;
  end;
end;

procedure push(w: Word; v: WordVal);
begin
  assert queue_count[w] < QueueDepth "write queue overflow";
  queue[w][queue_count[w]] := v;
  queue_count[w] := queue_count[w] + 1;
end;

-- Processor write pushed, full word or RMW merge.
procedure processor_push(w: Word; v: WordVal; strobe: Strobe; seq: Seq);
begin
  assert seq > last_seq[w] "writes to one word enter the queue out of AXI order";
  assert v = merge(ghost[w], strobe, seq) "merged word lost an earlier write";
  push(w, v);
  ghost[w] := v;
  last_seq[w] := seq;
  burst[seq].pending := burst[seq].pending - 1;

  -- A write-back read in this slot did not see the push.
  if scrub_valid & scrub.word = w & (DropSameSlot | scrub.countdown < ExchangeLatency) then
    scrub.dirty := true;
  end;
  if rebuild_valid & rebuild.word = w & (DropSameSlot | rebuild.countdown < ExchangeLatency) then
    rebuild.dirty := true;
  end;
end;

procedure pop_rmw();
begin
  for i: 0..RmwSlots-2 do
    if i + 1 < rmw_count then rmw[i] := rmw[i + 1]; end;
  end;
  rmw_count := rmw_count - 1;
  undefine rmw[rmw_count];
end;

procedure writeback_push(var entry: Writeback; var valid: boolean);
begin
  if valid & entry.countdown = 0 then
    if !entry.dirty & !(entry.bad & SuppressUncorr) then
      assert entry.value = ghost[entry.word] "write-back would overwrite newer data";
      push(entry.word, entry.value);
    end;
    valid := false;
    undefine entry;
  end;
end;

procedure writeback_issue(var entry: Writeback; var valid: boolean; w: Word; bad: boolean);
begin
  assert !valid "second write-back of one requester in flight";
  valid := true;
  entry.word := w;
  entry.countdown := ExchangeLatency;
  entry.bad := bad;
  entry.dirty := false;
  if bad then entry.value := zero_word(); else entry.value := lookup(w); end;
end;

-- Scrub and rebuild step through consecutive words, which sit in different banks.
function scrub_word(): Word;
begin
  if frame_odd then return 1; else return 0; end;
end;

function rebuild_word(): Word;
begin
  return (scrub_word() + rebuild_offset) % NumWords;
end;

-- ONE SLOT
-- A processor slot carries an AXI read of word proc_read, or an RMW read when proc_read is
-- NumWords. bad is the decode outcome of the exchange read issued in this slot.
ruleset proc_read: 0..NumWords; bad: boolean do
rule "slot"
  true
==>
var
  kind: SlotKind;
  read_bank: 0..NumWords;  -- NumWords when no bank is read
  want_rmw: boolean;
  port_used: boolean;
  front_moved: boolean;
  front_blocked: boolean;
  w: Word;
  v: WordVal;
  head: Rmw;
begin
  kind := slot_kind(slot);
  read_bank := NumWords;
  front_moved := false;

  -- The match uses the table as it stands at the start of the slot, so a waiting word goes
  -- no earlier than the slot after the RMW's push.
  front_blocked := front_valid & RmwAddressCheck & rmw_match(front_word());

  -- COUNTDOWNS
  for i: 0..RmwSlots-1 do
    if i < rmw_count & rmw[i].countdown > 0 then rmw[i].countdown := rmw[i].countdown - 1; end;
  end;
  if scrub_valid then scrub.countdown := scrub.countdown - 1; end;
  if rebuild_valid then rebuild.countdown := rebuild.countdown - 1; end;

  -- SHARE READ OF THIS SLOT
  if kind = KindProc then
    want_rmw := front_valid & front_strobe() != StrobeFull & rmw_count < RmwSlots & !front_blocked;
    if proc_read < NumWords then
      read_bank := proc_read;
      if !bad then
        assert lookup(proc_read) = ghost[proc_read] "read returned a value other than the latest pushed";
        assert answered_seq[proc_read] <= last_seq[proc_read] "read missed a write already answered";
      end;
    elsif want_rmw then
      w := front_word();
      read_bank := w;
      rmw[rmw_count].word := w;
      rmw[rmw_count].strobe := front_strobe();
      rmw[rmw_count].seq := front.seq;
      rmw[rmw_count].countdown := ExchangeLatency;
      rmw[rmw_count].bad := bad;
      if bad then rmw[rmw_count].value := zero_word(); else rmw[rmw_count].value := lookup(w); end;
      rmw_count := rmw_count + 1;
      advance_front();
      front_moved := true;
    end;
  elsif kind = KindScrub then
    if ConsecutiveWords then w := scrub_word(); else w := proc_read % NumWords; end;
    read_bank := w;
    writeback_issue(scrub, scrub_valid, w, bad);
  elsif kind = KindRebuild then
    if ConsecutiveWords then w := rebuild_word(); else w := proc_read % NumWords; end;
    read_bank := w;
    writeback_issue(rebuild, rebuild_valid, w, bad);
  end;

  -- DRAIN INTO BANKS NOT READ
  for b: Word do
    if b != read_bank & queue_count[b] > 0 then
      array_value[b] := queue[b][0];
      for i: 0..QueueDepth-2 do
        if i + 1 < queue_count[b] then queue[b][i] := queue[b][i + 1]; end;
      end;
      queue_count[b] := queue_count[b] - 1;
      undefine queue[b][queue_count[b]];
    end;
  end;

  -- AXI PORT, OLDEST RMW FIRST
  port_used := false;
  if rmw_count > 0 & rmw[0].countdown = 0 then
    head := rmw[0];
    if head.bad then
      assert head.seq > last_seq[head.word] "RMW retired out of AXI order";
      last_seq[head.word] := head.seq;
      burst[head.seq].slverr := true;
      burst[head.seq].pending := burst[head.seq].pending - 1;
      pop_rmw();
    elsif axi_space() then
      processor_push(head.word, merge(head.value, head.strobe, head.seq), head.strobe, head.seq);
      pop_rmw();
      port_used := true;
    else
      port_used := true;
    end;
  end;

  -- FULL WORD, ONE FRONT-END WORD PER SLOT
  if !port_used & !front_moved & !front_blocked & front_valid & front_strobe() = StrobeFull
     & axi_space() then
    w := front_word();
    v := merge(zero_word(), StrobeFull, front.seq);
    processor_push(w, v, StrobeFull, front.seq);
    advance_front();
  end;

  -- SCRUB AND REBUILD WRITE-BACKS
  writeback_push(scrub, scrub_valid);
  writeback_push(rebuild, rebuild_valid);

  -- B IN AW ORDER
  if answered < accepted then
    if burst[answered + 1].pending = 0 & !(front_valid & front.seq = answered + 1) then
      answered := answered + 1;
      for i: 0..1 do
        if i < shape[answered].words then
          w := (shape[answered].first + i) % NumWords;
          answered_seq[w] := answered;
        end;
      end;
      undefine shape[answered];
      undefine burst[answered];
    end;
  end;

  slot := (slot + 1) % FrameSlots;
  if slot = 0 then frame_odd := !frame_odd; end;
end;
end;

-- AXI REQUESTS
ruleset words: BurstWords; first: Word; strobe0: Strobe; strobe1: Strobe do
rule "write burst"
  !front_valid & accepted < NumBursts & (words = 2 | strobe1 = StrobeFull)
  & (words = 1 | first = 0)
==>
begin
  accepted := accepted + 1;
  shape[accepted].words := words;
  shape[accepted].first := first;
  shape[accepted].strobe[0] := strobe0;
  if words = 2 then shape[accepted].strobe[1] := strobe1; end;
  burst[accepted].pending := words;
  burst[accepted].slverr := false;
  front.seq := accepted;
  front.index := 0;
  front_valid := true;
end;
end;

ruleset offset: Word do
startstate
begin
  slot := 0;
  frame_odd := false;
  rebuild_offset := offset;
  for w: Word do
    array_value[w] := zero_word();
    ghost[w] := zero_word();
    queue_count[w] := 0;
    last_seq[w] := 0;
    answered_seq[w] := 0;
  end;
  accepted := 0;
  answered := 0;
  front_valid := false;
  rmw_count := 0;
  scrub_valid := false;
  rebuild_valid := false;
end;
end;

-- CHECKS
invariant "queued values are those of the reference"
  forall w: Word do
    (queue_count[w] > 0 -> queue[w][queue_count[w] - 1] = ghost[w])
    & (queue_count[w] = 0 -> array_value[w] = ghost[w])
  end;

liveness "every accepted write gets its B"
  !CheckProgress | answered = accepted;
