-- Message-level model of update publication against in-flight lookups.

const
  LATENCY  : 2;  -- lookup lifetime, reclamation delay and commit spacing, in ticks
  COMMANDS : 3;
  READERS  : 2;

  -- The Makefile rewrites FAULT to check that each rule of the protocol is needed:
  -- 1 commit spacing of one tick, 2 free not deferred, 3 commit without the write fence.
  FAULT : 0;

  -- Cleared by the Makefile to let the spacing fault run on to a mixed result.
  WINDOW : 1;

  OPEN    : COMMANDS + 1;  -- content still current
  GARBAGE : COMMANDS + 1;  -- free-list links over a freed block

type
  Version : 0..COMMANDS;
  Tag     : 0..COMMANDS + 1;
  Age     : 0..LATENCY;
  Slot    : 0..1;

  -- Versions for which a word holds its present value.
  Content : record
    first : Tag;
    last  : Tag;
  end;

  Anchor : record
    child  : Slot;
    result : Slot;
    first  : Version;
  end;

  BlockState : enum { Free, Building, Live, Queued };
  Kind       : enum { Rebuild, AnchorWrite, EntryWrite };
  Message    : enum { None, Request, Ack };

  Engine : record
    phase     : enum { Idle, Allocate, Write, Fence, Commit, Reclaim, Complete };
    kind      : Kind;
    newChild  : Slot;
    newResult : Slot;
    oldChild  : Slot;
    oldResult : Slot;
  end;

  QueueEntry : record
    valid  : boolean;
    isNode : boolean;
    slot   : Slot;
    age    : Age;
  end;

  Reader : record
    phase      : enum { Empty, Issued, AnchorRead, ChildRead, Done };
    age        : Age;
    issued     : Version;
    low        : Tag;
    high       : Tag;
    child      : Slot;
    result     : Slot;
    holdAnchor : boolean;
    holdChild  : boolean;
    holdResult : boolean;
  end;

var
  -- MEMORIES
  anchor      : Anchor;
  childBlock  : array [Slot] of Content;
  resultArray : array [Slot] of Content;

  -- ALLOCATOR
  childState  : array [Slot] of BlockState;
  resultState : array [Slot] of BlockState;
  queue       : array [0..1] of QueueEntry;

  -- UPDATE ENGINE
  engine      : Engine;
  childWrite  : Message;
  resultWrite : Message;
  commitWrite : Message;
  version     : Version;
  completed   : 0..COMMANDS;
  sinceCommit : Age;

  -- LOOKUPS
  reader      : array [0..READERS - 1] of Reader;
  issuedTick  : boolean;
  lastSeen    : Version;

-- HELPERS

function min(a : Tag; b : Tag) : Tag;
begin
  if a < b then return a; else return b; endif;
end;

function max(a : Tag; b : Tag) : Tag;
begin
  if a > b then return a; else return b; endif;
end;

-- A superseded or unlinked value stays valid up to the current version.
procedure closeAnchor();
begin
  for i : 0..READERS - 1 do
    if reader[i].phase != Empty & reader[i].holdAnchor then
      reader[i].high := min(reader[i].high, version);
      reader[i].holdAnchor := false;
    endif;
  endfor;
end;

procedure closeChild(s : Slot);
begin
  childBlock[s].last := version;
  for i : 0..READERS - 1 do
    if reader[i].phase != Empty & reader[i].holdChild & reader[i].child = s then
      reader[i].high := min(reader[i].high, version);
      reader[i].holdChild := false;
    endif;
  endfor;
end;

procedure closeResult(s : Slot);
begin
  resultArray[s].last := version;
  for i : 0..READERS - 1 do
    if reader[i].phase != Empty & reader[i].holdResult & reader[i].result = s then
      reader[i].high := min(reader[i].high, version);
      reader[i].holdResult := false;
    endif;
  endfor;
end;

function queued(isNode : boolean; s : Slot) : 0..2;
var n : 0..2;
begin
  n := 0;
  for q : 0..1 do
    if queue[q].valid & queue[q].isNode = isNode & queue[q].slot = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure enqueue(isNode : boolean; s : Slot);
