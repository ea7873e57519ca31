-- psb_wcq list-update pipeline, one rule firing per clock cycle

const
  NE: 3;
  NC: 2;
  RSP_DEPTH: 2;

  -- 0 is the design. Each other variant removes one mechanism, and a check
  -- must catch it: 1 to 3 drop the state, next and prev bypass, 4 issues
  -- with stage 2 busy and 5 issues an insert without response room.
  VARIANT: 0;
  STATE_BYPASS: VARIANT != 1;
  NEXT_BYPASS: VARIANT != 2;
  PREV_BYPASS: VARIANT != 3;
  ISSUE_WAITS_FOR_S2: VARIANT != 4;
  ISSUE_WAITS_FOR_RSP: VARIANT != 5;

type
  Entry: scalarset(NE);
  Class: scalarset(NC);
  Count: 0..NE;
  Pos: 0..NE-1;
  RspCount: 0..RSP_DEPTH;
  Measure: 0..63;
  Kind: enum { INSERT, FLUSH_START, FLUSH_DONE, FLUSH_ABORT };
  FlushKind: enum { F_START, F_DONE, F_ABORT };
  State: enum { FREE, LISTED, IN_FLUSH };
  WalkPhase: enum { W_READ, W_CAPTURE };

  -- buffered request, stage 0 (read) and stage 1 (RAM output)
  Op: record
    valid: boolean;
    kind: Kind;
    entry: Entry;
    cls: Class;
  end;

  -- stage 2, captured RAM words after the bypass
  Captured: record
    valid: boolean;
    kind: Kind;
    entry: Entry;
    cls: Class;
    st: State;
    stCls: Class;
    next: Entry;
    prev: Entry;
  end;

  -- stage 3, registered RAM writes
  Writes: record
    valid: boolean;
    stWe: boolean;
    stAddr: Entry;
    st: State;
    stCls: Class;
    nextWe: boolean;
    nextAddr: Entry;
    nextData: Entry;
    prevWe: boolean;
    prevAddr: Entry;
    prevData: Entry;
    freed: Entry;
  end;

  WalkRecord: record
    valid: boolean;
    entry: Entry;
    cls: Class;
    last: boolean;
  end;

  WalkReq: record
    valid: boolean;
    cls: Class;
  end;

var
  -- RAM contents and read registers
  memSt: array[Entry] of State;
  memCls: array[Entry] of Class;
  memNext: array[Entry] of Entry;
  memPrev: array[Entry] of Entry;
  outSt: State;
  outCls: Class;
  outNext: Entry;
  outPrev: Entry;

  -- list registers
  head: array[Class] of Entry;
  tail: array[Class] of Entry;
  count: array[Class] of Count;

  -- request buffers and pipeline. A buffered request's payload does
  -- nothing until it issues, so only the valid bits are kept and the
  -- payload is chosen when it issues.
  insBufValid: boolean;
  flBufValid: boolean;
  insFirst: boolean;
  s0: Op;
  s1: Op;
  s2: Captured;
  s3: Writes;
  rspCount: RspCount;

  -- drain walker
  walkActive: boolean;
  walkPhase: WalkPhase;
  walkCls: Class;
  walkCur: Entry;
  walkLeft: Count;
  rec: WalkRecord;

  -- handshake terms, a function of the registers above, kept so that the
  -- rule guards are plain reads
  hsInsReady: boolean;
  hsFlReady: boolean;
  hsWalkReady: boolean;
  hsGrantIns: boolean;
  hsGrantFl: boolean;

  -- inputs of the cycle being stepped, undefined between steps
  inIns: boolean;
  inFl: boolean;
  inIssue: Op;
  inWalk: WalkReq;
  inRspReady: boolean;
  inRecReady: boolean;

  -- reference lists, applied atomically in decide order
  refSt: array[Entry] of State;
  refCls: array[Entry] of Class;
  refList: array[Class] of array[Pos] of Entry;
  refLen: array[Class] of Count;
  walkSeen: Count;

-- Copies that keep "undefined" as undefined, for the places where the
-- hardware moves a don't-care value without using it.
procedure CopyEntry(var dst: Entry; src: Entry);
begin
  if isundefined(src) then undefine dst; else dst := src; endif;
