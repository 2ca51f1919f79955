-- Discovery, registration and LLID ownership, message level

-- The main run has one LLID and a 2-bit epoch, for the epoch wrap. The second
-- configuration has two LLIDs and a 1-bit epoch (see model/Makefile).
const
  ONU_COUNT: 2;
  LLID_COUNT: 1;
  EPOCH_MOD: 4;
  DS_DEPTH: 1;
  US_DEPTH: 1;
  REGISTER_DEPTH: 2;

  -- Switches for the counterexample runs, all true in the shipped model
  ONU_GATE_TIMEOUT: true;
  EPOCH_REUSE_WAITS: true;
  WINDOW_WAITS_FOR_REGISTER: true;

  -- False lets REGISTER deregister match on the LLID alone
  DEREGISTER_MATCHES_EPOCH: true;

type
  onu_t: scalarset(ONU_COUNT);
  llid_t: 0..LLID_COUNT-1;
  llid_search_t: 0..LLID_COUNT;
  epoch_t: 0..EPOCH_MOD-1;

  olt_state_t: enum { FREE, REGISTERING, ACTIVE };
  register_phase_t: enum { REGISTER_QUEUED, REGISTER_SENT, ACK_GRANTED };
  register_flag_t: enum { ACCEPT, REFUSE, DEREGISTER };
  onu_state_t: enum { DISCOVERY, REQUEST_SENT, WAIT_GATE, REGISTERED };
  ds_kind_t: enum { DISCOVERY_GATE, REGISTER, GATE };
  us_kind_t: enum { REGISTER_REQ, DEREGISTER_REQ, REGISTER_ACK, REGISTER_NACK, REPORT };

  -- Registration table and epoch flops
  olt_llid_t: record
    state: olt_state_t;
    epoch: epoch_t;
    phase: register_phase_t;
    mac: onu_t;
    gate_epoch: epoch_t;
  end;

  register_frame_t: record
    flag: register_flag_t;
    destination: onu_t;
    llid: llid_t;
    epoch: epoch_t;
  end;

  register_queue_t: record
    count: 0..REGISTER_DEPTH;
    frame: array [0..REGISTER_DEPTH-1] of register_frame_t;
  end;

  ds_frame_t: record
    kind: ds_kind_t;
    flag: register_flag_t;
    llid: llid_t;
    epoch: epoch_t;
  end;

  ds_queue_t: record
    count: 0..DS_DEPTH;
    frame: array [0..DS_DEPTH-1] of ds_frame_t;
  end;

  us_frame_t: record
    kind: us_kind_t;
    llid: llid_t;
    epoch: epoch_t;
  end;

  us_queue_t: record
    count: 0..US_DEPTH;
    frame: array [0..US_DEPTH-1] of us_frame_t;
  end;

  onu_record_t: record
    state: onu_state_t;
    llid: llid_t;
    epoch: epoch_t;
  end;

var
  olt: array [llid_t] of olt_llid_t;
  -- The request bit of a free LLID: the deregistering REGISTER it still owes
  request: array [llid_t] of boolean;
  register_queue: register_queue_t;
  window_open: boolean;
  onu: array [onu_t] of onu_record_t;
  downstream: array [onu_t] of ds_queue_t;
  upstream: array [onu_t] of us_queue_t;

-- Queue helpers

procedure PopDownstream(o: onu_t);
begin
  for i: 0..DS_DEPTH-1 do
    if i + 1 < DS_DEPTH then
      downstream[o].frame[i] := downstream[o].frame[i+1];
    end;
  end;
  undefine downstream[o].frame[DS_DEPTH-1];
  downstream[o].count := downstream[o].count - 1;
end;

procedure PushDownstream(o: onu_t; frame: ds_frame_t);
begin
  assert downstream[o].count < DS_DEPTH "downstream overflow";
  downstream[o].frame[downstream[o].count] := frame;
  downstream[o].count := downstream[o].count + 1;
end;

procedure PopUpstream(o: onu_t);
begin
  for i: 0..US_DEPTH-1 do
    if i + 1 < US_DEPTH then
      upstream[o].frame[i] := upstream[o].frame[i+1];
    end;
  end;
  undefine upstream[o].frame[US_DEPTH-1];
  upstream[o].count := upstream[o].count - 1;
