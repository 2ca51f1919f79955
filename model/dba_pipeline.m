-- DBA context pipeline, cycle by cycle

const
  LLID_COUNT: 1;
  CHURN_COUNT: 1;
  EPOCH_MOD: 4;
  TAG_MOD: 4;
  -- The one-LLID run has the RTL's stages: read two cycles after the issue,
  -- decision four cycles after the read and write in the next cycle. The
  -- two-LLID run reads in the issue cycle and decides two cycles later, to
  -- stay inside its time limit.
  READ_AGE: 4 - 2 * LLID_COUNT;
  DECIDE_AGE: 2 * READ_AGE + 2;
  WRITE_AGE: DECIDE_AGE + 1;
  SLOT_COUNT: (WRITE_AGE + 1) / 2;
  CONTROL_DEPTH: 2;
  -- Moved GATEs only in the one-LLID run, to keep the two-LLID run inside
  -- its time limit
  MOVES: LLID_COUNT = 1;
  OUTPUT_DEPTH: 1;
  LIST_DEPTH: 2;
  COMPLETION_DEPTH: 2;

  -- Switches for the counterexample runs, all true in the shipped model
  ISSUE_ON_EVEN_CYCLES: true;
  CHECK_EPOCH_AT_PUSH: true;
  CREDIT_COUNTS_IN_FLIGHT: true;
  ONE_SWEEP_IN_FLIGHT: true;
  REUSE_WAITS_FOR_CONTEXT: true;
  MARK_WAITING: true;
  ISSUE_WAITS_FOR_DECISION: true;

type
  llid_t: 0..LLID_COUNT-1;
  epoch_t: 0..EPOCH_MOD-1;
  tag_t: 0..TAG_MOD-1;
  age_t: 0..WRITE_AGE;
  slot_t: 0..SLOT_COUNT-1;

  op_kind_t: enum { ACTIVATE, DEREGISTER, REPORT, COMPLETION, REFUND, ISSUE, SWEEP };

  -- Context word, one per LLID in the one-port RAM
  context_t: record
    active: boolean;
    epoch: epoch_t;
    in_service: boolean;
    tag: tag_t;
    pending_valid: boolean;
    pending_nonzero: boolean;
    pending_owed: boolean;
  end;

  -- From its decision on, an operation that granted holds the grant's epoch
  -- and tag in epoch and tag
  operation_t: record
    kind: op_kind_t;
    llid: llid_t;
    age: age_t;
    epoch: epoch_t;
    tag: tag_t;
    nonzero: boolean;
    owed: boolean;
    stale_read: boolean;
    granted: boolean;
    poll: boolean;
  end;

  control_t: record
    kind: op_kind_t;
    llid: llid_t;
    epoch: epoch_t;
  end;

  report_t: record
    llid: llid_t;
    epoch: epoch_t;
    nonzero: boolean;
    owed: boolean;
  end;

  grant_t: record
    llid: llid_t;
    epoch: epoch_t;
    tag: tag_t;
    poll: boolean;
  end;

  entry_t: record
    llid: llid_t;
    epoch: epoch_t;
    tag: tag_t;
    poll: boolean;
    moved: boolean;
    sent: boolean;
  end;

  completion_t: record
    llid: llid_t;
    epoch: epoch_t;
    tag: tag_t;
  end;

  refund_t: record
    llid: llid_t;
    epoch: epoch_t;
  end;

