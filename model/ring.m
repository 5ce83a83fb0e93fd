-- Ring protocol messages: manager M (station 0) and clients C1, C2 in the ring M-C1-C2-M

const
  Threshold: 2;
  Repeats: 1;
  OldAge: 2;
  MaxLinkEvents: 1;
  MaxFaults: 1;
  DataFrames: 1;

  -- Deliberate faults for showing the counterexamples. Every one must be
  -- false for the protocol as specified.
  FaultAnyChangeReleases: false;
  FaultNoTestRelease: false;
  FaultNoProbe: false;
  FaultProbeNotUrgent: false;
  FaultProbeEqualSeq: false;
  FaultNoPurge: false;
  FaultLateWindow: false;
  FaultRelayDropsNewTest: false;
  FaultAcceptStaleReports: false;
  FaultAnyChangeStopsReports: false;
  FaultTestCarryNoFlush: false;
  FaultSharedControlSlots: false;
  FaultOneWayStaysShut: false;
  FaultLinkUpOneWay: false;
  FaultNoReReport: false;
  FaultWindowNeedsRelay: false;
  FaultFiniteLinkUp: false;
  FaultNoFreshCheck: false;
  FaultSharedCountOnly: false;
  FaultReturnForwarding: false;

type
  Station: 0..2;
  Client: 1..2;
  Port: 0..1;
  Link: 0..2;
  Seq: 0..OldAge;
  Count: 0..Threshold;
  Pending: 0..Repeats;

  Kind: enum { Test, Change, LinkDown, LinkUp };
  PortState: enum { Disabled, Blocking, Forwarding };
  Mode: enum { Closed, OneWay, Open };
  Comeback: enum { Steady, Waiting, Armed };

  -- test: tseq, cseq, open
  -- change: cseq, open, round (release only)
  -- link reports: origin, concerned, tseq (last test seen at the event)
  Frame: record
    kind: Kind;
    open: boolean;
    tseq: Seq;
    cseq: Seq;
    round: Seq;
    origin: Client;
    concerned: Port;
  end;

  -- One direction of a link, queue and wire together. The data copy may be
  -- overtaken by control frames but not overtake those queued before it.
  Channel: record
    ctl: array[0..1] of Frame;
    len: 0..2;
    data: boolean;
    ahead: 0..2;
  end;

var
  port: array[Station] of array[Port] of PortState;
  chan: array[Station] of array[Port] of Channel;
  faulty: array[Station] of array[Port] of boolean;
  linkUp: array[Link] of boolean;
  faults: 0..MaxFaults;
  events: 0..MaxLinkEvents;

  -- manager
  mode: Mode;
  returned: array[Port] of boolean;
  missDir: array[Port] of Count;
  missAll: Count;
  urgent: boolean;
  fresh: boolean;
  probe: boolean;
  probeWanted: boolean;
  closeRound: Seq;
  changeRound: Seq;
  changePend: array[Port] of Pending;
  window: array[Port] of boolean;
  back: array[Port] of Comeback;
  downEnd: array[Link] of array[Port] of boolean;

  -- clients
  held: array[Client] of array[Port] of boolean;
  notedTest: array[Client] of array[Port] of Seq;
  notedChange: array[Client] of array[Port] of Seq;
  lastTest: array[Client] of Seq;
  lastChange: array[Client] of Seq;
  downPend: array[Client] of array[Port] of Pending;
  downTest: array[Client] of array[Port] of Seq;
  downChange: array[Client] of array[Port] of Seq;
  upPend: array[Client] of array[Port] of Pending;

  -- the flooded data frame and its source address in each table
  injected: boolean;
  source: Station;
  got: array[Station] of boolean;
  learned: array[Station] of Port;

-- ring wiring

function PeerStation(st: Station; p: Port): Station;
begin
  if p = 0 then return (st + 1) % 3; else return (st + 2) % 3; end;
end;