end;

procedure CopyClass(var dst: Class; src: Class);
begin
  if isundefined(src) then undefine dst; else dst := src; endif;
end;

procedure CopyState(var dst: State; src: State);
begin
  if isundefined(src) then undefine dst; else dst := src; endif;
end;

function InsertsInFlight(): Count;
var n: Count;
begin
  n := 0;
  if s0.valid & s0.kind = INSERT then n := n + 1; endif;
  if s1.valid & s1.kind = INSERT then n := n + 1; endif;
  if s2.valid & s2.kind = INSERT then n := n + 1; endif;
  return n;
end;

function PipeEmpty(): boolean;
begin
  return !insBufValid & !flBufValid & !s0.valid & !s1.valid & !s2.valid & !s3.valid;
end;

-- A walk lasts until its last record has been taken, so the list cannot
-- change under a record that is already marked last.
function WalkBusy(): boolean;
begin
  return walkActive | rec.valid;
end;

-- handshakes, all from registers
function CanIssue(): boolean;
begin
  return !s0.valid & (!s2.valid | !ISSUE_WAITS_FOR_S2) & !WalkBusy();
end;

function InsEligible(): boolean;
begin
  return insBufValid & (rspCount + InsertsInFlight() < RSP_DEPTH | !ISSUE_WAITS_FOR_RSP);
end;

-- The older buffered request goes first and a flush event wins a tie. An
-- insert that waits for response room lets flush events pass.
function GrantIns(): boolean;
begin
  return CanIssue() & InsEligible() & (!flBufValid | insFirst);
end;

function GrantFl(): boolean;
begin
  return CanIssue() & flBufValid & (!InsEligible() | !insFirst);
end;

function InsReady(): boolean;
begin
  return !WalkBusy() & (!insBufValid | GrantIns());
end;

function FlReady(): boolean;
begin
  return !WalkBusy() & (!flBufValid | GrantFl());
end;

function WalkReady(): boolean;
begin
  return !WalkBusy() & PipeEmpty();
end;

-- Work left, in a form that must drop in every cycle where every ready is
-- high and nothing new is offered. Weights: a buffered request 6, an
-- operation 4 to 1 by stage plus 1 for an insert's response still to come,
-- a queued response 1, the walker 3 a record to read, a waiting record 1.
function WorkLeft(): Measure;
var m: Measure;
begin
  m := rspCount;
  if insBufValid then m := m + 6; endif;
  if flBufValid then m := m + 6; endif;
  if s0.valid then m := m + 4; if s0.kind = INSERT then m := m + 1; endif; endif;
  if s1.valid then m := m + 3; if s1.kind = INSERT then m := m + 1; endif; endif;
  if s2.valid then m := m + 2; if s2.kind = INSERT then m := m + 1; endif; endif;
  if s3.valid then m := m + 1; endif;
  if walkActive then
    m := m + 3 * walkLeft;
    if walkPhase = W_CAPTURE then m := m - 1; endif;
  endif;
  if rec.valid then m := m + 1; endif;
  return m;
end;

procedure UpdateHandshakes();
begin
  hsInsReady := InsReady();
  hsFlReady := FlReady();
  hsWalkReady := WalkReady();
  hsGrantIns := GrantIns();
  hsGrantFl := GrantFl();
end;

-- reference: apply one operation, return the expected "ok"
function RefInsert(e: Entry; c: Class): boolean;
var ok: boolean;
begin
  ok := refSt[e] = FREE;
  if ok then
    refSt[e] := LISTED;
    refCls[e] := c;
    refList[c][refLen[c]] := e;
    refLen[c] := refLen[c] + 1;
  endif;
  return ok;
end;