var
  -- DBA
  ram: array [llid_t] of context_t;
  slot: array [slot_t] of operation_t;
  odd_cycle: boolean;
  issued_last_cycle: boolean;
  sweep_pointer: llid_t;

  -- LLIDs whose request waits for an output credit, and the LLID the
  -- round-robin finder starts from
  marked: array [llid_t] of boolean;
  finder_start: llid_t;

  -- DBA inputs and output
  control: array [0..CONTROL_DEPTH-1] of control_t;
  control_count: 0..CONTROL_DEPTH;
  report_in: report_t;
  completion: array [0..COMPLETION_DEPTH-1] of completion_t;
  completion_count: 0..COMPLETION_DEPTH;
  refund_in: refund_t;
  output: array [0..OUTPUT_DEPTH-1] of grant_t;
  output_count: 0..OUTPUT_DEPTH;

  -- Output credits, taken at the decision and given back when the timeline
  -- takes the grant or the split output drops it
  credits: 0..OUTPUT_DEPTH;

  -- Grant in the split in the cycle after its write, dropped there when the
  -- write found its epoch retired
  split: grant_t;
  split_voided: boolean;

  -- From the sweep's issue until its decision makes no grant, the timeline
  -- takes the poll or the split output drops it
  poll_in_path: boolean;

  -- Registration flops, timeline, GATE builder, burst monitor and ONUs
  registered: array [llid_t] of boolean;
  epoch_flop: array [llid_t] of epoch_t;
  list: array [0..LIST_DEPTH-1] of entry_t;
  list_count: 0..LIST_DEPTH;
  report_due: array [llid_t] of epoch_t;

  -- Newest nonzero REPORT of the current epoch that reached the DBA and is
  -- not yet served. The copy that carries it is marked owed.
  owed: array [llid_t] of boolean;

-- Helpers

function NextEpoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCH_MOD;
end;

function SlotBusy(s: slot_t): boolean;
begin
  return !isundefined(slot[s].kind);
end;

function InFlight(l: llid_t): boolean;
begin
  for s: slot_t do
    if SlotBusy(s) & slot[s].llid = l then
      return true;
    end;
  end;
  return false;
end;

-- An operation on the LLID that writes after a new one issued now would
-- read. The issue operation also waits for the one whose decision may
-- still change the mark it was chosen by.
function Hazard(l: llid_t; kind: op_kind_t): boolean;
begin
  for s: slot_t do
    if SlotBusy(s) & slot[s].llid = l then
      if slot[s].age + READ_AGE < WRITE_AGE then
        return true;
      end;
      if ISSUE_WAITS_FOR_DECISION & kind = ISSUE then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Operations before their decision that may still take a credit
function GrantCapableInFlight(): 0..SLOT_COUNT;
var n: 0..SLOT_COUNT;
begin
  n := 0;
  for s: slot_t do
    if SlotBusy(s) & slot[s].age < DECIDE_AGE & slot[s].kind != ACTIVATE
       & slot[s].kind != DEREGISTER & slot[s].kind != REFUND then
      n := n + 1;
    end;
  end;
  return n;
end;

function Decided(s: slot_t): boolean;
begin
  return SlotBusy(s) & slot[s].age >= DECIDE_AGE;
end;

function GrantsBeforeOutput(): 0..SLOT_COUNT + 1;
var n: 0..SLOT_COUNT + 1;
begin
  n := 0;
  for s: slot_t do
    if Decided(s) & slot[s].granted then
      n := n + 1;
    end;
  end;
  if !isundefined(split.llid) then
    n := n + 1;
  end;
  return n;
end;

-- A request kept in the context with nothing in service waits for a credit
function Waiting(l: llid_t): boolean;
begin
  return ram[l].active & ram[l].pending_valid & !ram[l].in_service;
end;

-- Credits left for the issue operation and the sweep beyond those that
-- operations in flight may still take
function SpareCredit(): boolean;
begin
  if CREDIT_COUNTS_IN_FLIGHT then
    return credits > GrantCapableInFlight();
  else
    return credits > 0;
  end;
end;

function AnyMarked(): boolean;
begin
  return exists l: llid_t do marked[l] end;
end;

-- First marked LLID in round-robin order
function FirstMarked(): llid_t;
var l: llid_t;
begin
  l := finder_start;
  for i: llid_t do
    if marked[l] then
      return l;
    end;
    l := (l + 1) % LLID_COUNT;
  end;
  error "no marked LLID";
end;

-- A poll grant between its decision and the timeline
function PollGranted(): boolean;
begin
  for s: slot_t do
    if Decided(s) & slot[s].granted & slot[s].poll then
      return true;
    end;
  end;
  if !isundefined(split.llid) & !split_voided & split.poll then
    return true;
  end;
  for i: 0..OUTPUT_DEPTH-1 do
    if i < output_count & output[i].poll then
      return true;
    end;
  end;
  return false;
end;