function LinkOf(st: Station; p: Port): Link;
begin
  if p = 0 then return st; else return (st + 2) % 3; end;
end;

-- Sequence numbers are kept as ages: 0 is the current round or change, and
-- OldAge stands for anything older than OldAge - 1. Two OldAge values are
-- not ordered, which only ever keeps a port held.
function Newer(a: Seq; b: Seq): boolean;
begin
  return a < b;
end;

procedure Older(var a: Seq);
begin
  if !isundefined(a) then
    if a < OldAge then a := a + 1; end;
  end;
end;

procedure AgeRounds();
begin
  for st: Station do
    for p: Port do
      for i: 0..1 do
        if i < chan[st][p].len then
          Older(chan[st][p].ctl[i].tseq);
          Older(chan[st][p].ctl[i].round);
        end;
      end;
    end;
  end;
  for c: Client do
    Older(lastTest[c]);
    for p: Port do
      Older(notedTest[c][p]);
      Older(downTest[c][p]);
    end;
  end;
  Older(closeRound);
  Older(changeRound);
end;

procedure AgeChanges();
begin
  for st: Station do
    for p: Port do
      for i: 0..1 do
        if i < chan[st][p].len then Older(chan[st][p].ctl[i].cseq); end;
      end;
    end;
  end;
  for c: Client do
    Older(lastChange[c]);
    for p: Port do
      Older(notedChange[c][p]);
      Older(downChange[c][p]);
    end;
  end;
end;

-- channels

procedure Push(var c: Channel; f: Frame);
begin
  assert c.len < 2 "push into a full channel";
  c.ctl[c.len] := f;
  c.len := c.len + 1;
end;

procedure Pop(var c: Channel);
begin
  c.ctl[0] := c.ctl[1];
  undefine c.ctl[1];
  c.len := c.len - 1;
  if c.data & c.ahead > 0 then c.ahead := c.ahead - 1; end;
end;

function HasTest(c: Channel): boolean;
begin
  for i: 0..1 do
    if i < c.len & c.ctl[i].kind = Test then return true; end;
  end;
  return false;
end;

function HasOther(c: Channel): boolean;
begin
  for i: 0..1 do
    if i < c.len & c.ctl[i].kind != Test then return true; end;
  end;
  return false;
end;

-- room for a frame of this kind: one slot is kept for a test frame
function Room(c: Channel; k: Kind): boolean;
begin
  if FaultSharedControlSlots then return c.len < 2; end;
  if k = Test then return !HasTest(c); else return !HasOther(c); end;
end;

procedure Empty(var c: Channel);
begin
  undefine c.ctl;
  c.len := 0;
  c.data := false;
  undefine c.ahead;
end;

procedure DropData(var c: Channel);
begin
  c.data := false;
  undefine c.ahead;
end;

-- A relayed test frame replaces one still waiting, so an old late frame
-- cannot shut out the urgent pair behind it. The new frame goes to the tail
-- because it must not overtake a topology change. Other frames are dropped
-- while another one waits.
procedure Relay(st: Station; p: Port; f: Frame; var relayed: boolean);
begin
  relayed := false;
  if port[st][p] = Disabled then return; end;
  if f.kind = Test & HasTest(chan[st][p]) then
    if !FaultRelayDropsNewTest then
      if chan[st][p].ctl[0].kind = Test then
        Pop(chan[st][p]);
      else
        undefine chan[st][p].ctl[1];
        chan[st][p].len := 1;
      end;
      Push(chan[st][p], f);
      relayed := true;
    end;
  elsif Room(chan[st][p], f.kind) then
    Push(chan[st][p], f);
    relayed := true;
  end;
end;

-- flush of both ring ports: table entries, queued data, and the drop window
-- at the far end, which removes what the neighbour started before it purged
procedure Flush(st: Station);
begin
  undefine learned[st];
  if !FaultNoPurge then
    for p: Port do DropData(chan[st][p]); end;
  end;
