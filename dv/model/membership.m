-- SIZES
const
  NumChannels: 4;
  Faulty: 3;              -- arbitrary records, the same copy at every fault-free receiver
  Target: 0;              -- the channel that resets and is reintegrated
  RebuildFrames: 2;       -- frames of one rebuild pass
  ReportParts: 2;         -- frames of one report rotation

-- RULES UNDER TEST
-- Each one set to false brings back a failing case.
  AdoptThenApply: true;   -- a joining channel adopts the agreed state, then runs this edge's policy
  MajorityVote: true;     -- a command runs on a majority of enabled channels, else on all of them
  ClearAtRestart: true;   -- the restart edge clears the report copies in every channel
  HoldForRotation: true;  -- the cluster reset is held until a whole report rotation has arrived

type
  Chan: 0..NumChannels-1;
  Good: 0..NumChannels-2;
  Phase: enum {PhaseOff, PhaseJoin, PhaseRun};
  Mode: enum {ModeRandom, ModeErasure};
  Cmd: enum {CmdNone, CmdExcludeTarget, CmdExcludeFaulty, CmdRestart, CmdReintegrate};
  Cluster: enum {ClusterRunning, ClusterHeld, ClusterReset};
  Part: 0..ReportParts-1;
  Copy: 0..2;             -- 2 means nothing received since the last clear
  Mask: array[Chan] of boolean;

  Rebuild: record
    active: boolean;
    left: 0..RebuildFrames;
    bad: boolean;         -- an agreed report showed an uncorrectable word in this pass
  end;

  State: record
    phase: Phase;
    mask: Mask;
    mode: Mode;
    rebuild: Rebuild;
    cluster: Cluster;
    hold: 0..ReportParts;
    copies: array[Part] of Copy;  -- agreed report copies of the faulty source
  end;

  Health: record
    phase: Phase;
    mask: Mask;
    mode: Mode;
    rebuild: Rebuild;
    cmd: Cmd;
    accuse: Mask;
    uncorr: boolean;
    report: 0..1;
  end;

  Healths: array[Chan] of Health;

var
  ch: array[Good] of State;
  part: Part;
  pending: 0..RebuildFrames+2;  -- frames since an executable reintegrate was issued

-- HELPERS
function no_mask(): Mask;
var m: Mask;
begin
  for c: Chan do m[c] := false; end;
  return m;
end;

function idle_rebuild(): Rebuild;
var r: Rebuild;
begin
  r.active := false;
  r.left := 0;
  r.bad := false;
  return r;
end;

function same_state(a: Health; b: Health): boolean;
begin
  return a.phase = PhaseRun & b.phase = PhaseRun & a.mask = b.mask & a.mode = b.mode
         & a.rebuild = b.rebuild;
end;

procedure exclude(var s: State; y: Chan);
begin
  s.mask[y] := true;
  s.mode := ModeErasure;
  if y = Target & s.rebuild.active then s.rebuild := idle_rebuild(); end;
end;

-- POLICY AT A FRAME EDGE
-- Every command in every state has an explicit outcome, and anything else is an error.
procedure edge(var s: State; v: Healths);
var
  enabled: 0..NumChannels;
  votes: 0..NumChannels;
  winner: Cmd;
  accusers: 0..NumChannels;
  any_uncorr: boolean;