function CurrentGrant(l: llid_t; e: epoch_t): boolean;
begin
  return registered[l] & epoch_flop[l] = e;
end;

-- Grants of one LLID and epoch that are issued and whose completion the
-- DBA has not yet taken.
function LiveGrants(l: llid_t; e: epoch_t): 0..8;
var n: 0..8;
begin
  n := 0;
  for i: 0..OUTPUT_DEPTH-1 do
    if i < output_count & output[i].llid = l & output[i].epoch = e then
      n := n + 1;
    end;
  end;
  for i: 0..LIST_DEPTH-1 do
    if i < list_count & list[i].llid = l & list[i].epoch = e then
      n := n + 1;
    end;
  end;
  for i: 0..COMPLETION_DEPTH-1 do
    if i < completion_count & completion[i].llid = l & completion[i].epoch = e then
      n := n + 1;
    end;
  end;
  for s: slot_t do
    if SlotBusy(s) & slot[s].llid = l & !isundefined(slot[s].epoch) & slot[s].epoch = e
       & ((slot[s].kind = COMPLETION & slot[s].age < DECIDE_AGE)
          | (Decided(s) & slot[s].granted)) then
      n := n + 1;
    end;
  end;
  if !isundefined(split.llid) & split.llid = l & split.epoch = e then
    n := n + 1;
  end;
  return n;
end;

-- True while the context or anything in flight still carries epoch e of
-- LLID l. Activation waits on it, which stands for the time an epoch takes
-- to wrap.
function EpochInUse(l: llid_t; e: epoch_t): boolean;
begin
  if (REUSE_WAITS_FOR_CONTEXT & ram[l].epoch = e) | LiveGrants(l, e) > 0 then
    return true;
  end;
  for i: 0..CONTROL_DEPTH-1 do
    if i < control_count & control[i].llid = l & control[i].epoch = e then
      return true;
    end;
  end;
  if !isundefined(report_in.llid) & report_in.llid = l & report_in.epoch = e then
    return true;
  end;
  if !isundefined(report_due[l]) & report_due[l] = e then
    return true;
  end;
  if !isundefined(refund_in.llid) & refund_in.llid = l & refund_in.epoch = e then
    return true;
  end;
  for s: slot_t do
    if SlotBusy(s) & slot[s].llid = l & !isundefined(slot[s].epoch) & slot[s].epoch = e then
      return true;
    end;
  end;
  return false;
end;

function ReportHeld(l: llid_t): boolean;
begin
  if !isundefined(report_in.llid) & report_in.llid = l & report_in.owed then
    return true;
  end;
  for s: slot_t do
    if SlotBusy(s) & slot[s].kind = REPORT & slot[s].llid = l & slot[s].owed then
      return true;
    end;
  end;
  return ram[l].pending_valid & ram[l].pending_owed;
end;

procedure ClearOwed(l: llid_t);
begin
  owed[l] := false;
  if !isundefined(report_in.llid) & report_in.llid = l then
    report_in.owed := false;
  end;
  for s: slot_t do
    if SlotBusy(s) & slot[s].kind = REPORT & slot[s].llid = l then
      slot[s].owed := false;
    end;
  end;
  if ram[l].pending_valid then
    ram[l].pending_owed := false;
  end;
end;

procedure PushCompletion(l: llid_t; e: epoch_t; t: tag_t);
begin
  assert completion_count < COMPLETION_DEPTH "completion FIFO overflow";
  completion[completion_count].llid := l;
  completion[completion_count].epoch := e;
  completion[completion_count].tag := t;
  completion_count := completion_count + 1;
end;

procedure RemoveEntry(i: 0..LIST_DEPTH-1);
begin
  for k: 0..LIST_DEPTH-1 do
    if k >= i & k + 1 < LIST_DEPTH then
      list[k] := list[k+1];
    end;
  end;
  undefine list[LIST_DEPTH-1];
  list_count := list_count - 1;
end;

-- Decision stage
-- The decision looks at registration's active and epoch flops through the
-- look-up it shares with the write. A grant takes an output credit here, and
-- without one a dynamic request stays in the context as a waiting request.

procedure ClearPending(l: llid_t);
begin
  ram[l].pending_valid := false;
  undefine ram[l].pending_nonzero;
  undefine ram[l].pending_owed;