end;

procedure SendUpstream(o: onu_t; kind: us_kind_t; l: llid_t; e: epoch_t);
var frame: us_frame_t;
begin
  assert upstream[o].count < US_DEPTH "upstream overflow";
  undefine frame;
  frame.kind := kind;
  if kind != REGISTER_REQ then
    frame.llid := l;
    frame.epoch := e;
  end;
  upstream[o].frame[upstream[o].count] := frame;
  upstream[o].count := upstream[o].count + 1;
end;

procedure QueueRegister(flag: register_flag_t; o: onu_t; l: llid_t; e: epoch_t);
var frame: register_frame_t;
begin
  assert register_queue.count < REGISTER_DEPTH "register queue overflow";
  undefine frame;
  frame.flag := flag;
  frame.destination := o;
  if flag != REFUSE then
    frame.llid := l;
    frame.epoch := e;
  end;
  register_queue.frame[register_queue.count] := frame;
  register_queue.count := register_queue.count + 1;
end;

procedure PopRegister();
begin
  for i: 0..REGISTER_DEPTH-1 do
    if i + 1 < REGISTER_DEPTH then
      register_queue.frame[i] := register_queue.frame[i+1];
    end;
  end;
  undefine register_queue.frame[REGISTER_DEPTH-1];
  register_queue.count := register_queue.count - 1;
end;

-- Predicates

function NextEpoch(e: epoch_t): epoch_t;
begin
  return (e + 1) % EPOCH_MOD;
end;

-- A deregistering REGISTER carries the LLID's new epoch and acts on the one
-- before it
function RetiredEpoch(e: epoch_t): epoch_t;
begin
  return (e + EPOCH_MOD - 1) % EPOCH_MOD;
end;

function Owed(l: llid_t): boolean;
begin
  return request[l];
end;

function OwedAny(): boolean;
begin
  return exists l: llid_t do Owed(l) end;
end;

function Holds(o: onu_t; l: llid_t; e: epoch_t): boolean;
begin
  return (onu[o].state = WAIT_GATE | onu[o].state = REGISTERED)
         & onu[o].llid = l & onu[o].epoch = e;
end;

function Current(l: llid_t; e: epoch_t): boolean;
begin
  return olt[l].epoch = e;
end;

function LowestFree(): llid_search_t;
begin
  for l: llid_t do
    if olt[l].state = FREE then
      return l;
    end;
  end;
  return LLID_COUNT;
end;

function RoomEverywhere(): boolean;
begin
  for o: onu_t do
    if downstream[o].count = DS_DEPTH then
      return false;
    end;
  end;
  return true;
end;

function RequestInFlight(): boolean;
begin
  for o: onu_t do
    for i: 0..US_DEPTH-1 do
      if i < upstream[o].count & upstream[o].frame[i].kind = REGISTER_REQ then
        return true;
      end;
    end;
  end;
  return false;
end;

function DiscoveryInFlight(): boolean;
begin
  for o: onu_t do
    for i: 0..DS_DEPTH-1 do
      if i < downstream[o].count & downstream[o].frame[i].kind = DISCOVERY_GATE then
        return true;
      end;
    end;
  end;
  return false;
end;

-- True while any ONU, frame or descriptor still carries the pair (l, e).
-- Allocation waits on it to stand for the timing that keeps an epoch from
-- wrapping while its old holder or its frames are still around.
function PairInUse(l: llid_t; e: epoch_t): boolean;
begin
  for o: onu_t do
    if Holds(o, l, e) then
      return true;
    end;
    for i: 0..DS_DEPTH-1 do
      if i < downstream[o].count & downstream[o].frame[i].kind != DISCOVERY_GATE
         & !isundefined(downstream[o].frame[i].llid)
         & downstream[o].frame[i].llid = l then
        if downstream[o].frame[i].kind = REGISTER & downstream[o].frame[i].flag = DEREGISTER then
          if RetiredEpoch(downstream[o].frame[i].epoch) = e then
            return true;
          end;
        elsif downstream[o].frame[i].epoch = e then
          return true;
        end;
      end;
    end;
    for i: 0..US_DEPTH-1 do
      if i < upstream[o].count & upstream[o].frame[i].kind != REGISTER_REQ
         & upstream[o].frame[i].llid = l & upstream[o].frame[i].epoch = e then
        return true;
      end;
    end;
  end;
  for i: 0..REGISTER_DEPTH-1 do
    if i < register_queue.count & register_queue.frame[i].llid = l then
      if register_queue.frame[i].flag = ACCEPT & register_queue.frame[i].epoch = e then
        return true;
      end;
      if register_queue.frame[i].flag = DEREGISTER
         & RetiredEpoch(register_queue.frame[i].epoch) = e then
        return true;
      end;
    end;
  end;
  if Owed(l) & RetiredEpoch(olt[l].epoch) = e then
    return true;
  end;
  return !isundefined(olt[l].gate_epoch) & olt[l].gate_epoch = e;