end;

procedure SentChange(st: Station; p: Port);
begin
  Flush(st);
  if !FaultNoPurge then
    DropData(chan[PeerStation(st, p)][1 - p]);
  end;
end;

-- manager actions

-- The drop window opens when the change is decided, not when the frame
-- leaves, because an unblocked secondary can take an old copy at once.

procedure AnnounceChange();
begin
  AgeChanges();
  undefine changeRound;
  for p: Port do
    if port[0][p] != Disabled then changePend[p] := Repeats; else changePend[p] := 0; end;
    window[p] := port[0][p] != Disabled & !FaultLateWindow;
  end;
  Flush(0);
end;

procedure OpenRing();
begin
  mode := Open;
  fresh := false;
  undefine downEnd;
  if port[0][1] = Blocking & back[1] = Steady then port[0][1] := Forwarding; end;
  AnnounceChange();
end;

procedure CloseRing();
begin
  mode := Closed;
  closeRound := 0;
  if port[0][1] != Disabled then port[0][1] := Blocking; end;
  back[1] := Steady;
  if port[0][0] = Blocking then port[0][0] := Forwarding; end;
  back[0] := Steady;
  AnnounceChange();
end;

-- Frames in flight are kept younger than OldAge, so the test timer waits
-- for a frame that would otherwise lose its order.
function Aged(t: Seq): boolean;
begin
  return t >= OldAge - 1;
end;

function OldInFlight(): boolean;
begin
  for st: Station do
    for p: Port do
      for i: 0..1 do
        if i < chan[st][p].len then
          if (chan[st][p].ctl[i].kind = Test | chan[st][p].ctl[i].kind = LinkDown) &
             Aged(chan[st][p].ctl[i].tseq) then
            return true;
          end;
        end;
      end;
    end;
  end;
  for c: Client do
    for p: Port do
      if downPend[c][p] > 0 then
        if Aged(downTest[c][p]) then return true; end;
      end;
    end;
  end;
  return false;
end;

function CurrentInFlight(): boolean;
begin
  for st: Station do
    for p: Port do
      for i: 0..1 do
        if i < chan[st][p].len then
          if chan[st][p].ctl[i].kind = Test & chan[st][p].ctl[i].tseq = 0 then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure ManagerReceive(p: Port; f: Frame);
var d: Port; l: Link;
begin
  switch f.kind
  case Test:
    d := 1 - p;
    if f.tseq = 0 then
      returned[d] := true;
      if returned[0] & returned[1] & port[0][0] != Disabled & port[0][1] != Disabled then
        if mode = Open & (fresh | FaultNoFreshCheck) then
          CloseRing();
        elsif mode = Closed & probe then
          CloseRing();
        end;
      end;
    end;

  case Change:
    Flush(0);

  case LinkDown:
    l := LinkOf(f.origin, f.concerned);
    if Newer(closeRound, f.tseq) & !FaultAcceptStaleReports then
      return;
    end;
    switch mode
    case Closed:
      OpenRing();
    case OneWay:
      downEnd[l][f.concerned] := true;
      if downEnd[l][0] = true & downEnd[l][1] = true then OpenRing(); end;
    case Open:
    end;

  case LinkUp:
    switch mode
    case Open:
      if !FaultNoProbe then probeWanted := true; end;
    case Closed, OneWay:
      if !FaultNoProbe then probeWanted := true; end;
    end;
  end;
end;

procedure ManagerLinkDown(p: Port);
begin
  port[0][p] := Disabled;
  back[p] := Steady;
  changePend[p] := 0;
  window[p] := false;
  if mode != Open then OpenRing(); else Flush(0); end;
end;

procedure ManagerLinkUp(p: Port);
begin
  if mode != Open then error "manager link up while the ring is not open"; end;
  if FaultReturnForwarding then
    port[0][p] := Forwarding;
  else
    port[0][p] := Blocking;
    back[p] := Waiting;
  end;