end;

procedure Decide(s: slot_t; elapsed: boolean);
var l: llid_t;
    op: operation_t;
    live: boolean;
    wanted: boolean;
    poll: boolean;
    carried: boolean;
begin
  op := slot[s];
  l := op.llid;
  live := CurrentGrant(l, ram[l].epoch);
  wanted := false;
  poll := false;
  carried := false;

  switch op.kind
    case ACTIVATE:
      ram[l].active := true;
      ram[l].epoch := op.epoch;
      ram[l].in_service := false;
      ram[l].tag := 0;
      ClearPending(l);

    case DEREGISTER:
      ram[l].active := false;
      ram[l].epoch := op.epoch;
      ram[l].in_service := false;
      undefine ram[l].tag;
      ClearPending(l);

    case REPORT:
      if !ram[l].active | ram[l].epoch != op.epoch | !live then
        assert !op.owed "current REPORT dropped";
        cover "stale REPORT dropped" true;
        cover "REPORT dropped for an epoch registration has retired"
          ram[l].active & ram[l].epoch = op.epoch;
      elsif ram[l].in_service then
        cover "REPORT held as pending" true;
        cover "pending request replaced by a newer REPORT" ram[l].pending_valid;
        ram[l].pending_valid := true;
        ram[l].pending_nonzero := op.nonzero;
        ram[l].pending_owed := op.owed;
      else
        cover "waiting request replaced by a newer REPORT" LLID_COUNT = 1 | ram[l].pending_valid;
        cover "zero-byte REPORT issues no grant" !op.nonzero;
        ClearPending(l);
        wanted := op.nonzero;
        carried := op.owed;
      end;

    case COMPLETION:
      if ram[l].active & ram[l].epoch = op.epoch then
        assert ram[l].in_service & ram[l].tag = op.tag "second completion for one grant";
      end;
      if ram[l].active & ram[l].epoch = op.epoch & ram[l].in_service & ram[l].tag = op.tag then
        ram[l].in_service := false;
        if ram[l].pending_valid then
          cover "completion serves pending request" ram[l].pending_nonzero;
          wanted := ram[l].pending_nonzero & live;
          carried := ram[l].pending_owed;
          ClearPending(l);
        end;
      else
        cover "stale completion dropped" true;
      end;

    case REFUND:
      -- The buckets are not modelled, so a refund only takes its slot

    case ISSUE:
      assert Waiting(l) & ram[l].pending_nonzero "issue operation found nothing waiting";
      assert credits > 0 "low-priority operation found no output credit";
      wanted := live;
      carried := ram[l].pending_owed;
      ClearPending(l);

    case SWEEP:
      assert credits > 0 "low-priority operation found no output credit";
      if ram[l].active then
        wanted := elapsed & !ram[l].in_service & !ram[l].pending_valid & live;
        poll := true;
      end;
      if !wanted then
        poll_in_path := false;
      end;
  end;

  -- One LLID never finds the queue full here, so the cover only counts
  -- with two
  cover "grant waits for an output credit" LLID_COUNT = 1 | (wanted & credits = 0);
  if wanted & credits > 0 then
    assert !poll | !PollGranted() "second poll grant in the path";
    cover "poll grant issued" poll;
    credits := credits - 1;
    ram[l].in_service := true;
    ram[l].tag := (ram[l].tag + 1) % TAG_MOD;
    slot[s].granted := true;
    slot[s].poll := poll;
    slot[s].epoch := ram[l].epoch;
    slot[s].tag := ram[l].tag;
    if carried then
      owed[l] := false;
    end;
  elsif wanted & !poll then
    ram[l].pending_valid := true;
    ram[l].pending_nonzero := true;
    ram[l].pending_owed := carried;
  end;

  -- The decision marks or clears the LLID in the flop vector
  if MARK_WAITING | !Waiting(l) then
    marked[l] := Waiting(l);
  end;
end;

-- Write stage
-- The write looks at registration's flops again. If the epoch is gone, the
-- word is stored without the grant and the split output drops the grant in
-- the next cycle. The Deregister that follows clears the rest.