function RefFlush(kind: Kind; e: Entry): boolean;
var ok: boolean; rc: Class; found: boolean;
begin
  switch kind
  case INSERT:
    error "insert passed as a flush event";
  case FLUSH_START:
    ok := refSt[e] = LISTED;
    if ok then refSt[e] := IN_FLUSH; endif;
  case FLUSH_ABORT:
    ok := refSt[e] = IN_FLUSH;
    if ok then refSt[e] := LISTED; endif;
  case FLUSH_DONE:
    ok := refSt[e] = IN_FLUSH;
    if ok then
      rc := refCls[e];
      found := false;
      for j: Pos do
        if j < refLen[rc] then
          if found then
            refList[rc][j - 1] := refList[rc][j];
          elsif refList[rc][j] = e then
            found := true;
          endif;
        endif;
      endfor;
      assert found "reference lost an entry";
      refLen[rc] := refLen[rc] - 1;
      undefine refList[rc][refLen[rc]];
      refSt[e] := FREE;
      undefine refCls[e];
    endif;
  endswitch;
  return ok;
end;

-- stage 1 to 2: capture the RAM words, bypassing the write in stage 3
procedure Capture(var cap: Captured);
var e: Entry;
begin
  undefine cap;
  cap.valid := s1.valid;
  if s1.valid then
    e := s1.entry;
    cap.kind := s1.kind;
    cap.entry := e;
    CopyClass(cap.cls, s1.cls);
    if STATE_BYPASS & s3.valid & s3.stWe & s3.stAddr = e then
      cap.st := s3.st;
      CopyClass(cap.stCls, s3.stCls);
    else
      CopyState(cap.st, outSt);
      CopyClass(cap.stCls, outCls);
    endif;
    if NEXT_BYPASS & s3.valid & s3.nextWe & s3.nextAddr = e then
      CopyEntry(cap.next, s3.nextData);
    else
      CopyEntry(cap.next, outNext);
    endif;
    if PREV_BYPASS & s3.valid & s3.prevWe & s3.prevAddr = e then
      CopyEntry(cap.prev, s3.prevData);
    else
      CopyEntry(cap.prev, outPrev);
    endif;
  endif;
end;

-- stage 2: decide, update the list registers, queue the RAM writes
procedure Decide(var wr: Writes);
var e: Entry; c: Class; ok: boolean; expect: boolean; isHead: boolean; isTail: boolean;
begin
  undefine wr;
  wr.valid := false;
  if s2.valid then
    e := s2.entry;
    wr.stWe := false;
    wr.nextWe := false;
    wr.prevWe := false;

    switch s2.kind
    case INSERT:
      ok := s2.st = FREE;
      c := s2.cls;
      if ok then
        wr.stWe := true;
        wr.stAddr := e;
        wr.st := LISTED;
        wr.stCls := c;
        if count[c] = 0 then
          head[c] := e;
        else
          wr.nextWe := true;
          wr.nextAddr := tail[c];
          wr.nextData := e;
          wr.prevWe := true;
          wr.prevAddr := e;
          wr.prevData := tail[c];
        endif;
        tail[c] := e;
        count[c] := count[c] + 1;
      endif;
      assert rspCount < RSP_DEPTH "response queue overflow";
      rspCount := rspCount + 1;
      expect := RefInsert(e, c);

    case FLUSH_START:
      ok := s2.st = LISTED;
      if ok then
        wr.stWe := true;
        wr.stAddr := e;
        wr.st := IN_FLUSH;
        wr.stCls := s2.stCls;
      endif;
      expect := RefFlush(FLUSH_START, e);

    case FLUSH_ABORT:
      ok := s2.st = IN_FLUSH;
      if ok then
        wr.stWe := true;
        wr.stAddr := e;
        wr.st := LISTED;
        wr.stCls := s2.stCls;
      endif;
      expect := RefFlush(FLUSH_ABORT, e);

    case FLUSH_DONE:
      ok := s2.st = IN_FLUSH;
      if ok then
        c := s2.stCls;
        isHead := head[c] = e;
        isTail := tail[c] = e;
        wr.stWe := true;
        wr.stAddr := e;
        wr.st := FREE;
        wr.freed := e;
        if isHead then
          CopyEntry(head[c], s2.next);
        else
          wr.nextWe := true;
          wr.nextAddr := s2.prev;
          CopyEntry(wr.nextData, s2.next);
        endif;
        if isTail then
          CopyEntry(tail[c], s2.prev);
        else
          wr.prevWe := true;
          wr.prevAddr := s2.next;
          CopyEntry(wr.prevData, s2.prev);
        endif;
        count[c] := count[c] - 1;
      endif;
      expect := RefFlush(FLUSH_DONE, e);
    endswitch;

    assert ok = expect "decision differs from the reference";
    wr.valid := wr.stWe | wr.nextWe | wr.prevWe;
    if !wr.stWe then undefine wr.stAddr; undefine wr.st; undefine wr.stCls; endif;
    if !wr.nextWe then undefine wr.nextAddr; undefine wr.nextData; endif;
    if !wr.prevWe then undefine wr.prevAddr; undefine wr.prevData; endif;
    if !wr.valid then undefine wr; wr.valid := false; endif;
  endif;