end;

function AgreedRegistered(o: onu_t): boolean;
begin
  return onu[o].state = REGISTERED
         & olt[onu[o].llid].state = ACTIVE
         & olt[onu[o].llid].epoch = onu[o].epoch
         & olt[onu[o].llid].mac = o;
end;

-- Deregistration
-- The LLID is freed with a new epoch at once, and its request bit stands for
-- the deregistering REGISTER, which is queued later from the LLID's word. The
-- word keeps the MAC until then. Nothing else can enter the REGISTER queue
-- while a REGISTER is owed, so when the queue has room and nothing else is
-- owed the REGISTER is queued here at once, which gives the same frames in
-- the same order with fewer states.

procedure Deregister(l: llid_t);
begin
  olt[l].state := FREE;
  olt[l].epoch := NextEpoch(olt[l].epoch);
  undefine olt[l].phase;
  if register_queue.count < REGISTER_DEPTH & !OwedAny() then
    QueueRegister(DEREGISTER, olt[l].mac, l, olt[l].epoch);
    undefine olt[l].mac;
  else
    cover "deregistering REGISTER owed" true;
    request[l] := true;
  end;
end;

procedure OnuToDiscovery(o: onu_t);
begin
  onu[o].state := DISCOVERY;
  undefine onu[o].llid;
  undefine onu[o].epoch;
end;

startstate
  for l: llid_t do
    undefine olt[l];
    olt[l].state := FREE;
    olt[l].epoch := 0;
    request[l] := false;
  end;
  undefine register_queue;
  register_queue.count := 0;
  window_open := false;
  for o: onu_t do
    undefine onu[o];
    onu[o].state := DISCOVERY;
    undefine downstream[o];
    downstream[o].count := 0;
    undefine upstream[o];
    upstream[o].count := 0;
  end;
end;

-- Discovery windows

-- A new window waits for every owed and queued REGISTER to go out. The
-- discovery GATE has priority in the mux and would pass it, and an ONU that
-- answers the new window before it hears the old REGISTER ends up with two
-- accepts. No REGISTER_REQ or discovery GATE of the last window is still on
-- the fiber.
rule "open discovery window"
  !window_open
  & (!WINDOW_WAITS_FOR_REGISTER | (register_queue.count = 0 & !OwedAny()))
  & !RequestInFlight() & !DiscoveryInFlight() & RoomEverywhere()
==>
var frame: ds_frame_t;
begin
  undefine frame;
  frame.kind := DISCOVERY_GATE;
  for o: onu_t do
    PushDownstream(o, frame);
  end;
  window_open := true;
end;

rule "close discovery window"
  window_open
==>
  window_open := false;
end;

-- Downstream mux

rule "mux sends REGISTER"
  register_queue.count > 0
  & downstream[register_queue.frame[0].destination].count < DS_DEPTH
==>
var frame: ds_frame_t;
    sent: register_frame_t;
begin
  sent := register_queue.frame[0];
  undefine frame;
  frame.kind := REGISTER;
  frame.flag := sent.flag;
  if sent.flag != REFUSE then
    frame.llid := sent.llid;
    frame.epoch := sent.epoch;
  end;
  PushDownstream(sent.destination, frame);
  PopRegister();

  if sent.flag = ACCEPT & olt[sent.llid].state = REGISTERING
     & Current(sent.llid, sent.epoch) & olt[sent.llid].phase = REGISTER_QUEUED then
    olt[sent.llid].phase := REGISTER_SENT;
  end;
end;