end;

-- client actions

procedure Release(c: Client; p: Port);
begin
  if held[c][p] then
    port[c][p] := Forwarding;
    held[c][p] := false;
    upPend[c][p] := 0;
    undefine notedTest[c][p];
    undefine notedChange[c][p];
  end;
end;

procedure ClientReceive(c: Client; p: Port; f: Frame);
var relayed: boolean;
begin
  if (f.kind = LinkDown | f.kind = LinkUp) & f.origin = c then
    error "client received its own link report";
  end;
  Relay(c, 1 - p, f, relayed);

  switch f.kind
  case Test:
    if f.tseq <= lastTest[c] then lastTest[c] := f.tseq; end;
    if Newer(f.cseq, lastChange[c]) & !FaultTestCarryNoFlush then
      Flush(c);
      if port[c][1 - p] != Disabled then SentChange(c, 1 - p); end;
    end;
    if f.cseq <= lastChange[c] then lastChange[c] := f.cseq; end;
    if !f.open & !FaultNoTestRelease then
      for q: Port do
        if held[c][q] then
          if Newer(f.cseq, notedChange[c][q]) then Release(c, q); end;
        end;
      end;
    end;

  case Change:
    Flush(c);
    if port[c][1 - p] != Disabled & (relayed | !FaultWindowNeedsRelay) then
      SentChange(c, 1 - p);
    end;
    for q: Port do
      if downPend[c][q] > 0 then
        if FaultAnyChangeStopsReports | (f.open & Newer(f.cseq, downChange[c][q])) then
          downPend[c][q] := 0;
          undefine downTest[c][q];
          undefine downChange[c][q];
        end;
      end;
    end;
    if f.cseq <= lastChange[c] then lastChange[c] := f.cseq; end;
    for q: Port do
      if held[c][q] then
        if (!f.open | FaultAnyChangeReleases) & Newer(f.cseq, notedChange[c][q]) then
          Release(c, q);
        elsif f.open & !isundefined(f.round) then
          if FaultProbeEqualSeq then
            if f.round != notedTest[c][q] then Release(c, q); end;
          elsif Newer(f.round, notedTest[c][q]) then
            Release(c, q);
          end;
        end;
      end;
    end;

  case LinkDown:
    Flush(c);

  case LinkUp:
  end;
end;

procedure ClientLinkDown(c: Client; p: Port);
begin
  port[c][p] := Disabled;
  held[c][p] := false;
  undefine notedTest[c][p];
  undefine notedChange[c][p];
  Flush(c);
  upPend[c][p] := 0;
  if port[c][1 - p] != Disabled then
    downPend[c][p] := Repeats;
    downTest[c][p] := lastTest[c];
    downChange[c][p] := lastChange[c];
  end;
  downPend[c][1 - p] := 0;
  undefine downTest[c][1 - p];
  undefine downChange[c][1 - p];

  -- reports for a held port may have gone out on the failed link
  if held[c][1 - p] & !FaultNoReReport then upPend[c][1 - p] := Repeats; end;
end;

procedure ClientLinkUp(c: Client; p: Port);
begin
  port[c][p] := Blocking;
  held[c][p] := true;
  notedTest[c][p] := lastTest[c];
  notedChange[c][p] := lastChange[c];
  upPend[c][p] := Repeats;
end;

-- Link-up reports leave by both ring ports, the held one included, since
-- only one of them may lead to the manager.
function UpReportOn(c: Client; p: Port; q: Port): boolean;
begin
  return port[c][q] != Disabled & (q != p | !FaultLinkUpOneWay);
end;

-- the data frame

procedure Deliver(st: Station; p: Port);
var q: Port;
begin
  if got[st] then error "station received the data frame twice"; end;
  got[st] := true;
  learned[st] := p;
  q := 1 - p;
  if port[st][q] = Forwarding then
    if chan[st][q].data then error "two copies queued on one link"; end;
    chan[st][q].data := true;
    chan[st][q].ahead := chan[st][q].len;
  end;