end;

-- stage 3: RAM writes
procedure WriteRams();
begin
  if s3.valid then
    if s3.stWe then
      memSt[s3.stAddr] := s3.st;
      CopyClass(memCls[s3.stAddr], s3.stCls);
    endif;
    if s3.nextWe then CopyEntry(memNext[s3.nextAddr], s3.nextData); endif;
    if s3.prevWe then CopyEntry(memPrev[s3.prevAddr], s3.prevData); endif;
    -- The hardware leaves a freed entry's links as they were. Nothing may
    -- read them again, so the model drops them.
    if !isundefined(s3.freed) then
      undefine memNext[s3.freed];
      undefine memPrev[s3.freed];
      undefine memCls[s3.freed];
    endif;
  endif;
end;

procedure Step();
var
  grantIns: boolean; grantFl: boolean;
  rspPop: boolean; recPop: boolean; walkRead: boolean; walkCapture: boolean;
  nextS2: Captured; nextS3: Writes;
  quiet: boolean; before: Measure;
begin
  quiet := !inIns & !inFl & !inWalk.valid & inRspReady = (rspCount > 0) & inRecReady = rec.valid;
  before := WorkLeft();

  grantIns := hsGrantIns;
  grantFl := hsGrantFl;
  rspPop := rspCount > 0 & inRspReady;
  recPop := rec.valid & inRecReady;
  walkRead := walkActive & walkPhase = W_READ & (!rec.valid | inRecReady);
  walkCapture := walkActive & walkPhase = W_CAPTURE;

  -- one access a cycle on every single-port RAM
  assert !(s3.valid & (s0.valid | walkRead)) "RAM read and write in one cycle";
  assert !(s0.valid & walkRead) "walker and pipeline share a read cycle";
  assert !(WalkBusy() & (s0.valid | s1.valid | s2.valid | s3.valid)) "list operation during a walk";

  -- record leaves, checked against the reference order
  if recPop then
    assert walkSeen < refLen[rec.cls] "more records than listed entries";
    assert rec.entry = refList[rec.cls][walkSeen] "record out of age order";
    assert rec.last = (walkSeen + 1 = refLen[rec.cls]) "last flag misplaced";
    walkSeen := walkSeen + 1;
    undefine rec;
    rec.valid := false;
  endif;

  -- walker capture uses the read register before it is overwritten
  if walkCapture then
    assert !rec.valid "record register busy at capture";
    rec.valid := true;
    rec.entry := walkCur;
    rec.cls := walkCls;
    rec.last := walkLeft = 1;
    if walkLeft = 1 then
      walkActive := false;
      undefine walkPhase;
      undefine walkCls;
      undefine walkCur;
      undefine walkLeft;
    else
      walkCur := outNext;
      walkLeft := walkLeft - 1;
      walkPhase := W_READ;
    endif;
  endif;

  Capture(nextS2);

  -- response queue, pop before push like the FIFO. Only the occupancy is
  -- kept because the ok bit is checked against the reference at decide.
  if rspPop then
    rspCount := rspCount - 1;
  endif;

  WriteRams();
  Decide(nextS3);

  -- RAM reads, the read registers hold only what is consumed next cycle
  undefine outSt;
  undefine outCls;
  undefine outNext;
  undefine outPrev;
  if s0.valid then
    CopyState(outSt, memSt[s0.entry]);
    CopyClass(outCls, memCls[s0.entry]);
    CopyEntry(outNext, memNext[s0.entry]);
    CopyEntry(outPrev, memPrev[s0.entry]);
  endif;
  if walkRead then
    CopyEntry(outNext, memNext[walkCur]);
    walkPhase := W_CAPTURE;
  endif;

  -- advance
  s3 := nextS3;
  s2 := nextS2;
  s1 := s0;
  undefine s0;
  s0.valid := false;
  assert !grantIns | !flBufValid | insFirst "insert passed an older flush event";

  -- age order of the two buffers, kept only while both hold a request
  if inIns & !inFl & flBufValid & !grantFl then
    insFirst := false;
  elsif inFl & !inIns & insBufValid & !grantIns then
    insFirst := true;
  elsif inIns & inFl then
    insFirst := false;
  endif;
  if grantIns then
    assert inIssue.valid & inIssue.kind = INSERT "issue payload missing";
    s0 := inIssue;
    insBufValid := false;
  elsif grantFl then
    assert inIssue.valid & inIssue.kind != INSERT "issue payload missing";
    s0 := inIssue;
    flBufValid := false;
  else
    assert !inIssue.valid "payload without a grant";
  endif;
  if inIns then insBufValid := true; endif;
  if inFl then flBufValid := true; endif;
  if !(insBufValid & flBufValid) then undefine insFirst; endif;

  -- walk start latches the class count and head
  if inWalk.valid then
    walkSeen := 0;
    assert count[inWalk.cls] = refLen[inWalk.cls] "class count differs from the reference";
    if count[inWalk.cls] > 0 then
      walkActive := true;
      walkPhase := W_READ;
      walkCls := inWalk.cls;
      walkCur := head[inWalk.cls];
      walkLeft := count[inWalk.cls];
    endif;
  endif;

  -- deadlock freedom: with every ready high the work left always drops
  if quiet & before > 0 then
    assert WorkLeft() < before "no progress with every ready high";
  endif;

  undefine inIns;
  undefine inFl;
  undefine inIssue;
  undefine inWalk;
  undefine inRspReady;
  undefine inRecReady;
  UpdateHandshakes();