var placed : boolean;
begin
  placed := false;
  for q : 0..1 do
    if !placed & !queue[q].valid then
      queue[q].valid := true;
      queue[q].isNode := isNode;
      queue[q].slot := s;
      queue[q].age := sinceCommit;
      placed := true;
    endif;
  endfor;
  assert placed "reclamation queue overflow";
end;

function queueEmpty() : boolean;
begin
  return !queue[0].valid & !queue[1].valid;
end;

function freeSlot(state : array [Slot] of BlockState) : boolean;
begin
  return state[0] = Free | state[1] = Free;
end;

function firstFree(state : array [Slot] of BlockState) : Slot;
begin
  if state[0] = Free then return 0; else return 1; endif;
end;

-- Between the commit and the queue the engine owns the unlinked blocks.
function holdsOld() : boolean;
begin
  return engine.phase != Idle & engine.kind = Rebuild &
    (engine.phase = Reclaim | (engine.phase = Commit & commitWrite = Ack));
end;

-- Lookups pass the stages in issue order, so an older reader is always ahead.
function behindOlder(i : 0..READERS - 1) : boolean;
begin
  return forall j : 0..READERS - 1 do
    j = i | reader[j].phase = Empty | reader[j].age < reader[i].age |
    reader[j].phase != reader[i].phase
  end;
end;

-- Successive lookups take the lowest version each can have seen.
procedure retire(var r : Reader);
var top : Tag;
var seen : Tag;
begin
  top := min(r.high, version);
  assert r.low <= top "lookup result mixes table versions";
  seen := max(r.low, lastSeen);
  assert seen <= top "lookup version went backward";
  assert WINDOW = 0 | version - r.issued <= 1 "lookup overlapped two commits";
  lastSeen := seen;
  undefine r;
  r.phase := Empty;
end;

procedure retireEngine();
begin
  undefine engine;
  engine.phase := Idle;
end;

startstate
begin
  anchor.child := 0;
  anchor.result := 0;
  anchor.first := 0;
  for s : Slot do
    childBlock[s].first := GARBAGE;
    childBlock[s].last := 0;
    resultArray[s].first := GARBAGE;
    resultArray[s].last := 0;
    childState[s] := Free;
    resultState[s] := Free;
  endfor;
  childBlock[0].first := 0;
  childBlock[0].last := OPEN;
  resultArray[0].first := 0;
  resultArray[0].last := OPEN;
  childState[0] := Live;
  resultState[0] := Live;

  for q : 0..1 do
    undefine queue[q];
    queue[q].valid := false;
  endfor;

  retireEngine();
  childWrite := None;
  resultWrite := None;
  commitWrite := None;
  version := 0;
  completed := 0;
  sinceCommit := LATENCY;

  for i : 0..READERS - 1 do
    undefine reader[i];
    reader[i].phase := Empty;
  endfor;
  issuedTick := false;
  lastSeen := 0;
end;

-- TIME

-- Every read of a lookup lies inside its latency, so time cannot pass a reader
-- whose reads are still open in its last tick. The result is checked against
-- the version at the start of the tick in which it leaves.
rule "tick"
  forall i : 0..READERS - 1 do
    reader[i].phase = Empty | reader[i].age < LATENCY - 1 | reader[i].phase = Done
  end
==>
begin
  for i : 0..READERS - 1 do
    if reader[i].phase = Done & reader[i].age = LATENCY - 1 then
      retire(reader[i]);
    elsif reader[i].phase != Empty then
      reader[i].age := reader[i].age + 1;
    endif;
  endfor;
  for q : 0..1 do
    if queue[q].valid & queue[q].age < LATENCY then
      queue[q].age := queue[q].age + 1;
    endif;
  endfor;
  if sinceCommit < LATENCY then
    sinceCommit := sinceCommit + 1;
  endif;
  issuedTick := false;
end;

-- LOOKUPS