end;

-- properties

function Reachable(st: Station): boolean;
begin
  switch st
  case 0: return true;
  case 1: return linkUp[0] | (linkUp[2] & linkUp[1]);
  case 2: return linkUp[2] | (linkUp[0] & linkUp[1]);
  end;
  return false;
end;

function AllUp(): boolean;
begin
  return linkUp[0] & linkUp[1] & linkUp[2];
end;

function AnyFault(): boolean;
begin
  return exists st: Station do exists p: Port do faulty[st][p] end end;
end;

function Quiet(): boolean;
begin
  if probeWanted then return false; end;
  for st: Station do
    for p: Port do
      for i: 0..1 do
        if i < chan[st][p].len & chan[st][p].ctl[i].kind != Test then return false; end;
      end;
    end;
  end;
  for p: Port do
    if changePend[p] != 0 then return false; end;
    for c: Client do
      if downPend[c][p] != 0 | (upPend[c][p] != 0 & !held[c][p]) then return false; end;
    end;
  end;
  return true;
end;

function Settled(): boolean;
var far: Station;
begin
  if !Quiet() then return false; end;
  if AllUp() then
    if AnyFault() then
      if mode != OneWay then return false; end;
    elsif mode != Closed then
      return false;
    end;
    if port[0][1] != Blocking then return false; end;
  elsif mode != Open then
    return false;
  end;
  for st: Station do
    for p: Port do
      far := PeerStation(st, p);
      if linkUp[LinkOf(st, p)] & Reachable(st) & Reachable(far) &
         !(st = 0 & p = 1 & AllUp()) then
        if port[st][p] != Forwarding then return false; end;
      end;
    end;
  end;
  return true;
end;

-- whether the learned port still leads to the source through forwarding ports
function Leads(st: Station; p: Port): boolean;
var s: Station; far: Station;
begin
  s := st;
  for hop: 0..1 do
    far := PeerStation(s, p);
    if !linkUp[LinkOf(s, p)] | port[s][p] != Forwarding | port[far][1 - p] != Forwarding then
      return false;
    end;
    if far = source then return true; end;
    s := far;
  end;
  return false;
end;

-- An entry is stale when the source is reached through the other port. An
-- entry towards a source that is cut off does no harm.
function NoStale(): boolean;
begin
  for st: Station do
    if !isundefined(learned[st]) then
      if !Leads(st, learned[st]) & Leads(st, 1 - learned[st]) then return false; end;
    end;
  end;
  return true;
end;

-- environment: links, faults, the data frame

ruleset l: Link do
  rule "link down"
    linkUp[l] & events < MaxLinkEvents
  ==>
  var a: Station; b: Station;
  begin
    a := l;
    b := (l + 1) % 3;
    linkUp[l] := false;
    events := events + 1;
    Empty(chan[a][0]);
    Empty(chan[b][1]);
    faulty[a][0] := false;
    faulty[b][1] := false;
    if a = 0 then ManagerLinkDown(0); else ClientLinkDown(a, 0); end;
    if b = 0 then ManagerLinkDown(1); else ClientLinkDown(b, 1); end;
  end;

  rule "link up"
    !linkUp[l] & events < MaxLinkEvents
  ==>
  var a: Station; b: Station;
  begin
    a := l;
    b := (l + 1) % 3;
    linkUp[l] := true;
    events := events + 1;
    if a = 0 then ManagerLinkUp(0); else ClientLinkUp(a, 0); end;
    if b = 0 then ManagerLinkUp(1); else ClientLinkUp(b, 1); end;
  end;
end;