ruleset l: llid_t do

  rule "registration requests REGISTER_ACK grant"
    olt[l].state = REGISTERING & olt[l].phase = REGISTER_SENT
    & isundefined(olt[l].gate_epoch)
  ==>
    olt[l].gate_epoch := olt[l].epoch;
    olt[l].phase := ACK_GRANTED;
  end;

  rule "DBA grants active LLID"
    olt[l].state = ACTIVE & isundefined(olt[l].gate_epoch)
  ==>
    olt[l].gate_epoch := olt[l].epoch;
  end;

  rule "GATE builder drops stale GATE"
    !isundefined(olt[l].gate_epoch)
    & (!Current(l, olt[l].gate_epoch) | olt[l].state = FREE)
  ==>
    cover "GATE builder drops stale GATE" true;
    undefine olt[l].gate_epoch;
  end;

  -- Only the ONU the table names will act on a current GATE (checked below),
  -- so the copy the other ONU would filter out is left off the fiber.
  rule "mux sends GATE"
    !isundefined(olt[l].gate_epoch)
    & Current(l, olt[l].gate_epoch) & olt[l].state != FREE
    & downstream[olt[l].mac].count < DS_DEPTH
  ==>
  var frame: ds_frame_t;
  begin
    undefine frame;
    frame.kind := GATE;
    frame.llid := l;
    frame.epoch := olt[l].gate_epoch;
    PushDownstream(olt[l].mac, frame);
    undefine olt[l].gate_epoch;
  end;

  -- Software command, watchdog, drift alarm and ACK timeout take this step.
  -- A nack and a deregister REGISTER_REQ take it on receipt. In the RTL a
  -- software command sets the LLID's request bit and is served later, which
  -- only delays a deregistration this rule can take at any time anyway.
  rule "OLT deregisters LLID"
    olt[l].state != FREE
  ==>
    Deregister(l);
  end;

  rule "registration queues owed REGISTER"
    Owed(l) & register_queue.count < REGISTER_DEPTH
  ==>
    QueueRegister(DEREGISTER, olt[l].mac, l, olt[l].epoch);
    request[l] := false;
    undefine olt[l].mac;
  end;

end;

-- OLT receives upstream MPCPDUs