procedure WriteBack(s: slot_t);
var l: llid_t;
    op: operation_t;
    voided: boolean;
begin
  op := slot[s];
  l := op.llid;
  assert !op.stale_read "context written from a stale read";

  if op.granted then
    assert isundefined(split.llid) "split busy at a write";
    voided := CHECK_EPOCH_AT_PUSH & !CurrentGrant(l, op.epoch);
    assert voided | CurrentGrant(l, op.epoch) "grant issued for a stale epoch";
    if voided then
      ram[l].in_service := false;
      ram[l].tag := (ram[l].tag + TAG_MOD - 1) % TAG_MOD;
    end;
    split.llid := l;
    split.epoch := op.epoch;
    split.tag := op.tag;
    split.poll := op.poll;
    split_voided := voided;
  end;

  undefine slot[s];
  for k: slot_t do
    if SlotBusy(k) & slot[k].llid = l & slot[k].age >= READ_AGE then
      slot[k].stale_read := true;
    end;
  end;
end;

-- Split output, one cycle after the write
procedure SplitOutput();
begin
  if !isundefined(split.llid) then
    if split_voided then
      cover "grant withdrawn at the split output" true;
      credits := credits + 1;
      if split.poll then
        poll_in_path := false;
      end;
    else
      assert output_count < OUTPUT_DEPTH "output queue overflow";
      output[output_count] := split;
      output_count := output_count + 1;
    end;
    undefine split;
    undefine split_voided;
  end;
end;

-- Issue stage

function SelectedLlid(): llid_t;
begin
  if control_count > 0 then
    return control[0].llid;
  elsif !isundefined(report_in.llid) then
    return report_in.llid;
  elsif completion_count > 0 then
    return completion[0].llid;
  elsif !isundefined(refund_in.llid) then
    return refund_in.llid;
  elsif AnyMarked() & SpareCredit() then
    return FirstMarked();
  else
    return sweep_pointer;
  end;
end;

function SelectedKind(): op_kind_t;
begin
  if control_count > 0 then
    return control[0].kind;
  elsif !isundefined(report_in.llid) then
    return REPORT;
  elsif completion_count > 0 then
    return COMPLETION;
  elsif !isundefined(refund_in.llid) then
    return REFUND;
  elsif AnyMarked() & SpareCredit() then
    return ISSUE;
  else
    return SWEEP;
  end;
end;

function FreeSlot(): slot_t;
begin
  for s: slot_t do
    if !SlotBusy(s) then
      return s;
    end;
  end;
  error "no free pipeline slot";
end;

procedure Issue(kind: op_kind_t; l: llid_t);
var s: slot_t;
begin
  s := FreeSlot();
  undefine slot[s];
  slot[s].kind := kind;
  slot[s].llid := l;
  slot[s].age := 0;
  slot[s].stale_read := false;
  slot[s].granted := false;

  switch kind
    case ACTIVATE, DEREGISTER:
      slot[s].epoch := control[0].epoch;
      for i: 0..CONTROL_DEPTH-1 do
        if i + 1 < CONTROL_DEPTH then
          control[i] := control[i+1];
        end;
      end;
      undefine control[CONTROL_DEPTH-1];
      control_count := control_count - 1;
    case REPORT:
      slot[s].epoch := report_in.epoch;
      slot[s].nonzero := report_in.nonzero;
      slot[s].owed := report_in.owed;
      undefine report_in;
    case COMPLETION:
      slot[s].epoch := completion[0].epoch;
      slot[s].tag := completion[0].tag;
      for i: 0..COMPLETION_DEPTH-1 do
        if i + 1 < COMPLETION_DEPTH then
          completion[i] := completion[i+1];
        end;
      end;
      undefine completion[COMPLETION_DEPTH-1];
      completion_count := completion_count - 1;
    case REFUND:
      slot[s].epoch := refund_in.epoch;
      undefine refund_in;
    case ISSUE:
      marked[slot[s].llid] := false;
      finder_start := (slot[s].llid + 1) % LLID_COUNT;
    case SWEEP:
      sweep_pointer := (sweep_pointer + 1) % LLID_COUNT;
      poll_in_path := true;
  end;
end;