ruleset st: Station; p: Port do
  rule "frame lost"
    chan[st][p].len > 0 & faults < MaxFaults
  ==>
  begin
    Pop(chan[st][p]);
    faults := faults + 1;
  end;

  rule "one-way fault"
    linkUp[LinkOf(st, p)] & faults < MaxFaults
  ==>
  begin
    faulty[st][p] := true;
    faults := faults + 1;
  end;

  rule "data frame sent"
    !injected & DataFrames > 0
  ==>
  begin
    injected := true;
    source := st;
    got[st] := true;
    for q: Port do
      if port[st][q] = Forwarding then
        chan[st][q].data := true;
        chan[st][q].ahead := chan[st][q].len;
      end;
    end;
  end;

  -- receive on port p of station st
  rule "control frame received"
    chan[PeerStation(st, p)][1 - p].len > 0
  ==>
  var f: Frame; far: Station;
  begin
    far := PeerStation(st, p);
    f := chan[far][1 - p].ctl[0];
    Pop(chan[far][1 - p]);
    if !faulty[far][1 - p] then
      if port[st][p] = Disabled then error "control frame on a disabled port"; end;
      if st = 0 then ManagerReceive(p, f); else ClientReceive(st, p, f); end;
    end;
  end;

  rule "data frame received"
    chan[PeerStation(st, p)][1 - p].data & chan[PeerStation(st, p)][1 - p].ahead = 0
  ==>
  var far: Station;
  begin
    far := PeerStation(st, p);
    DropData(chan[far][1 - p]);
    if !faulty[far][1 - p] & port[st][p] = Forwarding & !(st = 0 & window[p]) then
      Deliver(st, p);
    end;
  end;
end;

-- manager timers

-- The interval ends once the round is back or lost. Ending it with frames
-- still on their way stands for a late round and uses up a fault, except
-- for an urgent round, which is never late.
function IntervalOver(): boolean;
begin
  return !OldInFlight() & (!CurrentInFlight() | (!urgent & faults < MaxFaults)) &
         (forall p: Port do changePend[p] < Repeats end) &
         (forall p: Port do port[0][p] = Disabled | Room(chan[0][p], Test) end);
end;

rule "test interval"
  IntervalOver()
==>
var missed: boolean; none: boolean; f: Frame;
begin
  if CurrentInFlight() then faults := faults + 1; end;

  -- close the round just ended
  for d: Port do
    if returned[d] then missDir[d] := 0;
    elsif missDir[d] < Threshold then missDir[d] := missDir[d] + 1; end;
  end;
  missed := !(returned[0] & returned[1]);
  none := !returned[0] & !returned[1];
  if !none then missAll := 0;
  elsif missAll < Threshold then missAll := missAll + 1; end;

  switch mode
  case Closed:
    if missAll >= Threshold & urgent then
      OpenRing();
    elsif !FaultSharedCountOnly &
          ((missDir[0] >= Threshold & returned[1]) | (missDir[1] >= Threshold & returned[0])) then
      mode := OneWay;
      undefine downEnd;
      for l: Link do for e: Port do downEnd[l][e] := false; end; end;
    end;
  case OneWay:
    if !missed then
      mode := Closed;
      undefine downEnd;
    elsif missAll >= Threshold & urgent & !FaultOneWayStaysShut then
      OpenRing();
    end;
  case Open:
    if none then
      if probe then
        AnnounceChange();
        changeRound := 0;
      end;
      for p: Port do
        if back[p] = Armed then
          port[0][p] := Forwarding;
          back[p] := Steady;
        end;
      end;
    end;
  end;

  -- send the next pair
  AgeRounds();
  returned[0] := false;
  returned[1] := false;
  urgent := missed | (probeWanted & !FaultProbeNotUrgent);
  probe := probeWanted;
  probeWanted := false;
  fresh := mode = Open;
  undefine f;
  f.kind := Test;
  f.tseq := 0;
  f.cseq := 0;
  f.open := mode = Open;
  for p: Port do
    if back[p] = Waiting then back[p] := Armed; end;
    if port[0][p] != Disabled then Push(chan[0][p], f); end;
  end;
