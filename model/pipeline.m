-- Cycle model of the lookup pipeline against copy-on-write publication.

const
  LATENCY  : 5;  -- anchor stage, child stage, spare stage, best-match finish, result
  RESULT   : LATENCY - 1;
  COMMANDS : 3;

  -- The Makefile rewrites FAULT to check that each rule of the plan is needed:
  -- 1 update port granted per column, 2 commit spacing of one cycle,
  -- 3 free not deferred, 4 commit without the write fence.
  FAULT : 0;

  -- Cleared by the Makefile to let the spacing fault run on to a mixed result.
  WINDOW : 1;

  OPEN    : COMMANDS + 1;  -- content still current
  GARBAGE : COMMANDS + 1;  -- free-list links over a freed block

type
  Version  : 0..COMMANDS;
  Tag      : 0..COMMANDS + 1;
  Age      : 0..LATENCY;
  Slot     : 0..1;
  Position : 0..LATENCY - 1;

  Content : record
    first : Tag;
    last  : Tag;
  end;

  -- Column 0 holds the child pointer and column 1 the result base.
  Column : record
    target : Slot;
    first  : Version;
  end;

  BlockState : enum { Free, Building, Live, Queued };
  Kind       : enum { Rebuild, AnchorWrite, EntryWrite };
  Input      : enum { NoLookup, OtherKey, TrackedKey };

  Engine : record
    phase     : enum { Idle, Allocate, Write, Commit, Committing, Complete };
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

  -- An other key reads a one-unit leaf in column 0 of the anchor stage and
  -- nothing after it. A tracked key walks anchor, child block and result.
  Lookup : record
    key        : Input;
    issued     : Version;
    low        : Tag;
    high       : Tag;
    child      : Slot;
    result     : Slot;
    holdColumn : array [0..1] of boolean;
    holdChild  : boolean;
    holdResult : boolean;
  end;

var
  -- MEMORIES
  anchor      : array [0..1] of Column;
  childBlock  : array [Slot] of Content;
  resultArray : array [Slot] of Content;

  -- ALLOCATOR
  childState  : array [Slot] of BlockState;
  resultState : array [Slot] of BlockState;
  liveChild   : Slot;
  liveResult  : Slot;
  queue       : array [0..1] of QueueEntry;

  -- UPDATE ENGINE
  engine        : Engine;
  childPending  : boolean;
  resultPending : boolean;
  columnPending : array [0..1] of boolean;
  entryPending  : boolean;
  version       : Version;
  completed     : 0..COMMANDS;
  sinceCommit   : Age;

  -- LOOKUP PIPELINE
  pipe     : array [Position] of Lookup;
  lastSeen : Version;

-- HELPERS

function min(a : Tag; b : Tag) : Tag;
begin
  if a < b then return a; else return b; endif;
end;

function max(a : Tag; b : Tag) : Tag;
begin
  if a > b then return a; else return b; endif;
end;

function tracked(p : Position) : boolean;
begin
  return pipe[p].key = TrackedKey;
end;

-- A superseded or unlinked value stays valid up to the current version.
procedure closeColumn(c : 0..1);
begin
  for p : Position do
    if tracked(p) then
      if pipe[p].holdColumn[c] then
        pipe[p].high := min(pipe[p].high, version);
        pipe[p].holdColumn[c] := false;
      endif;
    endif;
  endfor;
end;

procedure closeChild(s : Slot);
begin
  childBlock[s].last := version;
  for p : Position do
    if tracked(p) then
      if pipe[p].holdChild & pipe[p].child = s then
        pipe[p].high := min(pipe[p].high, version);
        pipe[p].holdChild := false;
      endif;
    endif;
  endfor;
end;

procedure closeResult(s : Slot);
begin
  resultArray[s].last := version;
  for p : Position do
    if tracked(p) then
      if pipe[p].holdResult & pipe[p].result = s then
        pipe[p].high := min(pipe[p].high, version);
        pipe[p].holdResult := false;
      endif;
    endif;
  endfor;
end;

function queued(isNode : boolean; s : Slot) : 0..2;
var n : 0..2;
begin
  n := 0;
  for q : 0..1 do
    if queue[q].valid then
      if queue[q].isNode = isNode & queue[q].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function queueEmpty() : boolean;
begin
  return !queue[0].valid & !queue[1].valid;
end;

procedure enqueue(q : 0..1; isNode : boolean; s : Slot);
begin
  queue[q].valid := true;
  queue[q].isNode := isNode;
  queue[q].slot := s;
  queue[q].age := sinceCommit;
end;

procedure clearLookup(p : Position);
begin
  undefine pipe[p];
  pipe[p].key := NoLookup;
end;

procedure retireEngine();
begin
  undefine engine;
  engine.phase := Idle;
end;