ruleset o: onu_t do

  -- A REGISTER_REQ in a window that finds the REGISTER queue full is refused
  -- on the spot and sends nothing. Otherwise it waits for every owed REGISTER
  -- to be queued, since those still need their LLID's word, and with
  -- EPOCH_REUSE_WAITS while the pair it would hand out is still held or
  -- carried anywhere.
  rule "OLT takes REGISTER_REQ"
    upstream[o].count > 0 & upstream[o].frame[0].kind = REGISTER_REQ
    & (!window_open | register_queue.count = REGISTER_DEPTH
       | (!OwedAny()
          & (LowestFree() = LLID_COUNT | !EPOCH_REUSE_WAITS
             | !PairInUse(LowestFree(), NextEpoch(olt[LowestFree()].epoch)))))
  ==>
  var l: llid_search_t;
  begin
    PopUpstream(o);
    cover "REGISTER_REQ outside a window dropped" !window_open;
    cover "REGISTER_REQ refused with the REGISTER queue full"
      window_open & register_queue.count = REGISTER_DEPTH;
    if window_open & register_queue.count < REGISTER_DEPTH then
      l := LowestFree();
      if l = LLID_COUNT then
        cover "REGISTER refused, no free LLID" true;
        QueueRegister(REFUSE, o, 0, 0);
      else
        -- A 1-bit epoch gives every allocation the same one, so the cover
        -- only counts with a wider epoch
        cover "LLID reused while an ONU still holds an older epoch"
          EPOCH_MOD < 4
          | exists k: onu_t do
            (onu[k].state = WAIT_GATE | onu[k].state = REGISTERED) & onu[k].llid = l
          end;
        olt[l].state := REGISTERING;
        olt[l].epoch := NextEpoch(olt[l].epoch);
        olt[l].phase := REGISTER_QUEUED;
        olt[l].mac := o;
        QueueRegister(ACCEPT, o, l, olt[l].epoch);
      end;
    end;
  end;

  rule "OLT takes MPCPDU from LLID"
    upstream[o].count > 0 & upstream[o].frame[0].kind != REGISTER_REQ
  ==>
  var frame: us_frame_t;
      l: llid_t;
  begin
    frame := upstream[o].frame[0];
    l := frame.llid;
    PopUpstream(o);

    cover "stale MPCPDU dropped" !Current(l, frame.epoch);
    if Current(l, frame.epoch) then
      switch frame.kind
        case REGISTER_ACK:
          assert olt[l].state = REGISTERING & olt[l].phase = ACK_GRANTED "unexpected REGISTER_ACK";
          assert olt[l].mac = o "REGISTER_ACK from an ONU that does not own the LLID";
          olt[l].state := ACTIVE;
          undefine olt[l].phase;
        case REGISTER_NACK:
          assert olt[l].state = REGISTERING & olt[l].phase = ACK_GRANTED "unexpected REGISTER_ACK nack";
          assert olt[l].mac = o "nack from an ONU that does not own the LLID";
          cover "LLID deregistered by nack" true;
          Deregister(l);
        case REPORT:
          assert olt[l].state = ACTIVE "unexpected REPORT";
          assert olt[l].mac = o "REPORT from an ONU that does not own the LLID";
        case DEREGISTER_REQ:
          assert olt[l].state = ACTIVE "unexpected deregister REGISTER_REQ";
          assert olt[l].mac = o "deregister request from an ONU that does not own the LLID";
          cover "LLID deregistered at the ONU's request" true;
          Deregister(l);
      end;
    end;
  end;

  -- ONU receives downstream frames

  rule "ONU answers discovery GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = DISCOVERY_GATE
    & (onu[o].state = DISCOVERY | onu[o].state = REQUEST_SENT)
    & upstream[o].count < US_DEPTH
  ==>
    PopDownstream(o);
    SendUpstream(o, REGISTER_REQ, 0, 0);
    onu[o].state := REQUEST_SENT;
  end;

  rule "ONU skips discovery GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = DISCOVERY_GATE
  ==>
    PopDownstream(o);
  end;

  rule "ONU takes REGISTER"
    downstream[o].count > 0 & downstream[o].frame[0].kind = REGISTER
  ==>
  var frame: ds_frame_t;
  begin
    frame := downstream[o].frame[0];
    PopDownstream(o);
    switch frame.flag
      case ACCEPT:
        assert onu[o].state = DISCOVERY | onu[o].state = REQUEST_SENT "REGISTER accept while holding an LLID";
        cover "REGISTER accept ignored after restart" onu[o].state = DISCOVERY;
        if onu[o].state = REQUEST_SENT then
          onu[o].state := WAIT_GATE;
          onu[o].llid := frame.llid;
          onu[o].epoch := frame.epoch;
        end;
      case REFUSE:
        assert onu[o].state = DISCOVERY | onu[o].state = REQUEST_SENT "REGISTER refusal while holding an LLID";
        if onu[o].state = REQUEST_SENT then
          OnuToDiscovery(o);
        end;
      case DEREGISTER:
        cover "ONU deregistered by REGISTER" Holds(o, frame.llid, RetiredEpoch(frame.epoch));
        if Holds(o, frame.llid, RetiredEpoch(frame.epoch))
           | (!DEREGISTER_MATCHES_EPOCH & !isundefined(onu[o].llid) & onu[o].llid = frame.llid) then
          OnuToDiscovery(o);
        end;
    end;
  end;

  rule "ONU ignores GATE for another LLID or epoch"
    downstream[o].count > 0 & downstream[o].frame[0].kind = GATE
    & !Holds(o, downstream[o].frame[0].llid, downstream[o].frame[0].epoch)
  ==>
    PopDownstream(o);
  end;

  rule "ONU acknowledges in its GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = GATE
    & Holds(o, downstream[o].frame[0].llid, downstream[o].frame[0].epoch)
    & onu[o].state = WAIT_GATE & upstream[o].count < US_DEPTH
  ==>
    PopDownstream(o);
    SendUpstream(o, REGISTER_ACK, onu[o].llid, onu[o].epoch);
    onu[o].state := REGISTERED;
  end;

  rule "ONU refuses in its GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = GATE
    & Holds(o, downstream[o].frame[0].llid, downstream[o].frame[0].epoch)
    & onu[o].state = WAIT_GATE & upstream[o].count < US_DEPTH
  ==>
    PopDownstream(o);
    SendUpstream(o, REGISTER_NACK, onu[o].llid, onu[o].epoch);
    OnuToDiscovery(o);
  end;

  rule "ONU reports in its GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = GATE
    & Holds(o, downstream[o].frame[0].llid, downstream[o].frame[0].epoch)
    & onu[o].state = REGISTERED & upstream[o].count < US_DEPTH
  ==>
    PopDownstream(o);
    SendUpstream(o, REPORT, onu[o].llid, onu[o].epoch);
  end;

  rule "ONU asks to deregister in its GATE"
    downstream[o].count > 0 & downstream[o].frame[0].kind = GATE
    & Holds(o, downstream[o].frame[0].llid, downstream[o].frame[0].epoch)
    & onu[o].state = REGISTERED & upstream[o].count < US_DEPTH
  ==>
    PopDownstream(o);
    SendUpstream(o, DEREGISTER_REQ, onu[o].llid, onu[o].epoch);
    OnuToDiscovery(o);
  end;

  -- ONU timers and restart

  rule "ONU GATE timeout"
    ONU_GATE_TIMEOUT & (onu[o].state = WAIT_GATE | onu[o].state = REGISTERED)
  ==>
    OnuToDiscovery(o);
  end;

  rule "ONU restarts before REGISTER"
    onu[o].state = REQUEST_SENT
  ==>
    OnuToDiscovery(o);
  end;

  -- Fiber losses

  rule "downstream frame lost"
    downstream[o].count > 0
  ==>
    PopDownstream(o);
  end;

  rule "upstream frame lost"
    upstream[o].count > 0
  ==>
    PopUpstream(o);
  end;

