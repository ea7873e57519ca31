-- Dump ordering: program completion, retargets, the seal gate and the resume choice

-- Three dies share five dump blocks of two pages each. Dies 0 and 1 hold the
-- three pool blocks, dies 1 and 2 hold the two reserve blocks, and block 5
-- holds the older generation (one data page and its seal).
const
  DIES: 3;
  BLOCKS: 6;
  OLD_BLOCK: 5;
  PPB: 2;
  LIST_LEN: 2;
  DATA_PAGES: 2;
  SEAL_JOB: 2;

  -- 0 is the design. Each other variant drops one rule, and the checks must
  -- catch it: 1 tries one seal copy, 2 allows a fourth retarget, 3 keeps
  -- programming a block after a failure, 4 makes resume demand pages the seal
  -- marks never placed, 5 builds the seal while programs are in flight.
  VARIANT: 0;
  SEAL_TRIES: (VARIANT = 1) ? 1 : 4;
  MAX_RETARGETS: (VARIANT = 2) ? 4 : 3;
  ABANDON_ON_FAIL: VARIANT != 3;
  RESUME_SKIPS_UNPLACED: VARIANT != 4;
  SEAL_WAITS_FOR_COMPLETION: VARIANT != 5;

type
  DieId: 0..DIES-1;
  BlockId: 0..BLOCKS-1;
  PageNo: 0..PPB-1;
  ListPos: 0..LIST_LEN;
  JobId: 0..SEAL_JOB;
  DataId: 0..DATA_PAGES-1;
  SeqNo: 0..DATA_PAGES;
  Tries: 0..MAX_RETARGETS;
  CopyCount: 0..8;
  PageCount: -8..16;

  Gen: enum {G_OLD, G_NEW};
  Copy: enum {C_ERASED, C_GOOD, C_DAMAGED};
  Leftover: enum {L_ERASED, L_DAMAGED, L_GOOD};
  Status: enum {S_PASS, S_FAIL};
  JobState: enum {J_IDLE, J_QUEUED, J_FLIGHT, J_PLACED, J_UNPLACED, J_SKIPPED};
  Phase: enum {P_DRAIN, P_SEAL_WAIT, P_SEAL, P_SEALED, P_SEAL_FAILED};
  Choice: enum {R_NEW, R_OLD, R_NONE};

  -- gen, job and seq are undefined while the page is erased
  FlashPage: record
    kind: Copy;
    gen: Gen;
    job: JobId;
    seq: SeqNo;
  end;

  -- job, block and page are undefined while the die is idle
  DieState: record
    pos: ListPos;
    page: PageNo;
    busy: boolean;
    job: JobId;
    block: BlockId;
    at: PageNo;
  end;

  JobRec: record
    state: JobState;
    retargets: Tries;
    seq: SeqNo;
  end;

var
  flash: array [BlockId] of array [PageNo] of FlashPage;
  dies: array [DieId] of DieState;
  jobs: array [JobId] of JobRec;
  phase: Phase;
  issued: SeqNo;
  listed: array [DataId] of boolean;
  old_seal_good: boolean;

-- Block lists, pool blocks first, then the reserve
function DieBlock(d: DieId; k: ListPos): BlockId;
begin
  if d = 0 then
    if k = 0 then return 0; else return 1; end;
  elsif d = 1 then
    if k = 0 then return 2; else return 3; end;
  else
    return 4;
  end;
end;

function ListLength(d: DieId): ListPos;
begin
  if d = 2 then return 1; else return 2; end;
end;

function IsReserve(b: BlockId): boolean;
begin
  return b = 3 | b = 4;
end;

function HasBlock(d: DieId): boolean;
begin
  return dies[d].pos < ListLength(d);
end;

-- A first attempt may only use pool space. Retargets and the seal may use
-- either kind.
function CanPlace(j: JobId; d: DieId): boolean;
begin
  if !HasBlock(d) then
    return false;
  end;
  if IsReserve(DieBlock(d, dies[d].pos)) then
    return j = SEAL_JOB | jobs[j].retargets > 0;
  end;
  return true;
end;

function SpaceFor(j: JobId): boolean;
begin
  return exists d: DieId do CanPlace(j, d) end;
end;

-- Pool pages left, reserve excluded, minus first attempts not yet placed
function FreePages(): PageCount;
var
  total: PageCount;