ruleset i : 0..READERS - 1 do

  rule "issue lookup"
    reader[i].phase = Empty & !issuedTick
  ==>
  begin
    reader[i].phase := Issued;
    reader[i].age := 0;
    reader[i].issued := version;
    reader[i].low := version;
    reader[i].high := OPEN;
    reader[i].holdAnchor := false;
    reader[i].holdChild := false;
    reader[i].holdResult := false;
    issuedTick := true;
  end;

  rule "read anchor"
    reader[i].phase = Issued & behindOlder(i)
  ==>
  begin
    reader[i].child := anchor.child;
    reader[i].result := anchor.result;
    reader[i].low := max(reader[i].low, anchor.first);
    reader[i].holdAnchor := true;
    reader[i].phase := AnchorRead;
  end;

  rule "read child block"
    reader[i].phase = AnchorRead & behindOlder(i)
  ==>
  begin
    reader[i].low := max(reader[i].low, childBlock[reader[i].child].first);
    if childBlock[reader[i].child].last = OPEN then
      reader[i].holdChild := true;
    else
      reader[i].high := min(reader[i].high, childBlock[reader[i].child].last);
    endif;
    reader[i].phase := ChildRead;
  end;

  rule "read result"
    reader[i].phase = ChildRead & behindOlder(i)
  ==>
  begin
    reader[i].low := max(reader[i].low, resultArray[reader[i].result].first);
    if resultArray[reader[i].result].last = OPEN then
      reader[i].holdResult := true;
    else
      reader[i].high := min(reader[i].high, resultArray[reader[i].result].last);
    endif;
    reader[i].phase := Done;
  end;

end;

-- UPDATE ENGINE

ruleset kind : Kind do
  rule "take command"
    engine.phase = Idle & completed < COMMANDS
  ==>
  begin
    engine.kind := kind;
    if kind = Rebuild then
      engine.phase := Allocate;
    else
      engine.phase := Commit;
    endif;
  end;
end;

rule "allocate blocks"
  engine.phase = Allocate & freeSlot(childState) & freeSlot(resultState)
==>
begin
  engine.newChild := firstFree(childState);
  engine.newResult := firstFree(resultState);
  childState[engine.newChild] := Building;
  resultState[engine.newResult] := Building;
  engine.phase := Write;
end;

-- Retry happens by waiting for the queue to drain, so only an empty queue fails.
rule "no memory"
  engine.phase = Allocate & !(freeSlot(childState) & freeSlot(resultState)) & queueEmpty()
==>
begin
  retireEngine();
  completed := completed + 1;
end;

rule "send child write"
  engine.phase = Write & childWrite = None & childState[engine.newChild] = Building
==>
begin
  childWrite := Request;
end;

rule "send result write"
  engine.phase = Write & resultWrite = None & resultState[engine.newResult] = Building
==>
begin
  resultWrite := Request;
end;

rule "writes sent"
  engine.phase = Write & childWrite != None & resultWrite != None
==>
begin
  if FAULT = 3 then
    engine.phase := Commit;
  else
    engine.phase := Fence;
  endif;
end;

rule "take child write ack"
  childWrite = Ack
==>
begin
  assert engine.phase = Write | engine.phase = Fence | FAULT = 3 "unexpected child write ack";
  childWrite := None;
end;

rule "take result write ack"
  resultWrite = Ack
==>
begin
  assert engine.phase = Write | engine.phase = Fence | FAULT = 3 "unexpected result write ack";
  resultWrite := None;
end;

rule "fence done"
  engine.phase = Fence & childWrite = None & resultWrite = None
==>
begin
  engine.phase := Commit;
end;

rule "send commit"
  engine.phase = Commit & commitWrite = None & (sinceCommit = LATENCY | FAULT = 1)
==>
begin
  commitWrite := Request;
end;

rule "take commit ack"
  commitWrite = Ack
==>
begin
  assert engine.phase = Commit "unexpected commit ack";
  commitWrite := None;
  if engine.kind = Rebuild then
    engine.phase := Reclaim;
  else
    engine.phase := Complete;
  endif;
end;

rule "queue old blocks"
  engine.phase = Reclaim & queueEmpty()
==>
begin
  enqueue(true, engine.oldChild);
  enqueue(false, engine.oldResult);
  engine.phase := Complete;
end;

rule "complete command"
  engine.phase = Complete & (FAULT = 3 -> childWrite = None & resultWrite = None)
==>
begin
  retireEngine();
  completed := completed + 1;
end;

-- MEMORIES