begin
  -- command vote over enabled channels
  enabled := 0;
  for c: Chan do if !s.mask[c] then enabled := enabled + 1; end; end;
  winner := CmdNone;
  for k: Cmd do
    if k != CmdNone then
      votes := 0;
      for c: Chan do if !s.mask[c] & v[c].cmd = k then votes := votes + 1; end; end;
      if enabled > 0 & ((MajorityVote & 2 * votes > enabled) | votes = enabled) then winner := k; end;
    end;
  end;

  if winner = CmdNone then
    -- nothing to execute
  elsif winner = CmdExcludeTarget then
    if !s.mask[Target] then exclude(s, Target); end;
  elsif winner = CmdExcludeFaulty then
    if !s.mask[Faulty] then exclude(s, Faulty); end;
  elsif winner = CmdRestart then
    s.cluster := ClusterReset;
    if HoldForRotation then s.hold := ReportParts; else s.hold := 0; end;
    if ClearAtRestart then
      for p: Part do s.copies[p] := 2; end;
    end;
  elsif winner = CmdReintegrate then
    if s.mask[Target] & !s.rebuild.active & v[Target].phase = PhaseRun then
      s.rebuild.active := true;
      s.rebuild.left := RebuildFrames;
      s.rebuild.bad := false;
    elsif s.rebuild.active | !s.mask[Target] | v[Target].phase != PhaseRun then
      -- ignored
    else
      error "reintegrate in an unexpected state";
    end;
  else
    error "unexpected command";
  end;

  -- exclusion by accusation
  for y: Chan do
    accusers := 0;
    for c: Chan do if c != y & v[c].accuse[y] then accusers := accusers + 1; end; end;
    if accusers >= 2 & !s.mask[y] then exclude(s, y); end;
  end;

  -- rebuild pass
  if s.rebuild.active then
    if v[Target].phase != PhaseRun then
      s.rebuild := idle_rebuild();
    else
      any_uncorr := false;
      for c: Chan do if v[c].uncorr then any_uncorr := true; end; end;
      if any_uncorr then s.rebuild.bad := true; end;
      s.rebuild.left := s.rebuild.left - 1;
      if s.rebuild.left = 0 then
        if !s.rebuild.bad then
          s.mask[Target] := false;
          if s.mask = no_mask() then s.mode := ModeRandom; end;
        end;
        s.rebuild := idle_rebuild();
      end;
    end;
  end;

  -- cluster reset release after a full report rotation
  if s.cluster = ClusterReset & s.hold = 0 & winner != CmdRestart then
    s.cluster := ClusterRunning;
    undefine s.hold;
  end;
end;

-- ONE FRAME
-- The software command is the same in every running cluster. The faulty record and the
-- accusations and reports of fault-free channels are free.
ruleset soft: Cmd; f_truth: boolean; f_cmd: Cmd; f_accuse: 0..2; f_uncorr: boolean;
        f_report: 0..1; good_accuse: 0..2; good_uncorr: boolean do
rule "frame"
  true
==>
var
  v: Healths;
  next: array[Good] of State;
  agreed: 0..NumChannels;
  start_pass: boolean;
begin
  -- RECORDS
  for c: Good do
    if ch[c].phase = PhaseOff then
      v[c].phase := PhaseOff;
      v[c].mask := no_mask();
      v[c].mode := ModeRandom;
      v[c].rebuild := idle_rebuild();
      v[c].cmd := CmdNone;
      v[c].accuse := no_mask();
      v[c].uncorr := false;
      v[c].report := 0;
    else
      v[c].phase := ch[c].phase;
      v[c].mask := ch[c].mask;
      v[c].mode := ch[c].mode;
      v[c].rebuild := ch[c].rebuild;
      if ch[c].cluster = ClusterRunning then v[c].cmd := soft; else v[c].cmd := CmdNone; end;
      v[c].accuse := no_mask();
      v[c].uncorr := false;
      v[c].report := 1;
    end;
  end;

  -- faulty source, one copy for every fault-free receiver
  if f_truth then
    v[Faulty].phase := ch[1].phase;
    v[Faulty].mask := ch[1].mask;
    v[Faulty].mode := ch[1].mode;
    v[Faulty].rebuild := ch[1].rebuild;
  else
    v[Faulty].phase := PhaseRun;
    v[Faulty].mask := no_mask();
    v[Faulty].mode := ModeRandom;
    v[Faulty].rebuild := idle_rebuild();
  end;
  v[Faulty].cmd := f_cmd;
  v[Faulty].accuse := no_mask();
  if f_accuse = 1 then v[Faulty].accuse[Target] := true; end;
  if f_accuse = 2 then v[Faulty].accuse[1] := true; end;
  v[Faulty].uncorr := f_uncorr;
  v[Faulty].report := f_report;

  -- Channels 1 and 2 may accuse the faulty one on their own error counts. Every running
  -- channel accuses a running channel whose mask differs from its own.
  for c: Good do
    if ch[c].phase = PhaseRun then
      if (good_accuse = 1 & c != Target) | (good_accuse = 2 & c = 1) then
        v[c].accuse[Faulty] := true;
      end;
      for y: Chan do
        if y != c & v[y].phase = PhaseRun & v[y].mask != ch[c].mask then
          v[c].accuse[y] := true;
        end;
      end;
    end;
  end;
  if ch[1].phase = PhaseRun & ch[1].rebuild.active then v[1].uncorr := good_uncorr; end;

  -- DELIVERY OF REPORT COPIES
  for c: Good do
    if ch[c].phase != PhaseOff then
      ch[c].copies[part] := v[Faulty].report;
      if ch[c].cluster = ClusterReset & ch[c].hold > 0 then ch[c].hold := ch[c].hold - 1; end;
    end;
  end;

  -- PROGRESS GHOST
  start_pass := soft = CmdReintegrate & ch[1].phase = PhaseRun & ch[1].cluster = ClusterRunning
                & ch[1].mask[Target] & !ch[1].rebuild.active & ch[Target].phase = PhaseRun;

  -- FRAME EDGE
  for c: Good do
    next[c] := ch[c];
    if ch[c].phase = PhaseRun then
      edge(next[c], v);
    elsif ch[c].phase = PhaseJoin then
      -- adopt the state that two other channels agree on
      for a: Chan do
        for b: Chan do
          if a != c & b != c & a < b & next[c].phase = PhaseJoin & same_state(v[a], v[b]) then
            next[c].mask := v[a].mask;
            next[c].mode := v[a].mode;
            next[c].rebuild := v[a].rebuild;
            next[c].phase := PhaseRun;
            if AdoptThenApply then edge(next[c], v); end;
          end;
        end;
      end;
    end;
  end;
  ch := next;
  part := (part + 1) % ReportParts;

  if start_pass then
    assert ch[1].rebuild.active "reintegrate of a running target did not start a pass";
    pending := 0;
  elsif !isundefined(pending) then
    if ch[1].rebuild.active then pending := pending + 1; else undefine pending; end;
  end;