-- An operation is selected by fixed priority. When it cannot issue, the
-- slot is lost and nothing of lower priority goes ahead of it. Only the
-- issue operation and the sweep look at the output credits.
function CanIssue(): boolean;
var kind: op_kind_t;
begin
  kind := SelectedKind();
  if ISSUE_ON_EVEN_CYCLES & odd_cycle then
    return false;
  end;
  if issued_last_cycle then
    return false;
  end;
  if Hazard(SelectedLlid(), kind) then
    return false;
  end;
  if kind = SWEEP & ((ONE_SWEEP_IN_FLIGHT & poll_in_path) | !SpareCredit()) then
    return false;
  end;
  return true;
end;

startstate
  for l: llid_t do
    undefine ram[l];
    undefine report_due[l];
    owed[l] := false;
    ram[l].in_service := false;
    ram[l].pending_valid := false;
    if l < CHURN_COUNT then
      registered[l] := false;
      epoch_flop[l] := 0;
      ram[l].active := false;
      ram[l].epoch := 0;
    else
      registered[l] := true;
      epoch_flop[l] := 1;
      ram[l].active := true;
      ram[l].epoch := 1;
      ram[l].tag := 0;
    end;
  end;
  for s: slot_t do
    undefine slot[s];
  end;
  for l: llid_t do
    marked[l] := false;
  end;
  finder_start := 0;
  odd_cycle := false;
  issued_last_cycle := false;
  sweep_pointer := 0;
  undefine control;
  control_count := 0;
  undefine report_in;
  undefine completion;
  completion_count := 0;
  undefine refund_in;
  undefine output;
  output_count := 0;
  credits := OUTPUT_DEPTH;
  undefine split;
  undefine split_voided;
  poll_in_path := false;
  undefine list;
  list_count := 0;
end;

-- Clock

ruleset elapsed: boolean do
  rule "clock"
    !elapsed
    | exists s: slot_t do SlotBusy(s) & slot[s].kind = SWEEP & slot[s].age + 1 = DECIDE_AGE end
  ==>
  var wrote: boolean;
      read: boolean;
      issue: boolean;
      kind: op_kind_t;
      l: llid_t;
  begin
    -- The hazard check sees the operation that writes in this cycle as
    -- still in flight, and the selection sees the marks and credits of the
    -- writes before, so both are decided before the write stage.
    issue := CanIssue();
    kind := SelectedKind();
    l := SelectedLlid();
    cover "issue stalled by a same-LLID hazard"
      !issue & (!ISSUE_ON_EVEN_CYCLES | !odd_cycle)
      & SelectedKind() != SWEEP & Hazard(SelectedLlid(), SelectedKind());
    cover "issue next to the same LLID's decision"
      READ_AGE = 0 | (issue & InFlight(SelectedLlid()) & !Hazard(SelectedLlid(), SelectedKind()));
    assert issue | (ISSUE_ON_EVEN_CYCLES & odd_cycle) | issued_last_cycle
      | Hazard(SelectedLlid(), SelectedKind()) | SelectedKind() = SWEEP
      "request held for output room";
    cover "REPORT issued with the output queue full"
      issue & SelectedKind() = REPORT & credits = 0;
    cover "issue operation serves a waiting request"
      LLID_COUNT = 1 | (issue & SelectedKind() = ISSUE);

    for s: slot_t do
      if SlotBusy(s) then
        slot[s].age := slot[s].age + 1;
      end;
    end;

    -- split output of the last write, then the decision and the write
    SplitOutput();
    for s: slot_t do
      if SlotBusy(s) & slot[s].age = DECIDE_AGE then
        Decide(s, elapsed);
      end;
    end;
    wrote := false;
    for s: slot_t do
      if SlotBusy(s) & slot[s].age = WRITE_AGE then
        assert !wrote "two writes in one cycle";
        wrote := true;
        WriteBack(s);
      end;
    end;

    -- keep the older operation in slot 0
    for s: slot_t do
      if s + 1 < SLOT_COUNT & !SlotBusy(s) & SlotBusy(s+1) then
        slot[s] := slot[s+1];
        undefine slot[s+1];
      end;
    end;

    -- issue stage
    if issue then
      Issue(kind, l);
    end;

    -- RAM read, READ_AGE cycles after the issue (in the issue cycle when 0)
    read := exists s: slot_t do SlotBusy(s) & slot[s].age = READ_AGE end;
    assert !(wrote & read) "context RAM read and write in one cycle";

    if !ISSUE_ON_EVEN_CYCLES then
      issued_last_cycle := issue;
    end;
    odd_cycle := !odd_cycle;
  end;