-- Between the commit and the queue the engine owns the unlinked blocks.
function holdsOld() : boolean;
begin
  return engine.phase = Committing & engine.kind = Rebuild &
    !columnPending[0] & !columnPending[1];
end;

-- CYCLE STEPS

procedure readBanks();
begin
  if tracked(0) then
    pipe[0].child := anchor[0].target;
    pipe[0].result := anchor[1].target;
    pipe[0].low := max(pipe[0].low, max(anchor[0].first, anchor[1].first));
    pipe[0].holdColumn[0] := true;
    pipe[0].holdColumn[1] := true;
  endif;

  if tracked(1) then
    pipe[1].low := max(pipe[1].low, childBlock[pipe[1].child].first);
    if childBlock[pipe[1].child].last = OPEN then
      pipe[1].holdChild := true;
    else
      pipe[1].high := min(pipe[1].high, childBlock[pipe[1].child].last);
    endif;
  endif;

  if tracked(RESULT) then
    pipe[RESULT].low := max(pipe[RESULT].low, resultArray[pipe[RESULT].result].first);
    if resultArray[pipe[RESULT].result].last = OPEN then
      pipe[RESULT].holdResult := true;
    else
      pipe[RESULT].high := min(pipe[RESULT].high, resultArray[pipe[RESULT].result].last);
    endif;
  endif;
end;

-- The commit is performed in the cycle that writes its last column.
procedure publish();
begin
  if engine.kind = Rebuild then
    engine.oldChild := liveChild;
    engine.oldResult := liveResult;
    closeChild(liveChild);
    closeResult(liveResult);
    childState[liveChild] := Queued;
    resultState[liveResult] := Queued;
    childState[engine.newChild] := Live;
    resultState[engine.newResult] := Live;
    liveChild := engine.newChild;
    liveResult := engine.newResult;
  endif;
  version := version + 1;
  sinceCommit := 0;
end;

procedure writeColumn(c : 0..1);
begin
  closeColumn(c);
  if engine.kind = Rebuild then
    if c = 0 then
      anchor[c].target := engine.newChild;
    else
      anchor[c].target := engine.newResult;
    endif;
  endif;
  anchor[c].first := version + 1;
  columnPending[c] := false;
end;

-- The lookup side uses a bank when a lookup at its position reads it. The
-- update port gets whatever is left, a whole stage at a time.
procedure writeBanks();
var anchorBusy : array [0..1] of boolean;
var spaced : boolean;
begin
  anchorBusy[0] := pipe[0].key != NoLookup;
  anchorBusy[1] := tracked(0);
  spaced := sinceCommit = LATENCY | FAULT = 2;

  if childPending & !tracked(1) then
    assert childState[engine.newChild] = Building | FAULT = 4 "child write to an unowned block";
    childBlock[engine.newChild].first := version + 1;
    childBlock[engine.newChild].last := OPEN;
    childPending := false;
  endif;

  if resultPending & !tracked(RESULT) then
    assert resultState[engine.newResult] = Building | FAULT = 4 "result write to an unowned array";
    resultArray[engine.newResult].first := version + 1;
    resultArray[engine.newResult].last := OPEN;
    resultPending := false;
  endif;

  if entryPending & !tracked(RESULT) & spaced then
    closeResult(liveResult);
    resultArray[liveResult].first := version + 1;
    resultArray[liveResult].last := OPEN;
    entryPending := false;
    publish();
  endif;

  if (columnPending[0] | columnPending[1]) & spaced then
    if FAULT = 1 then
      for c : 0..1 do
        if columnPending[c] & !anchorBusy[c] then
          writeColumn(c);
        endif;
      endfor;
    elsif !anchorBusy[0] & !anchorBusy[1] then
      writeColumn(0);
      writeColumn(1);
    endif;
    if !columnPending[0] & !columnPending[1] then
      publish();
    endif;
  endif;
end;

procedure freeBlocks();
begin
  for q : 0..1 do
    if queue[q].valid then
      if queue[q].age = LATENCY | FAULT = 3 then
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
      endif;
    endif;
  endfor;
end;

-- Successive lookups take the lowest version each can have seen.
procedure retireLookup();
var top : Tag;
var seen : Tag;
begin
  if tracked(LATENCY - 1) then
    top := min(pipe[LATENCY - 1].high, version);
    assert pipe[LATENCY - 1].low <= top "lookup result mixes table versions";
    seen := max(pipe[LATENCY - 1].low, lastSeen);
    assert seen <= top "lookup version went backward";
    assert WINDOW = 0 | version - pipe[LATENCY - 1].issued <= 1 "lookup overlapped two commits";
    lastSeen := seen;
  endif;
end;

procedure advance(input : Input);
begin
  for p := LATENCY - 1 to 1 by -1 do
    pipe[p] := pipe[p - 1];
  endfor;
  clearLookup(0);
  if input != NoLookup then
    pipe[0].key := input;
  endif;
  if input = TrackedKey then
    pipe[0].issued := version;
    pipe[0].low := version;
    pipe[0].high := OPEN;
    pipe[0].holdColumn[0] := false;
    pipe[0].holdColumn[1] := false;
    pipe[0].holdChild := false;
    pipe[0].holdResult := false;
  endif;