begin
  total := 0;
  for d: DieId do
    for k: ListPos do
      if k >= dies[d].pos & k < ListLength(d) then
        if !IsReserve(DieBlock(d, k)) then
          if k = dies[d].pos then
            total := total + PPB - dies[d].page;
          else
            total := total + PPB;
          end;
        end;
      end;
    end;
  end;
  for j: JobId do
    if jobs[j].state = J_QUEUED & jobs[j].retargets = 0 then
      total := total - 1;
    end;
  end;
  return total;
end;

function Outstanding(): boolean;
begin
  return exists j: JobId do jobs[j].state = J_QUEUED | jobs[j].state = J_FLIGHT end;
end;

function Final(s: JobState): boolean;
begin
  return s = J_PLACED | s = J_UNPLACED | s = J_SKIPPED;
end;

-- Resume --------------------------------------------------------------------

-- A page is readable up to the first erased page of its block, as in the scan
function Visible(b: BlockId; p: PageNo): boolean;
begin
  for q: PageNo do
    if q <= p & flash[b][q].kind = C_ERASED then
      return false;
    end;
  end;
  return true;
end;

function Listed(g: Gen; i: DataId): boolean;
begin
  if g = G_OLD then
    return i = 0;
  end;
  return listed[i];
end;

function PageCountOf(g: Gen): SeqNo;
begin
  if g = G_OLD then
    return 1;
  end;
  return jobs[SEAL_JOB].seq;
end;

-- The seal copy that a scan tries first, second and so on: up to SEAL_TRIES
-- copies in scan order, the first that reads in full wins.
function SealFound(g: Gen): boolean;
var
  tried: CopyCount;
begin
  tried := 0;
  for b: BlockId do
    for p: PageNo do
      if Visible(b, p) then
        if flash[b][p].gen = g & flash[b][p].job = SEAL_JOB & tried < SEAL_TRIES then
          tried := tried + 1;
          if flash[b][p].kind = C_GOOD then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- A full copy of page i whose payload CRC matches the seal's list
function CopyFound(g: Gen; i: DataId): boolean;
begin
  for b: BlockId do
    for p: PageNo do
      if Visible(b, p) then
        if flash[b][p].gen = g & flash[b][p].job != SEAL_JOB & flash[b][p].seq = i &
           flash[b][p].kind = C_GOOD then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

function GenerationValid(g: Gen): boolean;
begin
  if !SealFound(g) then
    return false;
  end;
  for i: DataId do
    if Listed(g, i) | (!RESUME_SKIPS_UNPLACED & i < PageCountOf(g)) then
      if !CopyFound(g, i) then
        return false;
      end;
    end;
  end;
  return true;
end;

function NewestPresent(): Gen;
begin
  for b: BlockId do
    for p: PageNo do
      if Visible(b, p) then
        if flash[b][p].gen = G_NEW then
          return G_NEW;
        end;
      end;
    end;
  end;
  return G_OLD;
end;

-- Newest generation with a good seal and every listed page, one fallback
function Resume(): Choice;
begin
  if NewestPresent() = G_NEW then
    if GenerationValid(G_NEW) then
      return R_NEW;
    end;
  end;
  if GenerationValid(G_OLD) then
    return R_OLD;
  end;
  return R_NONE;
end;

-- Ground truth, not the scan's view
function GoodCopyOnFlash(g: Gen; j: JobId): boolean;
begin
  return exists b: BlockId do exists p: PageNo do
    flash[b][p].kind = C_GOOD & flash[b][p].gen = g & flash[b][p].job = j
  end end;
end;

function CutOutcomeOk(): boolean;
var
  choice: Choice;
begin
  choice := Resume();

  -- a good seal on flash is never lost
  if GoodCopyOnFlash(G_NEW, SEAL_JOB) & choice != R_NEW then
    return false;
  end;

  if choice = R_NEW then
    -- every entry shown has its page, and was acknowledged and placed
    for i: DataId do
      if listed[i] then
        if !GoodCopyOnFlash(G_NEW, i) | jobs[i].state != J_PLACED then
          return false;
        end;
      end;
    end;
  elsif choice = R_OLD then
    if !old_seal_good then
      return false;
    end;
  else
    if old_seal_good then
      return false;
    end;
  end;
  return true;
end;