end;

startstate "swept"
begin
  undefine memSt;
  undefine memCls;
  undefine memNext;
  undefine memPrev;
  for e: Entry do
    memSt[e] := FREE;
    refSt[e] := FREE;
  endfor;
  undefine outSt;
  undefine outCls;
  undefine outNext;
  undefine outPrev;
  undefine head;
  undefine tail;
  for c: Class do
    count[c] := 0;
    refLen[c] := 0;
  endfor;
  undefine refCls;
  undefine refList;
  insBufValid := false;
  flBufValid := false;
  undefine insFirst;
  undefine s0;
  s0.valid := false;
  undefine s1;
  s1.valid := false;
  undefine s2;
  s2.valid := false;
  undefine s3;
  s3.valid := false;
  rspCount := 0;
  walkActive := false;
  undefine walkPhase;
  undefine walkCls;
  undefine walkCur;
  undefine walkLeft;
  undefine rec;
  rec.valid := false;
  walkSeen := 0;
  undefine inIns;
  undefine inFl;
  undefine inIssue;
  undefine inWalk;
  undefine inRspReady;
  undefine inRecReady;
  UpdateHandshakes();
end;

-- Inputs for one cycle. Requests are offered freely every cycle, which
-- covers any valid/ready source. i_flush_hold only gates o_fl_ready, so it
-- is the same as not offering a flush event.
procedure SetInputs(rspReady: boolean; recReady: boolean; ins: boolean; fl: boolean);
begin
  inRspReady := rspReady;
  inRecReady := recReady;
  inIns := ins;
  inFl := fl;
  undefine inIssue;
  inIssue.valid := false;
  undefine inWalk;
  inWalk.valid := false;
end;

procedure IssueInsert(e: Entry; c: Class);
begin
  inIssue.valid := true;
  inIssue.kind := INSERT;
  inIssue.entry := e;
  inIssue.cls := c;
end;