end;
end;

-- TARGET RESET
rule "target core reset"
  ch[Target].phase != PhaseOff
==>
begin
  undefine ch[Target];
  ch[Target].phase := PhaseOff;
  undefine pending;
end;

rule "target leaves reset"
  ch[Target].phase = PhaseOff
==>
begin
  ch[Target].phase := PhaseJoin;
  ch[Target].mask := no_mask();
  ch[Target].mode := ModeRandom;
  ch[Target].rebuild := idle_rebuild();
  ch[Target].cluster := ClusterHeld;
  for p: Part do ch[Target].copies[p] := 2; end;
end;

startstate
begin
  for c: Good do
    ch[c].phase := PhaseRun;
    ch[c].mask := no_mask();
    ch[c].mode := ModeRandom;
    ch[c].rebuild := idle_rebuild();
    ch[c].cluster := ClusterRunning;
    for p: Part do ch[c].copies[p] := 0; end;
  end;
  part := 0;
end;

-- CHECKS
invariant "running fault-free channels agree on mask, mode and rebuild state"
  forall a: Good do forall b: Good do
    (ch[a].phase = PhaseRun & ch[b].phase = PhaseRun)
    -> (ch[a].mask = ch[b].mask & ch[a].mode = ch[b].mode & ch[a].rebuild = ch[b].rebuild)
  end end;

invariant "running clusters see the same status"
  forall a: Good do forall b: Good do
    (ch[a].phase != PhaseOff & ch[b].phase != PhaseOff & ch[a].cluster = ClusterRunning
     & ch[b].cluster = ClusterRunning) -> ch[a].copies = ch[b].copies
  end end;

invariant "running clusters leave reset together"
  forall a: Good do forall b: Good do
    (ch[a].phase = PhaseRun & ch[b].phase = PhaseRun & ch[a].cluster != ClusterHeld
     & ch[b].cluster != ClusterHeld) -> ch[a].cluster = ch[b].cluster
  end end;

invariant "no running cluster shows an empty report copy"
  forall a: Good do
    (ch[a].phase != PhaseOff & ch[a].cluster = ClusterRunning)
    -> forall p: Part do ch[a].copies[p] != 2 end
  end;

invariant "a fault-free channel is excluded only by command or while its share is stale"
  forall a: Good do forall y: 1..2 do
    ch[a].phase = PhaseRun -> !ch[a].mask[y]
  end end;

invariant "a reintegrate with a running target ends within the pass"
  isundefined(pending) | pending <= RebuildFrames + 1;