-- A power cut leaves each program in flight erased, damaged or complete
procedure Leave(d: DieId; l: Leftover);
begin
  if dies[d].busy then
    if l = L_ERASED then
      flash[dies[d].block][dies[d].at].kind := C_ERASED;
      undefine flash[dies[d].block][dies[d].at].gen;
      undefine flash[dies[d].block][dies[d].at].job;
      undefine flash[dies[d].block][dies[d].at].seq;
    else
      if l = L_GOOD then
        flash[dies[d].block][dies[d].at].kind := C_GOOD;
      else
        flash[dies[d].block][dies[d].at].kind := C_DAMAGED;
      end;
      flash[dies[d].block][dies[d].at].gen := G_NEW;
      flash[dies[d].block][dies[d].at].job := dies[d].job;
      flash[dies[d].block][dies[d].at].seq := jobs[dies[d].job].seq;
    end;
  end;
end;

function EveryCutOk(): boolean;
var
  saved: array [BlockId] of array [PageNo] of FlashPage;
  ok: boolean;
begin
  saved := flash;
  ok := true;
  for l0: Leftover do
    for l1: Leftover do
      for l2: Leftover do
        if (dies[0].busy | l0 = L_ERASED) & (dies[1].busy | l1 = L_ERASED) &
           (dies[2].busy | l2 = L_ERASED) then
          Leave(0, l0);
          Leave(1, l1);
          Leave(2, l2);
          if !CutOutcomeOk() then
            ok := false;
          end;
          flash := saved;
        end;
      end;
    end;
  end;
  return ok;
end;

-- Copies on flash plus the one in flight, which a cut may leave decodable
function SealCopies(): CopyCount;
var
  count: CopyCount;
begin
  count := 0;
  for b: BlockId do
    for p: PageNo do
      if flash[b][p].kind != C_ERASED then
        if flash[b][p].gen = G_NEW & flash[b][p].job = SEAL_JOB then
          count := count + 1;
        end;
      end;
    end;
  end;
  if jobs[SEAL_JOB].state = J_FLIGHT then
    count := count + 1;
  end;
  return count;
end;

-- Start ---------------------------------------------------------------------

procedure Init(old_good: boolean);
begin
  for b: BlockId do
    for p: PageNo do
      flash[b][p].kind := C_ERASED;
      undefine flash[b][p].gen;
      undefine flash[b][p].job;
      undefine flash[b][p].seq;
    end;
  end;

  -- older generation, one data page then its seal
  flash[OLD_BLOCK][0].kind := C_GOOD;
  flash[OLD_BLOCK][0].gen := G_OLD;
  flash[OLD_BLOCK][0].job := 0;
  flash[OLD_BLOCK][0].seq := 0;
  if old_good then
    flash[OLD_BLOCK][1].kind := C_GOOD;
  else
    flash[OLD_BLOCK][1].kind := C_DAMAGED;
  end;
  flash[OLD_BLOCK][1].gen := G_OLD;
  flash[OLD_BLOCK][1].job := SEAL_JOB;
  flash[OLD_BLOCK][1].seq := 1;
  old_seal_good := old_good;

  for d: DieId do
    dies[d].pos := 0;
    dies[d].page := 0;
    dies[d].busy := false;
    undefine dies[d].job;
    undefine dies[d].block;
    undefine dies[d].at;
  end;

  for j: JobId do
    jobs[j].state := J_IDLE;
    jobs[j].retargets := 0;
    undefine jobs[j].seq;
  end;

  phase := P_DRAIN;
  issued := 0;
  for i: DataId do
    undefine listed[i];
  end;
end;

ruleset old_good: boolean do
  startstate "older generation"
  begin
    Init(old_good);
  end;
end;

-- ckpt ----------------------------------------------------------------------

-- Data pages go out while the pool still holds this page and the seal
ruleset i: DataId do
  rule "issue data page"
    phase = P_DRAIN & jobs[i].state = J_IDLE & (i = 0 | jobs[i-1].state != J_IDLE)
  ==>
  begin
    if FreePages() >= 2 then
      jobs[i].state := J_QUEUED;
      jobs[i].seq := issued;
      issued := issued + 1;
    else
      jobs[i].state := J_SKIPPED;
    end;
    if i = DATA_PAGES - 1 then
      phase := P_SEAL_WAIT;
    end;
  end;
end;

rule "build seal"
  phase = P_SEAL_WAIT & (SEAL_WAITS_FOR_COMPLETION ? !Outstanding() :
                         !exists j: JobId do jobs[j].state = J_QUEUED end)
==>
begin
  for i: DataId do
    listed[i] := jobs[i].state = J_PLACED | jobs[i].state = J_FLIGHT;
  end;
  jobs[SEAL_JOB].state := J_QUEUED;
  jobs[SEAL_JOB].seq := issued;
  phase := P_SEAL;
end;

-- fq ------------------------------------------------------------------------