procedure IssueFlush(k: FlushKind; e: Entry);
begin
  inIssue.valid := true;
  switch k
  case F_START: inIssue.kind := FLUSH_START;
  case F_DONE: inIssue.kind := FLUSH_DONE;
  case F_ABORT: inIssue.kind := FLUSH_ABORT;
  endswitch;
  inIssue.entry := e;
end;

procedure OfferWalk(c: Class);
begin
  inWalk.valid := true;
  inWalk.cls := c;
end;

function InputsLegal(rspReady: boolean; recReady: boolean; ins: boolean; fl: boolean): boolean;
begin
  return (!rspReady | rspCount > 0) & (!recReady | rec.valid) & (!ins | hsInsReady) & (!fl | hsFlReady);
end;

ruleset rspReady: boolean; recReady: boolean; ins: boolean; fl: boolean do

  rule "cycle"
    InputsLegal(rspReady, recReady, ins, fl) & !hsGrantIns & !hsGrantFl
  ==>
  begin
    SetInputs(rspReady, recReady, ins, fl);
    Step();
  end;

  ruleset e: Entry; c: Class do
    rule "cycle, insert issues"
      InputsLegal(rspReady, recReady, ins, fl) & hsGrantIns
    ==>
    begin
      SetInputs(rspReady, recReady, ins, fl);
      IssueInsert(e, c);
      Step();
    end;
  end;

  ruleset k: FlushKind; e: Entry do
    rule "cycle, flush event issues"
      InputsLegal(rspReady, recReady, ins, fl) & hsGrantFl
    ==>
    begin
      SetInputs(rspReady, recReady, ins, fl);
      IssueFlush(k, e);
      Step();
    end;
  end;

  -- A walk is only taken with the pipeline empty, so nothing issues with it.
  ruleset w: Class do
    rule "cycle, walk starts"
      InputsLegal(rspReady, recReady, ins, fl) & hsWalkReady
    ==>
    begin
      SetInputs(rspReady, recReady, ins, fl);
      OfferWalk(w);
      Step();
    end;
  end;

end;

-- Lists, after the stage 3 writes have landed, equal the reference lists:
-- links both ways, head, tail and count, and undefined dead links.
function ListsMatch(): boolean;
var n: Count; e: Entry;
begin
  for c: Class do
    n := refLen[c];
    if count[c] != n then return false; endif;
    if n = 0 then
      if !isundefined(head[c]) | !isundefined(tail[c]) then return false; endif;
    else
      if isundefined(head[c]) | isundefined(tail[c]) then return false; endif;
      if head[c] != refList[c][0] | tail[c] != refList[c][n - 1] then return false; endif;
      if !isundefined(memPrev[head[c]]) | !isundefined(memNext[tail[c]]) then return false; endif;
      for i: Pos do
        if i + 1 < n then
          e := refList[c][i];
          if isundefined(memNext[e]) | isundefined(memPrev[refList[c][i + 1]]) then return false; endif;
          if memNext[e] != refList[c][i + 1] then return false; endif;
          if memPrev[refList[c][i + 1]] != e then return false; endif;
        endif;
      endfor;
    endif;
  endfor;
  return true;
end;

-- Every listed entry sits in exactly one list, in the class its state
-- word holds, and every free entry in none.
function MembershipOk(): boolean;
var seen: Count;
begin
  for e: Entry do
    if memSt[e] != refSt[e] then return false; endif;
    seen := 0;
    for c: Class do
      for i: Pos do
        if i < refLen[c] then
          if refList[c][i] = e then
            if refSt[e] = FREE | refCls[e] != c | memCls[e] != c then return false; endif;
            seen := seen + 1;
          endif;
        endif;
      endfor;
    endfor;
    if (refSt[e] = FREE) != (seen = 0) then return false; endif;
    if seen > 1 then return false; endif;
  endfor;
  return true;
end;

invariant "lists match the reference"
  s3.valid | ListsMatch();

invariant "exactly-once membership"
  s3.valid | MembershipOk();

invariant "no two operations in adjacent stages"
  !(s0.valid & s1.valid) & !(s1.valid & s2.valid) & !(s2.valid & s3.valid);