end;

-- One phase step per cycle. A write performed in this cycle is seen by the
-- fence in this step, which stands for its answer in the next cycle.
procedure stepEngine(kind : Kind);
var childFree : boolean;
var resultFree : boolean;
begin
  switch engine.phase
  case Idle:
    if completed < COMMANDS then
      engine.kind := kind;
      switch kind
      case Rebuild:
        engine.phase := Allocate;
      case AnchorWrite:
        columnPending[0] := true;
        columnPending[1] := true;
        engine.phase := Committing;
      case EntryWrite:
        entryPending := true;
        engine.phase := Committing;
      endswitch;
    endif;

  case Allocate:
    childFree := childState[0] = Free | childState[1] = Free;
    resultFree := resultState[0] = Free | resultState[1] = Free;
    if childFree & resultFree then
      if childState[0] = Free then engine.newChild := 0; else engine.newChild := 1; endif;
      if resultState[0] = Free then engine.newResult := 0; else engine.newResult := 1; endif;
      childState[engine.newChild] := Building;
      resultState[engine.newResult] := Building;
      childPending := true;
      resultPending := true;
      engine.phase := Write;
    elsif queueEmpty() then
      retireEngine();
      completed := completed + 1;
    endif;

  case Write:
    if (!childPending & !resultPending) | FAULT = 4 then
      engine.phase := Commit;
    endif;

  case Commit:
    columnPending[0] := true;
    columnPending[1] := true;
    engine.phase := Committing;

  case Committing:
    if !entryPending & !columnPending[0] & !columnPending[1] &
       (engine.kind != Rebuild | queueEmpty()) then
      if engine.kind = Rebuild then
        enqueue(0, true, engine.oldChild);
        enqueue(1, false, engine.oldResult);
      endif;
      engine.phase := Complete;
    endif;
    if engine.phase = Complete & !childPending & !resultPending then
      retireEngine();
      completed := completed + 1;
    endif;

  case Complete:
    if !childPending & !resultPending then
      retireEngine();
      completed := completed + 1;
    endif;
  endswitch;
end;

procedure ageCounters();
begin
  for q : 0..1 do
    if queue[q].valid then
      if queue[q].age < LATENCY then
        queue[q].age := queue[q].age + 1;
      endif;
    endif;
  endfor;
  if sinceCommit < LATENCY then
    sinceCommit := sinceCommit + 1;
  endif;
end;

startstate
begin
  for c : 0..1 do
    anchor[c].target := 0;
    anchor[c].first := 0;
  endfor;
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
  liveChild := 0;
  liveResult := 0;

  for q : 0..1 do
    undefine queue[q];
    queue[q].valid := false;
  endfor;

  retireEngine();
  childPending := false;
  resultPending := false;
  columnPending[0] := false;
  columnPending[1] := false;
  entryPending := false;
  version := 0;
  completed := 0;
  sinceCommit := LATENCY;

  for p : Position do
    clearLookup(p);
  endfor;
  lastSeen := 0;
end;

-- CLOCK

-- The command kind only matters in a cycle in which the engine is idle.
ruleset input : Input; kind : Kind do
  rule "clock"
    engine.phase = Idle & completed < COMMANDS | kind = Rebuild
  ==>
  begin
    readBanks();
    writeBanks();
    freeBlocks();
    retireLookup();
    advance(input);
    stepEngine(kind);
    ageCounters();
  end;
end;

-- PROPERTIES

invariant "no block freed or reused under a lookup"
  (tracked(1) ->
    (childState[pipe[1].child] = Live | childState[pipe[1].child] = Queued)) &
  forall p : Position do
    (p >= 1 & tracked(p)) ->
      (resultState[pipe[p].result] = Live | resultState[pipe[p].result] = Queued)
  end;

invariant "allocated blocks never overlap"
  childState[liveChild] = Live & resultState[liveResult] = Live &
  forall s : Slot do
    (childState[s] = Live -> liveChild = s) &
    (resultState[s] = Live -> liveResult = s) &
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
  exists p : Position do
    tracked(p) & pipe[p].issued < version
  end;

cover "lookup finishes on the old version"
  tracked(RESULT) & pipe[RESULT].high < version;

cover "update write held off by a lookup"
  (childPending & tracked(1)) | (resultPending & tracked(RESULT));

cover "commit held off by a lookup"
  columnPending[0] & pipe[0].key != NoLookup & sinceCommit = LATENCY;

cover "allocation waits for reclamation"
  engine.phase = Allocate & !queueEmpty();

cover "freed block taken again"
  childState[0] = Building & resultState[0] = Building;