end;

-- Registration

ruleset l: llid_t do

  rule "registration activates LLID"
    l < CHURN_COUNT & !registered[l] & control_count < CONTROL_DEPTH
    & !EpochInUse(l, NextEpoch(epoch_flop[l]))
  ==>
    registered[l] := true;
    epoch_flop[l] := NextEpoch(epoch_flop[l]);
    control[control_count].kind := ACTIVATE;
    control[control_count].llid := l;
    control[control_count].epoch := epoch_flop[l];
    control_count := control_count + 1;
  end;

  rule "registration deregisters LLID"
    l < CHURN_COUNT & registered[l] & control_count < CONTROL_DEPTH
    & !EpochInUse(l, NextEpoch(epoch_flop[l]))
  ==>
    registered[l] := false;
    epoch_flop[l] := NextEpoch(epoch_flop[l]);
    control[control_count].kind := DEREGISTER;
    control[control_count].llid := l;
    control[control_count].epoch := epoch_flop[l];
    control_count := control_count + 1;
    ClearOwed(l);
  end;

  -- ONU REPORT reaches the DBA input, or is lost on the way

  ruleset nonzero: boolean do
    rule "REPORT arrives"
      !isundefined(report_due[l]) & isundefined(report_in.llid)
    ==>
    var current: boolean;
    begin
      current := CurrentGrant(l, report_due[l]);
      if current then
        ClearOwed(l);
      end;
      report_in.llid := l;
      report_in.epoch := report_due[l];
      report_in.nonzero := nonzero;
      report_in.owed := current & nonzero;
      owed[l] := owed[l] | (current & nonzero);
      undefine report_due[l];
    end;
  end;

  rule "REPORT lost upstream"
    !isundefined(report_due[l])
  ==>
    undefine report_due[l];
  end;

end;

-- Timeline

-- A dynamic grant trimmed at its placement returns the bytes it lost. Only
-- the one-LLID run trims, to keep the two-LLID run inside its time limit.

ruleset trimmed: boolean do
  rule "timeline places grant"
    output_count > 0 & list_count < LIST_DEPTH
    & (!trimmed | (LLID_COUNT = 1 & !output[0].poll & isundefined(refund_in.llid)))
  ==>
    list[list_count].llid := output[0].llid;
    list[list_count].epoch := output[0].epoch;
    list[list_count].tag := output[0].tag;
    list[list_count].poll := output[0].poll;
    list[list_count].moved := false;
    list[list_count].sent := false;
    list_count := list_count + 1;
    if trimmed then
      refund_in.llid := output[0].llid;
      refund_in.epoch := output[0].epoch;
    end;
    credits := credits + 1;
    if output[0].poll then
      poll_in_path := false;
    end;
    for i: 0..OUTPUT_DEPTH-1 do
      if i + 1 < OUTPUT_DEPTH then
        output[i] := output[i+1];
      end;
    end;
    undefine output[OUTPUT_DEPTH-1];
    output_count := output_count - 1;
  end;
end;

-- GATE builder and burst monitor

-- In the model the monitor waits for room in the completion FIFO. Bursts are
-- far apart compared with a DBA cycle, which an untimed environment cannot
-- show, so without the wait it would retire entries faster than any clock.