-- Writes are performed late and in any order while the banks serve lookups.
rule "perform child write"
  childWrite = Request
==>
begin
  assert childState[engine.newChild] = Building | FAULT = 3 "child write to an unowned block";
  childBlock[engine.newChild].first := version + 1;
  childBlock[engine.newChild].last := OPEN;
  childWrite := Ack;
end;

rule "perform result write"
  resultWrite = Request
==>
begin
  assert resultState[engine.newResult] = Building | FAULT = 3 "result write to an unowned array";
  resultArray[engine.newResult].first := version + 1;
  resultArray[engine.newResult].last := OPEN;
  resultWrite := Ack;
end;

rule "perform commit"
  commitWrite = Request
==>
begin
  assert engine.phase = Commit "commit write without a command";
  switch engine.kind
  case Rebuild:
    engine.oldChild := anchor.child;
    engine.oldResult := anchor.result;
    closeAnchor();
    closeChild(anchor.child);
    closeResult(anchor.result);
    childState[anchor.child] := Queued;
    resultState[anchor.result] := Queued;
    childState[engine.newChild] := Live;
    resultState[engine.newResult] := Live;
    anchor.child := engine.newChild;
    anchor.result := engine.newResult;
    anchor.first := version + 1;
  case AnchorWrite:
    closeAnchor();
    anchor.first := version + 1;
  case EntryWrite:
    closeResult(anchor.result);
    resultArray[anchor.result].first := version + 1;
    resultArray[anchor.result].last := OPEN;
  endswitch;
  version := version + 1;
  sinceCommit := 0;
  commitWrite := Ack;
end;

-- ALLOCATOR

ruleset q : 0..1 do
  rule "free reclaimed block"
    queue[q].valid & (queue[q].age = LATENCY | FAULT = 2)
  ==>
  begin
    if queue[q].isNode then
      assert childState[queue[q].slot] = Queued "free of a child block not queued";
      childState[queue[q].slot] := Free;
      childBlock[queue[q].slot].first := GARBAGE;
      childBlock[queue[q].slot].last := 0;
    else
      assert resultState[queue[q].slot] = Queued "free of a result array not queued";
      resultState[queue[q].slot] := Free;
      resultArray[queue[q].slot].first := GARBAGE;
      resultArray[queue[q].slot].last := 0;
    endif;
    undefine queue[q];
    queue[q].valid := false;
  end;
end;

-- PROPERTIES

invariant "no block freed or reused under a lookup"
  forall i : 0..READERS - 1 do
    (reader[i].phase = AnchorRead ->
      (childState[reader[i].child] = Live | childState[reader[i].child] = Queued)) &
    ((reader[i].phase = AnchorRead | reader[i].phase = ChildRead) ->
      (resultState[reader[i].result] = Live | resultState[reader[i].result] = Queued))
  end;

invariant "allocated blocks never overlap"
  childState[anchor.child] = Live & resultState[anchor.result] = Live &
  forall s : Slot do
    (childState[s] = Live -> anchor.child = s) &
    (resultState[s] = Live -> anchor.result = s) &
    (childState[s] = Building ->
      (engine.phase != Idle & engine.kind = Rebuild & engine.newChild = s)) &
    (resultState[s] = Building ->
      (engine.phase != Idle & engine.kind = Rebuild & engine.newResult = s)) &
    (childState[s] = Queued) = (queued(true, s) = 1 | (holdsOld() & engine.oldChild = s)) &
    (resultState[s] = Queued) = (queued(false, s) = 1 | (holdsOld() & engine.oldResult = s)) &
    queued(true, s) <= 1 & queued(false, s) <= 1
  end;

liveness "every command completes"
  completed = COMMANDS & engine.phase = Idle;

cover "lookup spans a commit"
  exists i : 0..READERS - 1 do
    reader[i].phase != Empty & reader[i].issued < version
  end;

cover "lookup finishes on the old version"
  exists i : 0..READERS - 1 do
    reader[i].phase = Done & reader[i].high < version
  end;

cover "allocation waits for reclamation"
  engine.phase = Allocate & !queueEmpty();

cover "freed block taken again"
  childState[0] = Building & resultState[0] = Building;