ruleset j: JobId; d: DieId do
  rule "place page"
    jobs[j].state = J_QUEUED & !dies[d].busy & CanPlace(j, d)
  ==>
  begin
    dies[d].busy := true;
    dies[d].job := j;
    dies[d].block := DieBlock(d, dies[d].pos);
    dies[d].at := dies[d].page;
    if dies[d].page = PPB - 1 then
      dies[d].pos := dies[d].pos + 1;
      dies[d].page := 0;
    else
      dies[d].page := dies[d].page + 1;
    end;
    jobs[j].state := J_FLIGHT;
  end;
end;

ruleset j: JobId do
  rule "no space left"
    jobs[j].state = J_QUEUED & !SpaceFor(j)
  ==>
  begin
    jobs[j].state := J_UNPLACED;
    if j = SEAL_JOB then
      phase := P_SEAL_FAILED;
    end;
  end;
end;

ruleset d: DieId; s: Status; l: Leftover do
  rule "program status"
    dies[d].busy & (s = S_FAIL | l = L_GOOD)
  ==>
  var
    j: JobId;
  begin
    j := dies[d].job;
    Leave(d, l);
    if s = S_PASS then
      jobs[j].state := J_PLACED;
      if j = SEAL_JOB then
        phase := P_SEALED;
      end;
    else
      -- abandon the failed page's block, unless the die has already left it
      if ABANDON_ON_FAIL & HasBlock(d) then
        if DieBlock(d, dies[d].pos) = dies[d].block then
          dies[d].pos := dies[d].pos + 1;
          dies[d].page := 0;
        end;
      end;
      if jobs[j].retargets < MAX_RETARGETS then
        jobs[j].retargets := jobs[j].retargets + 1;
        jobs[j].state := J_QUEUED;
      else
        jobs[j].state := J_UNPLACED;
        if j = SEAL_JOB then
          phase := P_SEAL_FAILED;
        end;
      end;
    end;
    dies[d].busy := false;
    undefine dies[d].job;
    undefine dies[d].block;
    undefine dies[d].at;
  end;
end;

-- Power is cut after the dump ends too, so the end state loops to the start
rule "power cut after the dump"
  phase = P_SEALED | phase = P_SEAL_FAILED
==>
begin
  Init(old_seal_good);
end;

-- Properties ----------------------------------------------------------------

invariant "power cut at this step picks a complete generation"
  EveryCutOk();

invariant "seal issued only when nothing is outstanding"
  (jobs[SEAL_JOB].state = J_QUEUED | jobs[SEAL_JOB].state = J_FLIGHT) ->
    forall i: DataId do Final(jobs[i].state) end;

invariant "a completed seal implies every listed page completed"
  (GoodCopyOnFlash(G_NEW, SEAL_JOB) | jobs[SEAL_JOB].state = J_PLACED) ->
    forall i: DataId do listed[i] -> GoodCopyOnFlash(G_NEW, i) end;

invariant "a generation never has more seal copies than the scan tries"
  SealCopies() <= SEAL_TRIES;

invariant "no written page after an erased one in a block"
  forall b: BlockId do forall p: PageNo do
    (p > 0 & flash[b][p].kind != C_ERASED) -> flash[b][p-1].kind != C_ERASED
  end end;

invariant "at most one program per die and per page"
  forall d: DieId do forall e: DieId do
    (d != e & dies[d].busy & dies[e].busy) ->
      !(dies[d].block = dies[e].block & dies[d].at = dies[e].at)
  end end;

-- Reach ---------------------------------------------------------------------

cover "seal completed" phase = P_SEALED;
cover "seal could not be placed" phase = P_SEAL_FAILED;
cover "data page skipped for space" exists i: DataId do jobs[i].state = J_SKIPPED end;
cover "data page not placed" exists i: DataId do jobs[i].state = J_UNPLACED end;
cover "seal on a reserve block" dies[2].busy & dies[2].job = SEAL_JOB;
cover "seal retargeted three times" jobs[SEAL_JOB].retargets = MAX_RETARGETS;
cover "die out of blocks" exists d: DieId do !HasBlock(d) end;
cover "both data pages in flight" jobs[0].state = J_FLIGHT & jobs[1].state = J_FLIGHT;
cover "second page completes first" jobs[1].state = J_PLACED & jobs[0].state = J_FLIGHT;
cover "sealed with an unplaced page" phase = P_SEALED & exists i: DataId do jobs[i].state = J_UNPLACED end;
cover "damaged seal copy ahead of the good one" phase = P_SEALED & SealCopies() >= 2;