end;

rule "topology change sent"
  (exists p: Port do changePend[p] > 0 end) &
  (forall p: Port do changePend[p] = 0 | Room(chan[0][p], Change) end)
==>
var f: Frame;
begin
  undefine f;
  f.kind := Change;
  f.cseq := 0;
  f.open := mode = Open;
  if !isundefined(changeRound) then f.round := changeRound; end;
  for p: Port do
    if changePend[p] > 0 then
      Push(chan[0][p], f);
      changePend[p] := changePend[p] - 1;
      SentChange(0, p);
      window[p] := false;
    end;
  end;
end;

-- client timers

ruleset c: Client; p: Port do
  rule "link-down report sent"
    downPend[c][p] > 0 & port[c][1 - p] != Disabled & Room(chan[c][1 - p], LinkDown)
  ==>
  var f: Frame;
  begin
    undefine f;
    f.kind := LinkDown;
    f.origin := c;
    f.concerned := p;
    f.tseq := downTest[c][p];
    Push(chan[c][1 - p], f);
    downPend[c][p] := downPend[c][p] - 1;
    if downPend[c][p] = 0 then
      undefine downTest[c][p];
      undefine downChange[c][p];
    end;
  end;

  rule "link-up report sent"
    upPend[c][p] > 0 & (exists q: Port do UpReportOn(c, p, q) end) &
    (forall q: Port do !UpReportOn(c, p, q) | Room(chan[c][q], LinkUp) end)
  ==>
  var f: Frame;
  begin
    undefine f;
    f.kind := LinkUp;
    f.origin := c;
    f.concerned := p;
    for q: Port do
      if UpReportOn(c, p, q) then Push(chan[c][q], f); end;
    end;

    -- a held port goes on reporting, because relays may drop every copy
    if !held[c][p] | FaultFiniteLinkUp then upPend[c][p] := upPend[c][p] - 1; end;
  end;
end;

startstate "ring closed"
begin
  undefine port;
  undefine chan;
  for st: Station do
    for p: Port do
      port[st][p] := Forwarding;
      chan[st][p].len := 0;
      chan[st][p].data := false;
      faulty[st][p] := false;
    end;
  end;
  port[0][1] := Blocking;
  for l: Link do linkUp[l] := true; end;
  faults := 0;
  events := 0;

  mode := Closed;
  returned[0] := true;
  returned[1] := true;
  missDir[0] := 0;
  missDir[1] := 0;
  missAll := 0;
  urgent := false;
  fresh := false;
  probe := false;
  probeWanted := false;
  closeRound := 0;
  undefine changeRound;
  changePend[0] := 0;
  changePend[1] := 0;
  window[0] := false;
  window[1] := false;
  back[0] := Steady;
  back[1] := Steady;
  undefine downEnd;

  undefine notedTest;
  undefine notedChange;
  undefine downTest;
  undefine downChange;
  for c: Client do
    for p: Port do
      held[c][p] := false;
      downPend[c][p] := 0;
      upPend[c][p] := 0;
    end;
    lastTest[c] := 0;
    lastChange[c] := 0;
  end;

  injected := false;
  undefine source;
  for st: Station do got[st] := false; end;
  undefine learned;
end;

invariant "no data loop"
  exists st: Station do exists p: Port do port[st][p] != Forwarding end end;

invariant "closed ring blocks at the secondary only"
  mode = Open | (port[0][1] = Blocking & port[0][0] = Forwarding);

invariant "held ports block"
  forall c: Client do forall p: Port do !held[c][p] | port[c][p] = Blocking end end;

invariant "no stale entry once settled"
  !Settled() | NoStale();

-- checked once every link event has been used, so each size checks its own
-- number of events
liveness "ring settles after the last link event"
  events < MaxLinkEvents | Settled();