end;

ruleset a: onu_t; b: onu_t do
  rule "REGISTER_REQs collide"
    a != b
    & upstream[a].count > 0 & upstream[a].frame[0].kind = REGISTER_REQ
    & upstream[b].count > 0 & upstream[b].frame[0].kind = REGISTER_REQ
  ==>
    cover "REGISTER_REQs collided" true;
    PopUpstream(a);
    PopUpstream(b);
  end;
end;

-- Properties

invariant "at most one ONU acts on an LLID and epoch"
  forall a: onu_t do forall b: onu_t do
    a = b
    | !(onu[a].state = WAIT_GATE | onu[a].state = REGISTERED)
    | !(onu[b].state = WAIT_GATE | onu[b].state = REGISTERED)
    | onu[a].llid != onu[b].llid | onu[a].epoch != onu[b].epoch
  end end;

invariant "OLT table agrees with the acting ONU"
  forall o: onu_t do
    !(onu[o].state = WAIT_GATE | onu[o].state = REGISTERED)
    | !Current(onu[o].llid, onu[o].epoch)
    | (olt[onu[o].llid].state != FREE & olt[onu[o].llid].mac = o)
  end;

invariant "an active LLID's ONU has acknowledged"
  forall l: llid_t do
    olt[l].state != ACTIVE
    | !Holds(olt[l].mac, l, olt[l].epoch)
    | onu[olt[l].mac].state = REGISTERED
  end;

invariant "no GATE on the fiber for a free LLID at its current epoch"
  forall o: onu_t do forall i: 0..DS_DEPTH-1 do
    i >= downstream[o].count
    | downstream[o].frame[i].kind != GATE
    | !Current(downstream[o].frame[i].llid, downstream[o].frame[i].epoch)
    | olt[downstream[o].frame[i].llid].state != FREE
  end end;

cover "ONU holds an epoch the OLT has retired"
  exists o: onu_t do
    (onu[o].state = WAIT_GATE | onu[o].state = REGISTERED) & !Current(onu[o].llid, onu[o].epoch)
  end;

-- With one LLID only one ONU can be registered at a time, so that run asks
-- for some ONU, and the cover only counts with two LLIDs
cover "both ONUs registered"
  LLID_COUNT = 1 | forall o: onu_t do AgreedRegistered(o) end;

liveness "every ONU can get back to registered"
  (LLID_COUNT = 1 & exists o: onu_t do AgreedRegistered(o) end)
  | forall o: onu_t do AgreedRegistered(o) end;