ruleset i: 0..LIST_DEPTH-1 do

  rule "GATE builder drops GATE for a stale epoch"
    i < list_count & completion_count < COMPLETION_DEPTH & !list[i].sent & !CurrentGrant(list[i].llid, list[i].epoch)
  ==>
    PushCompletion(list[i].llid, list[i].epoch, list[i].tag);
    RemoveEntry(i);
  end;

  rule "mux sends GATE"
    i < list_count & !list[i].sent & CurrentGrant(list[i].llid, list[i].epoch)
  ==>
    list[i].sent := true;
  end;

  -- The cancelled entry gives no completion and the re-placed entry keeps
  -- the tag. Moves are served first, so the list slot is reused at once.
  rule "GATE late, grant moved"
    MOVES & i < list_count & !list[i].sent & !list[i].moved
  ==>
  var moved: entry_t;
  begin
    moved := list[i];
    moved.moved := true;
    RemoveEntry(i);
    list[list_count] := moved;
    list_count := list_count + 1;
  end;

  rule "moved GATE late again, dropped"
    i < list_count & completion_count < COMPLETION_DEPTH & !list[i].sent & list[i].moved
  ==>
    PushCompletion(list[i].llid, list[i].epoch, list[i].tag);
    RemoveEntry(i);
  end;

end;

rule "burst starts"
  list_count > 0 & list[0].sent & completion_count < COMPLETION_DEPTH
==>
  cover "moved grant completes"
    !MOVES | (list[0].moved & CurrentGrant(list[0].llid, list[0].epoch));
  PushCompletion(list[0].llid, list[0].epoch, list[0].tag);
  if isundefined(report_due[list[0].llid]) then
    report_due[list[0].llid] := list[0].epoch;
  end;
  RemoveEntry(0);
end;

rule "burst missing"
  list_count > 0 & list[0].sent & completion_count < COMPLETION_DEPTH
==>
  PushCompletion(list[0].llid, list[0].epoch, list[0].tag);
  RemoveEntry(0);
end;

-- Properties

-- Refunds come only in the one-LLID run, so these covers count as reached
-- in the other
cover "refund in flight for the current epoch"
  LLID_COUNT > 1
  | exists s: slot_t do
      SlotBusy(s) & slot[s].kind = REFUND & ram[slot[s].llid].active
      & ram[slot[s].llid].epoch = slot[s].epoch
    end;

cover "refund in flight with another operation on its LLID"
  LLID_COUNT > 1
  | exists s: slot_t do exists k: slot_t do
      s != k & SlotBusy(s) & SlotBusy(k) & slot[s].kind = REFUND
      & slot[k].llid = slot[s].llid
    end end;

-- One LLID never has two operations in flight, so the cover only counts
-- with two.
cover "two operations in flight"
  LLID_COUNT = 1 | forall k: slot_t do SlotBusy(k) end;

invariant "output credits counted"
  credits + GrantsBeforeOutput() + output_count = OUTPUT_DEPTH;

invariant "at most one grant in service per LLID"
  forall l: llid_t do
    !registered[l] | LiveGrants(l, epoch_flop[l]) <= 1
  end;

invariant "ONU holds at most one dynamic grant"
  forall l: llid_t do
    !registered[l]
    | (forall i: 0..LIST_DEPTH-1 do forall k: 0..LIST_DEPTH-1 do
         i >= list_count | k >= list_count | i = k
         | !list[i].sent | !list[k].sent
         | list[i].llid != l | list[k].llid != l
         | list[i].epoch != epoch_flop[l] | list[k].epoch != epoch_flop[l]
       end end)
  end;

invariant "taken REPORT is held until served"
  forall l: llid_t do
    !owed[l] | ReportHeld(l)
  end;

invariant "pending request only with a grant in service or marked waiting"
  forall l: llid_t do
    InFlight(l) | !ram[l].pending_valid | ram[l].in_service | marked[l]
  end;

invariant "marked only while waiting"
  forall l: llid_t do
    InFlight(l) | !marked[l] | Waiting(l)
  end;

liveness "pipeline drains"
  control_count = 0 & isundefined(report_in.llid) & completion_count = 0
  & isundefined(refund_in.llid) & isundefined(split.llid)
  & output_count = 0 & list_count = 0
  & forall s: slot_t do !SlotBusy(s) end;

liveness "no request waits for a credit for ever"
  forall l: llid_t do
    !Waiting(l)
  end;

liveness "every registered LLID gets a grant"
  forall l: llid_t do
    registered[l]
    & exists i: 0..LIST_DEPTH-1 do
        i < list_count & list[i].llid = l & list[i].epoch = epoch_flop[l]
      end
  end;
