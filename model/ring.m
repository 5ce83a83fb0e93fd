-- Ring protocol messages: manager M (station 0) and clients C1, C2 in the ring M-C1-C2-M

const
  Threshold: 2;
  Repeats: 1;
  ReportRepeats: 1;
  OldAge: 2;
  Ahead: 3;
  MaxLinkEvents: 1;
  MaxRestarts: 0;
  MaxClientRestarts: 0;
  MaxFaults: 1;
  SilentFaults: true;
  OneWayFaults: true;
  SilentLinks: true;
  FrameLosses: true;
  MaxRepairs: 0;
  DataFrames: 1;
  -- a link that has just come back on an open ring at the start, and the
  -- link that silent faults fall on (3 for none and for any)
  ReturnedLink: 3;
  SilentLink: 3;
  -- the end that a one-way fault leaves hearing nothing: the end at port 0
  -- (0), the end at port 1 (1), or either (2)
  DeafEnd: 2;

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
  FaultOneWayStaysShut: false;
  FaultLinkUpOneWay: false;
  FaultNoReReport: false;
  FaultWindowNeedsRelay: false;
  FaultFiniteLinkUp: false;
  FaultNoFreshCheck: false;
  FaultSharedCountOnly: false;
  FaultReturnForwarding: false;
  FaultArrivalOrder: false;
  FaultNoUrgentReplace: false;
  FaultNoRestartFlag: false;
  FaultWindowAtEnd: false;
  FaultShortUrgentRound: false;
  FaultSentTestStays: false;
  FaultClosedTestNeedsChange: false;
  FaultNoContinuity: false;
  FaultLossOpens: false;
  FaultReleaseWithoutIndication: false;
  FaultNoLocate: false;
  FaultAnswerOnDisabled: false;
  FaultFlaggedAnyTime: false;
  FaultLossEndsPortDown: false;
  FaultOldRelease: false;
  FaultWindowNoWait: false;
  FaultRestartNoteLess: false;

type
  Station: 0..2;
  Client: 1..2;
  Port: 0..1;
  Link: 0..2;
  Seq: 0..Ahead;
  Count: 0..Threshold;
  Pending: 0..Repeats;
  ReportPending: 0..ReportRepeats;
  EndId: 0..5;

  Kind: enum { Test, Change, LinkDown, LinkUp };
  Place: enum { TestPlace, OtherPlace };
  PortState: enum { Disabled, Blocking, Forwarding };
  -- Loss and OneWay make up the loss state, in both directions and in one
  Mode: enum { Closed, Loss, OneWay, Open };
  Comeback: enum { Steady, Waiting, Armed };
  Copy: enum { NoCopy, Queued, OnWire };

  -- test: tseq, cseq, open (ring state not closed), urgent, restart, locate
  -- change: cseq, open, round (release only)
  -- both: close (the closing round, set in frames marked closed only)
  -- link reports: origin, concerned, tseq (last test seen at the event, or
  -- noted at the return); a link-down report is unknown when sent before the
  -- client's first test frame, and then carries no sequences
  Frame: record
    kind: Kind;
    open: boolean;
    urgent: boolean;
    restart: boolean;
    locate: boolean;
    unknown: boolean;
    tseq: Seq;
    cseq: Seq;
    round: Seq;
    close: Seq;
    origin: Client;
    concerned: Port;
  end;

  -- One direction of a link: the ring-control queue with its two places,
  -- the data copy, and the wire. A control frame is received when it has
  -- been handed to the MAC.
  Channel: record
    full: array[Place] of boolean;
    slot: array[Place] of Frame;
    first: Place;
    sending: boolean;
    out: Place;
    data: Copy;
    spoiled: boolean;
    stale: boolean;
  end;

var
  port: array[Station] of array[Port] of PortState;
  chan: array[Station] of array[Port] of Channel;
  window: array[Station] of array[Port] of boolean;
  awaited: array[Station] of array[Port] of Seq;
  shown: array[Station] of array[Port] of Seq;
  faulty: array[Station] of array[Port] of boolean;
  unheard: array[Station] of array[Port] of boolean;
  flagged: array[Station] of array[Port] of boolean;
  recent: array[Station] of array[Port] of boolean;
  linkUp: array[Link] of boolean;
  faults: 0..MaxFaults;
  events: 0..MaxLinkEvents;
  restarts: 0..MaxRestarts;
  clientRestarts: 0..MaxClientRestarts;
  repairs: 0..MaxRepairs;

  -- manager
  mode: Mode;
  sent: array[Port] of boolean;
  returned: array[Port] of boolean;
  missDir: array[Port] of Count;
  missAll: Count;
  urgent: boolean;
  spacing: boolean;
  restarting: boolean;
  fresh: boolean;
  probe: boolean;
  probeWanted: boolean;
  indicated: boolean;
  firstLocate: Seq;
  closeRound: Seq;
  changeRound: Seq;
  changePend: array[Port] of Pending;
  back: array[Port] of Comeback;
  oneEnd: EndId;

  -- clients
  held: array[Client] of array[Port] of boolean;
  notedTest: array[Client] of array[Port] of Seq;
  notedChange: array[Client] of array[Port] of Seq;
  lastTest: array[Client] of Seq;
  lastChange: array[Client] of Seq;
  downPend: array[Client] of array[Port] of ReportPending;
  downTest: array[Client] of array[Port] of Seq;
  downChange: array[Client] of array[Port] of Seq;
  upPend: array[Client] of array[Port] of Pending;
  known: array[Client] of boolean;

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

-- the direction that port p of station st receives on carries nothing
function Deaf(st: Station; p: Port): boolean;
begin
  return faulty[PeerStation(st, p)][1 - p];
end;

function Silent(st: Station; p: Port): boolean;
begin
  return unheard[st][p] | flagged[st][p];
end;

-- the neighbour hears nothing and flags its continuity frames, which get
-- through to this port
function FlagComing(st: Station; p: Port): boolean;
begin
  return !FaultNoContinuity & unheard[PeerStation(st, p)][1 - p] & !Deaf(st, p) &
         !flagged[st][p];
end;

-- link up, and neither end silent
function Works(l: Link): boolean;
begin
  return linkUp[l] & !Silent(l, 0) & !Silent((l + 1) % 3, 1);
end;

-- a ring port can still become Disabled or leave it
function PortEventsLeft(): boolean;
begin
  return events < MaxLinkEvents | (SilentFaults & faults < MaxFaults) |
         clientRestarts < MaxClientRestarts |
         exists st: Station do exists p: Port do
           (Deaf(st, p) & !unheard[st][p]) | FlagComing(st, p) |
           (Silent(st, p) & (!Deaf(st, p) | repairs < MaxRepairs))
         end end;
end;

-- Sequence numbers are kept as ages: 0 is the current round or change, and
-- OldAge stands for anything older than OldAge - 1. Two OldAge values are
-- not ordered, which only ever keeps a port held. Ahead is a value from
-- before a manager restart, which is newer than every restarted one.
function Newer(a: Seq; b: Seq): boolean;
begin
  if isundefined(a) | isundefined(b) then error "compare of an unset sequence"; end;
  if a = Ahead then return b != Ahead; end;
  if b = Ahead then return false; end;
  return a < b;
end;

function Latest(a: Seq; b: Seq): Seq;
begin
  if Newer(a, b) then return a; else return b; end;
end;

procedure Older(var a: Seq);
begin
  if !isundefined(a) then
    if a < OldAge then a := a + 1; end;
  end;
end;

procedure MakeAhead(var a: Seq);
begin
  if !isundefined(a) then a := Ahead; end;
end;

procedure AgeRounds();
begin
  for st: Station do
    for p: Port do
      for pl: Place do
        if chan[st][p].full[pl] then
          Older(chan[st][p].slot[pl].tseq);
          Older(chan[st][p].slot[pl].round);
          Older(chan[st][p].slot[pl].close);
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
  Older(firstLocate);
end;

procedure AgeChanges();
begin
  for st: Station do
    for p: Port do
      for pl: Place do
        if chan[st][p].full[pl] then Older(chan[st][p].slot[pl].cseq); end;
      end;
      Older(shown[st][p]);
      Older(awaited[st][p]);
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

-- ring-control queues

function Urgent(f: Frame): boolean;
begin
  switch f.kind
  case Test: return f.urgent;
  case Change: return f.open;
  case LinkDown: return true;
  case LinkUp: return false;
  end;
  return false;
end;

function PlaceOf(k: Kind): Place;
begin
  if k = Test then return TestPlace; else return OtherPlace; end;
end;

function OtherOf(pl: Place): Place;
begin
  if pl = TestPlace then return OtherPlace; else return TestPlace; end;
end;

function Occupied(c: Channel): boolean;
begin
  return c.full[TestPlace] | c.full[OtherPlace];
end;

function HoldsKind(c: Channel; k: Kind): boolean;
begin
  return exists pl: Place do c.full[pl] & c.slot[pl].kind = k end;
end;

-- urgent frames first, then arrival order
function NextPlace(c: Channel): Place;
begin
  if c.full[TestPlace] & c.full[OtherPlace] then
    if !FaultArrivalOrder & Urgent(c.slot[TestPlace]) != Urgent(c.slot[OtherPlace]) then
      if Urgent(c.slot[TestPlace]) then return TestPlace; else return OtherPlace; end;
    end;
    return c.first;
  elsif c.full[TestPlace] then
    return TestPlace;
  end;
  return OtherPlace;
end;

-- A frame gets its place when the place is free. A test frame replaces the
-- one in its place, even one being sent, and an urgent frame replaces a
-- waiting frame that is not urgent. Any other frame being sent keeps its
-- place. Relayed frames that are not accepted are dropped, and the engine's
-- own frames wait instead.
function Accepts(c: Channel; f: Frame): boolean;
var pl: Place;
begin
  pl := PlaceOf(f.kind);
  if !c.full[pl] then return true; end;
  if c.sending & c.out = pl then return f.kind = Test & !FaultSentTestStays; end;
  if f.kind = Test then return true; end;
  return Urgent(f) & !Urgent(c.slot[pl]) & !FaultNoUrgentReplace;
end;

procedure Enqueue(var c: Channel; f: Frame);
var pl: Place;
begin
  assert Accepts(c, f) "frame queued without a place";
  pl := PlaceOf(f.kind);

  -- a test frame being handed to the MAC is cut short by a newer one
  if c.sending & c.out = pl then
    c.sending := false;
    undefine c.out;
  end;
  c.slot[pl] := f;
  c.full[pl] := true;
  if c.full[OtherOf(pl)] then c.first := OtherOf(pl); else undefine c.first; end;

  -- an urgent frame cuts the data frame on the wire, which is sent again
  -- later unless its port was flushed since the lookup
  if Urgent(f) & c.data = OnWire then
    if c.stale then c.data := NoCopy; else c.data := Queued; end;
    undefine c.spoiled;
    undefine c.stale;
  end;
end;

procedure Remove(var c: Channel; which: Place);
var pl: Place;
begin
  pl := which;
  c.full[pl] := false;
  undefine c.slot[pl];
  undefine c.first;
  if c.sending & c.out = pl then
    c.sending := false;
    undefine c.out;
  end;
end;

procedure Empty(var c: Channel);
begin
  undefine c;
  for pl: Place do c.full[pl] := false; end;
  c.sending := false;
  c.data := NoCopy;
end;

-- busy: the frame in the other place was being handed to the MAC when this
-- one arrived, so it keeps its place
procedure Relay(st: Station; p: Port; f: Frame; busy: boolean; var relayed: boolean);
begin
  relayed := false;
  if port[st][p] = Disabled then return; end;
  if busy & f.kind != Test & chan[st][p].full[OtherPlace] then return; end;
  if FaultRelayDropsNewTest & f.kind = Test & chan[st][p].full[TestPlace] then return; end;
  if Accepts(chan[st][p], f) then
    Enqueue(chan[st][p], f);
    relayed := true;
  end;
end;

-- flush of both ring ports: table entries and queued data; a copy on the
-- wire is discarded if an urgent frame cuts it
procedure Flush(st: Station);
begin
  undefine learned[st];
  for p: Port do
    if chan[st][p].data = Queued & !FaultNoPurge then chan[st][p].data := NoCopy; end;
    if chan[st][p].data = OnWire then chan[st][p].stale := true; end;
  end;
end;

-- the change that a switch shows in its continuity frames
function OwnChange(st: Station): Seq;
begin
  if st = 0 then return 0; end;
  return lastChange[st];
end;

-- A wait for change k ends while the neighbour's last shown change lies
-- between k and the switch's own. No neighbour can rightly be ahead of the
-- manager, so a value from before a restart ends no wait.
procedure EndWait(st: Station; p: Port);
begin
  if !isundefined(awaited[st][p]) & !isundefined(shown[st][p]) &
     (st = 0 | known[st]) then
    if !Newer(awaited[st][p], shown[st][p]) & !Newer(shown[st][p], OwnChange(st)) then
      undefine awaited[st][p];
    end;
  end;
end;

-- Drop windows act on data frames only, so a size without the data frame
-- keeps them shut to save states. A window opened for change k waits until
-- the neighbour has shown k or newer, and only then can it close.
procedure OpenWindow(st: Station; p: Port; k: Seq);
begin
  if DataFrames > 0 then
    window[st][p] := true;
    if !FaultWindowNoWait then
      if isundefined(awaited[st][p]) then
        awaited[st][p] := k;
      else
        awaited[st][p] := Latest(k, awaited[st][p]);
      end;
      EndWait(st, p);
    end;
  end;
end;

procedure ShutWindow(st: Station; p: Port);
begin
  window[st][p] := false;
  undefine awaited[st][p];
end;

-- the change that the neighbour on port p showed last, newer or not
procedure Show(st: Station; p: Port; k: Seq);
begin
  if DataFrames > 0 then
    shown[st][p] := k;
    EndWait(st, p);
  end;
end;

-- a test frame with the restart flag can still reach a client
function RestartFrameDue(): boolean;
begin
  return restarting |
         exists st: Station do exists p: Port do
           chan[st][p].full[TestPlace] & chan[st][p].slot[TestPlace].restart
         end end;
end;

-- Values that no rule reads again before writing them are cleared, so that
-- states differing only in them are stored once. An open manager writes its
-- miss counts at the end of a round that returned both ways before any
-- closed mode reads them, and writes its close round when it closes. The
-- close round is read only by link-down reports, which a client with a
-- Disabled port can still send in answer to a locate frame. The round of a
-- release is read only by the change that carries it, and the fresh and
-- probe flags only when a round comes back both ways. An indication matters only to an
-- urgent round that can release or clear a mark, and the first locate round
-- only until the restart ends. A client's last test sequence matters
-- only when one of its ports fails or returns, or while a restart frame can
-- still reach it with a port held, and the round-start flag of a
-- direction only while it carries nothing. The close round is also read by
-- held ports and link-up reports. A wait is over once the neighbour has
-- shown its change. Once the data frame has left every link, the receipts,
-- the drop windows and the shown sequences act on nothing.
procedure Forget();
begin
  for st: Station do
    for p: Port do
      if !faulty[st][p] then recent[st][p] := false; end;
    end;
  end;
  if mode = Open then
    missAll := 0;
    for p: Port do missDir[p] := 0; end;
    undefine closeRound;
  else
    fresh := false;
  end;
  if !PortEventsLeft() &
     !exists st: Station do exists p: Port do
        HoldsKind(chan[st][p], LinkDown) | HoldsKind(chan[st][p], LinkUp)
      end end &
     !exists c: Client do exists p: Port do
        downPend[c][p] > 0 | upPend[c][p] > 0 | held[c][p] |
        (port[c][p] = Disabled & port[c][1 - p] != Disabled)
      end end then
    undefine closeRound;
  end;
  if changePend[0] = 0 & changePend[1] = 0 then undefine changeRound; end;
  if returned[0] & returned[1] then
    fresh := false;
    probe := false;
  end;
  if !urgent | (!probe & forall p: Port do back[p] != Armed end) then indicated := false; end;
  if !restarting then undefine firstLocate; end;
  if !PortEventsLeft() then
    for c: Client do
      if known[c] & (!RestartFrameDue() | (!held[c][0] & !held[c][1])) then
        lastTest[c] := 0;
      end;
    end;
  end;
  for st: Station do
    for p: Port do EndWait(st, p); end;
  end;
  if DataFrames = 0 |
     (injected & forall st: Station do forall p: Port do chan[st][p].data = NoCopy end end) then
    for st: Station do
      got[st] := injected;
      for p: Port do
        ShutWindow(st, p);
        undefine shown[st][p];
      end;
    end;
  end;
end;

function ShowsOther(st: Station; p: Port): boolean;
var far: Station;
begin
  far := PeerStation(st, p);
  if far != 0 & !known[far] then return false; end;
  if isundefined(shown[st][p]) then return true; end;
  return OwnChange(far) != shown[st][p];
end;

-- A switch shows its change in the continuity frame that every flush sends
-- at once on both ring ports, after the data frame being sent, and in the
-- continuity frames that follow. The model shows it at the first moment at
-- which it can arrive.
procedure ShowChanges();
var far: Station;
begin
  for st: Station do
    for p: Port do
      far := PeerStation(st, p);
      if linkUp[LinkOf(st, p)] & !faulty[far][1 - p] & chan[far][1 - p].data != OnWire then
        if ShowsOther(st, p) then Show(st, p, OwnChange(far)); end;
      end;
    end;
  end;
end;

-- A data copy is received whole only if its port forwarded and its drop
-- window was shut at every moment of its reception. Run at the end of every
-- rule, so every state between two rules counts as a moment.
procedure Watch();
var far: Station;
begin
  if DataFrames > 0 then ShowChanges(); end;
  for st: Station do
    for p: Port do
      far := PeerStation(st, p);
      if chan[far][1 - p].data = OnWire & !FaultWindowAtEnd then
        if port[st][p] != Forwarding | window[st][p] then chan[far][1 - p].spoiled := true; end;
      end;
    end;
  end;
  Forget();
end;

-- A port that starts to forward after a return opens its drop window and
-- waits for the neighbour to show the switch's own change, because the
-- neighbour may still queue frames looked up before it.
procedure ForwardAfterReturn(st: Station; p: Port; k: Seq);
begin
  port[st][p] := Forwarding;
  if !FaultWindowNoWait then OpenWindow(st, p, k); end;
end;

-- manager actions

-- The mark of a returned primary clears once the secondary blocks, and
-- that of a returned secondary once the ring state blocks it anyway.
procedure FollowMarks();
begin
  if back[0] != Steady & port[0][1] = Blocking then
    back[0] := Steady;
    if port[0][0] = Blocking then ForwardAfterReturn(0, 0, 0); end;
  end;
  if back[1] != Steady & mode != Open then
    back[1] := Steady;
  end;
end;

-- The drop window opens when the change is decided, not when the frame
-- leaves, because an unblocked secondary can take an old copy at once.
procedure AnnounceChange();
begin
  AgeChanges();
  undefine changeRound;
  for p: Port do
    if port[0][p] != Disabled then changePend[p] := Repeats; else changePend[p] := 0; end;
    if port[0][p] != Disabled & !FaultLateWindow then OpenWindow(0, p, 0); end;
  end;
  Flush(0);
end;

procedure OpenRing();
begin
  mode := Open;
  fresh := false;
  undefine oneEnd;
  if port[0][1] = Blocking & back[1] = Steady then port[0][1] := Forwarding; end;
  AnnounceChange();
end;

-- The closing change releases every port reported so far, so the round
-- that reports asked for is withdrawn.
procedure CloseRing();
begin
  mode := Closed;
  closeRound := 0;
  probeWanted := false;
  undefine oneEnd;
  if port[0][1] != Disabled then port[0][1] := Blocking; end;
  FollowMarks();
  AnnounceChange();
end;

-- In one-way loss the ring opens on link-down indications from two ends.
procedure EndSeen(e: EndId);
begin
  if isundefined(oneEnd) then
    oneEnd := e;
  elsif oneEnd != e then
    OpenRing();
  end;
end;

-- Frames in flight are kept younger than OldAge, so the test timer waits
-- for a frame that would otherwise lose its order.
function Aged(t: Seq): boolean;
begin
  return t = OldAge - 1 | t = OldAge;
end;

function OldInFlight(): boolean;
var f: Frame;
begin
  for st: Station do
    for p: Port do
      for pl: Place do
        if chan[st][p].full[pl] then
          f := chan[st][p].slot[pl];
          if (f.kind = Test | f.kind = LinkDown) & !isundefined(f.tseq) then
            if Aged(f.tseq) then return true; end;
          end;
        end;
      end;
    end;
  end;
  for c: Client do
    for p: Port do
      if downPend[c][p] > 0 & !isundefined(downTest[c][p]) then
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
      for pl: Place do
        if chan[st][p].full[pl] then
          if chan[st][p].slot[pl].kind = Test & chan[st][p].slot[pl].tseq = 0 then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- A report from before a restart cannot be judged by the restarted
-- sequences. Until a round has come back, only an answer to one of the
-- restarted manager's locate rounds counts. An open manager has no close
-- round, and the reports it takes must carry the round under way, which is
-- never older than the closing.
function ReportCounts(f: Frame): boolean;
begin
  if restarting & !FaultNoRestartFlag then
    return !f.unknown & !isundefined(firstLocate) & f.tseq != Ahead &
           !Newer(firstLocate, f.tseq);
  end;
  if f.unknown then return true; end;
  if mode = Open then return true; end;
  return !Newer(closeRound, f.tseq) | FaultAcceptStaleReports;
end;

procedure ManagerReceive(p: Port; f: Frame);
var d: Port; answered: boolean;
begin
  switch f.kind
  case Test:
    Show(0, p, f.cseq);
    d := 1 - p;
    if f.tseq = 0 & !returned[d] then
      if !sent[d] then error "return of a direction that was not sent"; end;
      returned[d] := true;
      if returned[0] & returned[1] then
        if restarting & !FaultNoRestartFlag then closeRound := 0; end;
        restarting := false;
        if port[0][0] != Disabled & port[0][1] != Disabled then
          if mode = Open & (fresh | FaultNoFreshCheck) then
            CloseRing();
          elsif mode = Closed & probe then
            CloseRing();
          end;
        end;
      end;
    end;

  case Change:
    Show(0, p, f.cseq);
    Flush(0);

  -- A current report that carries the round under way, or a newer one,
  -- shows a Disabled port to a failed round. A flagged report does not,
  -- because its port may have come back before the round.
  case LinkDown:
    if !ReportCounts(f) then return; end;
    if !f.unknown & !Newer(0, f.tseq) then
      indicated := true;
    end;
    switch mode
    case Closed, Loss:
      OpenRing();
    case OneWay:
      EndSeen(f.origin * 2 + f.concerned);
    case Open:
    end;

  -- A closed manager ignores a report noted before its close round, whose
  -- closing released the port. A report from a client that has no sequences
  -- yet always asks for a round.
  case LinkUp:
    answered := false;
    if mode = Closed then
      if FaultOldRelease then
        if !isundefined(f.cseq) then answered := Newer(0, f.cseq); end;
      elsif !isundefined(f.tseq) then
        answered := Newer(closeRound, f.tseq);
      end;
    end;
    if !FaultNoProbe & !answered then probeWanted := true; end;
  end;
end;

procedure ManagerLinkDown(p: Port);
begin
  port[0][p] := Disabled;
  back[p] := Steady;
  changePend[p] := 0;
  ShutWindow(0, p);
  switch mode
  case Closed, Loss:
    OpenRing();
  case OneWay:
    EndSeen(p);
  case Open:
  end;
end;

procedure ManagerLinkUp(p: Port);
begin
  if FaultReturnForwarding then
    port[0][p] := Forwarding;
  else
    port[0][p] := Blocking;
    back[p] := Waiting;
    FollowMarks();
  end;
end;

-- Enabling the engine again restarts both sequences at zero. Everything
-- numbered before it is Ahead of the new numbers. The ports block for one
-- cycle, and a port that is down counts as failing.
procedure ManagerRestart();
begin
  for st: Station do
    for p: Port do
      for pl: Place do
        if chan[st][p].full[pl] then
          MakeAhead(chan[st][p].slot[pl].tseq);
          MakeAhead(chan[st][p].slot[pl].cseq);
          MakeAhead(chan[st][p].slot[pl].round);
          MakeAhead(chan[st][p].slot[pl].close);
        end;
      end;
    end;
  end;
  for c: Client do
    MakeAhead(lastTest[c]);
    MakeAhead(lastChange[c]);
    for p: Port do
      MakeAhead(shown[c][p]);
      MakeAhead(awaited[c][p]);
      MakeAhead(notedTest[c][p]);
      MakeAhead(notedChange[c][p]);
      MakeAhead(downTest[c][p]);
      MakeAhead(downChange[c][p]);
    end;
  end;

  for p: Port do
    if chan[PeerStation(0, p)][1 - p].data = OnWire then
      chan[PeerStation(0, p)][1 - p].spoiled := true;
    end;
    sent[p] := false;
    returned[p] := false;
    missDir[p] := 0;
    changePend[p] := 0;
    window[0][p] := false;
    undefine awaited[0][p];
    undefine shown[0][p];
    back[p] := Steady;
  end;
  mode := Closed;
  missAll := 0;
  urgent := false;
  spacing := false;
  restarting := true;
  fresh := false;
  probe := false;
  probeWanted := false;
  indicated := false;
  undefine firstLocate;
  closeRound := 0;
  undefine changeRound;
  undefine oneEnd;

  -- a port counts as heard at the start
  for p: Port do
    if Silent(0, p) then
      unheard[0][p] := false;
      flagged[0][p] := false;
      port[0][p] := Blocking;
    end;
  end;

  if port[0][0] != Disabled then port[0][0] := Forwarding; end;
  if port[0][1] != Disabled then port[0][1] := Blocking; end;
  if port[0][0] = Disabled | port[0][1] = Disabled then OpenRing(); end;
end;

-- client actions

-- The engine notes the change at a return only for the older release rules
-- that the deliberate faults put back.
function NotesChange(): boolean;
begin
  return FaultOldRelease | FaultAnyChangeReleases;
end;

-- A frame marked closed releases a port whose failure its closing round
-- followed. Both frames of that round passed the client after the return.
function ClosedReleases(c: Client; p: Port; f: Frame): boolean;
begin
  if FaultOldRelease then return Newer(f.cseq, notedChange[c][p]); end;
  return Newer(f.close, notedTest[c][p]);
end;

procedure Release(c: Client; p: Port);
begin
  if held[c][p] then
    ForwardAfterReturn(c, p, lastChange[c]);
    held[c][p] := false;
    upPend[c][p] := 0;
    undefine notedTest[c][p];
    undefine notedChange[c][p];
  end;
end;

procedure StopReports(c: Client; f: Frame);
begin
  if !known[c] then return; end;
  for q: Port do
    if downPend[c][q] > 0 then
      if FaultAnyChangeStopsReports | (f.open & Newer(f.cseq, downChange[c][q])) then
        downPend[c][q] := 0;
        undefine downTest[c][q];
        undefine downChange[c][q];
      end;
    end;
  end;
end;

-- the actions a topology change takes at a client once it is flushed
procedure TakeChange(c: Client; p: Port; f: Frame; relayed: boolean);
begin
  Flush(c);
  if port[c][1 - p] != Disabled & (relayed | !FaultWindowNeedsRelay) then
    OpenWindow(c, 1 - p, f.cseq);
  end;
  StopReports(c, f);
end;

procedure ClientReceive(c: Client; p: Port; f: Frame; busy: boolean);
var relayed: boolean; acts: boolean; moved: boolean; taken: boolean;
begin
  if (f.kind = LinkDown | f.kind = LinkUp) & f.origin = c then
    error "client received its own link report";
  end;
  Relay(c, 1 - p, f, busy, relayed);

  switch f.kind
  -- A test frame with a newer change acts as that change. The first one
  -- after the client's enable, and one with the restart flag, give the
  -- client the manager's sequences instead and release nothing. They flush
  -- when their change differs from the client's own, because the client's
  -- sequence never moves without a flush.
  case Test:
    Show(c, p, f.cseq);
    if known[c] & !(f.restart & !FaultNoRestartFlag) then
      acts := Newer(f.cseq, lastChange[c]);
      lastTest[c] := Latest(f.tseq, lastTest[c]);
      lastChange[c] := Latest(f.cseq, lastChange[c]);
      if acts & !FaultTestCarryNoFlush then
        TakeChange(c, p, f, relayed);
      end;
      -- a closed test frame releases whether or not it acts as a change,
      -- because the client may have taken its change from an open frame
      if !f.open & !FaultNoTestRelease & (acts | !FaultClosedTestNeedsChange) then
        for q: Port do
          if held[c][q] then
            if ClosedReleases(c, q, f) then Release(c, q); end;
          end;
        end;
      end;
    else
      -- the waits for changes numbered before a restart end
      if known[c] then
        for q: Port do undefine awaited[c][q]; end;
      end;
      moved := !known[c] | f.cseq != lastChange[c];
      taken := false;
      if known[c] & f.restart then taken := lastTest[c] = f.tseq; end;
      known[c] := true;
      lastTest[c] := f.tseq;
      lastChange[c] := f.cseq;
      if moved then
        Flush(c);
        if port[c][1 - p] != Disabled & (relayed | !FaultWindowNeedsRelay) then
          OpenWindow(c, 1 - p, f.cseq);
        end;
      end;
      -- A held port notes one less, so that a round closing from here on is
      -- newer than the note. If the round's other frame was taken already,
      -- it may have passed before the port failed, and the port notes the
      -- round itself.
      for q: Port do
        if held[c][q] then
          notedTest[c][q] := f.tseq;
          if !taken | FaultRestartNoteLess then Older(notedTest[c][q]); end;
          if NotesChange() then notedChange[c][q] := f.cseq; end;
        end;
        -- the failure came before this round, so its reports stay stale
        -- against a round that closes the ring from here on
        if downPend[c][q] > 0 then
          downTest[c][q] := f.tseq;
          Older(downTest[c][q]);
          downChange[c][q] := f.cseq;
        end;
      end;
    end;

    -- Answer a locate frame for a Disabled port, with the frame's sequences,
    -- only when the frame came in on the port that is up. One that came in
    -- on the Disabled port can be followed out through it by the round's
    -- other frame once the port returns, and that round can then close the
    -- ring before the answer arrives with the closing round's sequence.
    if f.locate & !FaultNoLocate then
      for q: Port do
        if port[c][q] = Disabled & port[c][1 - q] != Disabled &
           (q != p | FaultAnswerOnDisabled) then
          downPend[c][q] := ReportRepeats;
          downTest[c][q] := f.tseq;
          downChange[c][q] := f.cseq;
        end;
      end;
    end;

  -- Before its first test frame a client cannot compare sequences, so a
  -- change there releases nothing and stops no report.
  case Change:
    Show(c, p, f.cseq);
    if known[c] then lastChange[c] := Latest(f.cseq, lastChange[c]); end;
    TakeChange(c, p, f, relayed);
    if !known[c] then return; end;
    for q: Port do
      if held[c][q] then
        if FaultAnyChangeReleases & Newer(f.cseq, notedChange[c][q]) then
          Release(c, q);
        elsif !f.open & ClosedReleases(c, q, f) then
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
  ShutWindow(c, p);
  held[c][p] := false;
  undefine notedTest[c][p];
  undefine notedChange[c][p];
  Flush(c);
  upPend[c][p] := 0;
  if port[c][1 - p] != Disabled then
    downPend[c][p] := ReportRepeats;
    if known[c] then
      downTest[c][p] := lastTest[c];
      downChange[c][p] := lastChange[c];
    else
      undefine downTest[c][p];
      undefine downChange[c][p];
    end;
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
  if known[c] then
    notedTest[c][p] := lastTest[c];
    if NotesChange() then notedChange[c][p] := lastChange[c]; end;
  end;
  upPend[c][p] := Repeats;
end;

-- Link-up reports leave by both ring ports, the held one included, since
-- only one of them may lead to the manager.
function UpReportOn(c: Client; p: Port; q: Port): boolean;
begin
  return port[c][q] != Disabled & (q != p | !FaultLinkUpOneWay);
end;

-- whether the frame that port p of station st receives next would be
-- relayed into an other place that a frame holds
function BusyMatters(st: Station; p: Port): boolean;
var far: Station; f: Frame;
begin
  far := PeerStation(st, p);
  if st = 0 | !Occupied(chan[far][1 - p]) then return false; end;
  f := chan[far][1 - p].slot[NextPlace(chan[far][1 - p])];
  return f.kind != Test & chan[st][1 - p].full[OtherPlace];
end;

-- the engine's own frames

function ChangeFrame(): Frame;
var f: Frame;
begin
  undefine f;
  f.kind := Change;
  f.cseq := 0;
  f.open := mode = Open;
  if !isundefined(changeRound) then f.round := changeRound; end;
  if !f.open & !isundefined(closeRound) then f.close := closeRound; end;
  return f;
end;

function DownFrame(c: Client; p: Port): Frame;
var f: Frame;
begin
  undefine f;
  f.kind := LinkDown;
  f.origin := c;
  f.concerned := p;
  f.unknown := !known[c];
  if !isundefined(downTest[c][p]) then f.tseq := downTest[c][p]; end;
  return f;
end;

function UpFrame(c: Client; p: Port): Frame;
var f: Frame;
begin
  undefine f;
  f.kind := LinkUp;
  f.origin := c;
  f.concerned := p;
  if !isundefined(notedTest[c][p]) then f.tseq := notedTest[c][p]; end;
  if !isundefined(notedChange[c][p]) then f.cseq := notedChange[c][p]; end;
  return f;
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
    if chan[st][q].data != NoCopy then error "two copies queued on one link"; end;
    chan[st][q].data := Queued;
  end;
end;

-- link continuity

-- A silent port is Disabled as if its link were down, and its queue
-- discards. It keeps sending continuity frames.
procedure FoundSilent(st: Station; p: Port);
begin
  for pl: Place do
    if chan[st][p].full[pl] then Remove(chan[st][p], pl); end;
  end;
  if chan[st][p].data = Queued then chan[st][p].data := NoCopy; end;
  if st = 0 then ManagerLinkDown(p); else ClientLinkDown(st, p); end;
end;

procedure BecomeSilent(st: Station; p: Port; flag: boolean);
var was: boolean;
begin
  was := Silent(st, p);
  if flag then flagged[st][p] := true; else unheard[st][p] := true; end;
  if !was then FoundSilent(st, p); end;
end;

-- a good frame, or a continuity frame without the flag
procedure Heard(st: Station; p: Port; flag: boolean);
begin
  if flag then flagged[st][p] := false; else unheard[st][p] := false; end;
  if !Silent(st, p) then
    if st = 0 then ManagerLinkUp(p); else ClientLinkUp(st, p); end;
  end;
end;

-- properties

function Reachable(st: Station): boolean;
begin
  switch st
  case 0: return true;
  case 1: return Works(0) | (Works(2) & Works(1));
  case 2: return Works(2) | (Works(0) & Works(1));
  end;
  return false;
end;

function AllWork(): boolean;
begin
  return Works(0) & Works(1) & Works(2);
end;

-- a port that has yet to find its receive direction dead or its
-- neighbour's flag
function Unfound(): boolean;
begin
  return exists st: Station do exists p: Port do
    (Deaf(st, p) & !unheard[st][p]) | FlagComing(st, p)
  end end;
end;

function Quiet(): boolean;
begin
  if probeWanted then return false; end;
  for st: Station do
    for p: Port do
      if chan[st][p].full[OtherPlace] then return false; end;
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
  if !Quiet() | Unfound() then return false; end;
  if AllWork() then
    if mode != Closed | port[0][1] != Blocking then return false; end;
  elsif mode != Open then
    return false;
  end;
  for st: Station do
    for p: Port do
      far := PeerStation(st, p);
      if Works(LinkOf(st, p)) & Reachable(st) & Reachable(far) &
         !(st = 0 & p = 1 & AllWork()) then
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

-- environment: links, restarts, faults, the data frame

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

    -- a silent end is already Disabled and just stops being silent
    if Silent(a, 0) then
      unheard[a][0] := false;
      flagged[a][0] := false;
    elsif a = 0 then
      ManagerLinkDown(0);
    else
      ClientLinkDown(a, 0);
    end;
    if Silent(b, 1) then
      unheard[b][1] := false;
      flagged[b][1] := false;
    elsif b = 0 then
      ManagerLinkDown(1);
    else
      ClientLinkDown(b, 1);
    end;
    Watch();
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
    Watch();
  end;

  -- both directions stop carrying frames while the PHY links stay up
  rule "link silent"
    SilentFaults & SilentLinks & linkUp[l] & faults < MaxFaults & (SilentLink = 3 | SilentLink = l)
  ==>
  begin
    faulty[l][0] := true;
    faulty[(l + 1) % 3][1] := true;
    recent[l][0] := true;
    recent[(l + 1) % 3][1] := true;
    faults := faults + 1;
    Watch();
  end;

  -- An outage that lasts past the 30 us of the silence check is found by
  -- every end that hears nothing before the link comes back. A shorter one
  -- goes unseen at the ends and is left out (see the README).
  rule "link carries frames again"
    repairs < MaxRepairs & (faulty[l][0] | faulty[(l + 1) % 3][1]) &
    (FaultNoContinuity |
     ((!Deaf(l, 0) | unheard[l][0]) & (!Deaf((l + 1) % 3, 1) | unheard[(l + 1) % 3][1])))
  ==>
  begin
    faulty[l][0] := false;
    faulty[(l + 1) % 3][1] := false;
    repairs := repairs + 1;
    Watch();
  end;
end;

-- The restart hold keeps the engine from starting until none of its old
-- test frames or topology changes is left on the ring. Otherwise an old test
-- frame acts as a newer change at a client that has taken the restarted
-- sequences.
rule "manager enabled again"
  restarts < MaxRestarts &
  !exists st: Station do exists p: Port do
     HoldsKind(chan[st][p], Test) | HoldsKind(chan[st][p], Change)
   end end
==>
begin
  restarts := restarts + 1;
  ManagerRestart();
  Watch();
end;

ruleset st: Station; p: Port do
  ruleset pl: Place do
    rule "frame lost"
      FrameLosses & chan[st][p].full[pl] & faults < MaxFaults
    ==>
    begin
      Remove(chan[st][p], pl);
      faults := faults + 1;
      Watch();
    end;
  end;

  -- a data frame lost on the wire, as a control frame lost in its queue
  rule "data frame lost"
    FrameLosses & chan[st][p].data = OnWire & faults < MaxFaults
  ==>
  begin
    chan[st][p].data := NoCopy;
    undefine chan[st][p].spoiled;
    undefine chan[st][p].stale;
    faults := faults + 1;
    Watch();
  end;

  rule "one-way fault"
    SilentFaults & OneWayFaults & linkUp[LinkOf(st, p)] & faults < MaxFaults &
    (SilentLink = 3 | SilentLink = LinkOf(st, p)) & (DeafEnd = 2 | DeafEnd = 1 - p)
  ==>
  begin
    faulty[st][p] := true;
    recent[st][p] := true;
    faults := faults + 1;
    Watch();
  end;

  -- an end that hears nothing can find it at any moment before the repair
  rule "port hears nothing"
    !FaultNoContinuity & Deaf(st, p) & !unheard[st][p]
  ==>
  begin
    BecomeSilent(st, p, false);
    Watch();
  end;

  rule "flagged continuity frame received"
    FlagComing(st, p)
  ==>
  begin
    BecomeSilent(st, p, true);
    Watch();
  end;

  -- a continuity frame, or any other good frame
  rule "port hears again"
    unheard[st][p] & !Deaf(st, p)
  ==>
  begin
    Heard(st, p, false);
    Watch();
  end;

  rule "unflagged continuity frame received"
    flagged[st][p] & !Deaf(st, p) & !unheard[PeerStation(st, p)][1 - p]
  ==>
  begin
    Heard(st, p, true);
    Watch();
  end;

  rule "data frame sent"
    !injected & DataFrames > 0
  ==>
  begin
    injected := true;
    source := st;
    got[st] := true;
    for q: Port do
      if port[st][q] = Forwarding then chan[st][q].data := Queued; end;
    end;
    Watch();
  end;

  -- transmit on port p of station st
  rule "control frame starts"
    FaultSentTestStays &
    Occupied(chan[st][p]) & !chan[st][p].sending & chan[st][p].data != OnWire
  ==>
  begin
    chan[st][p].sending := true;
    chan[st][p].out := NextPlace(chan[st][p]);
    Watch();
  end;

  -- strict priority, and a dequeue check of the port state
  rule "data frame starts"
    chan[st][p].data = Queued & !Occupied(chan[st][p])
  ==>
  begin
    if port[st][p] = Forwarding then
      chan[st][p].data := OnWire;
      chan[st][p].spoiled := false;
      chan[st][p].stale := false;
    else
      chan[st][p].data := NoCopy;
    end;
    Watch();
  end;

  -- receive on port p of station st
  rule "control frame received"
    chan[PeerStation(st, p)][1 - p].sending
  ==>
  var f: Frame; far: Station;
  begin
    far := PeerStation(st, p);
    f := chan[far][1 - p].slot[chan[far][1 - p].out];
    Remove(chan[far][1 - p], chan[far][1 - p].out);
    if !faulty[far][1 - p] then
      if port[st][p] = Disabled & !Silent(st, p) then error "control frame on a disabled port"; end;
      if st = 0 then ManagerReceive(p, f); else ClientReceive(st, p, f, false); end;
      if unheard[st][p] then Heard(st, p, false); end;
    end;
    Watch();
  end;

  -- A handoff is one step. A newer test frame cuts one being handed over
  -- just as it replaces one that waits, and any other frame that arrives
  -- while another is handed over finds the same order either way. What is
  -- left is an urgent frame that finds the other place held by a frame
  -- being handed over, which busy stands for.
  ruleset busy: boolean do
    rule "control frame handed on"
      !FaultSentTestStays & Occupied(chan[PeerStation(st, p)][1 - p]) &
      chan[PeerStation(st, p)][1 - p].data != OnWire &
      (!busy | BusyMatters(st, p))
    ==>
    var f: Frame; far: Station; pl: Place;
    begin
      far := PeerStation(st, p);
      pl := NextPlace(chan[far][1 - p]);
      f := chan[far][1 - p].slot[pl];
      Remove(chan[far][1 - p], pl);
      if !faulty[far][1 - p] then
        if port[st][p] = Disabled & !Silent(st, p) then error "control frame on a disabled port"; end;
        if st = 0 then ManagerReceive(p, f); else ClientReceive(st, p, f, busy); end;
        if unheard[st][p] then Heard(st, p, false); end;
      end;
      Watch();
    end;
  end;

  rule "data frame received"
    chan[PeerStation(st, p)][1 - p].data = OnWire
  ==>
  var far: Station; whole: boolean;
  begin
    far := PeerStation(st, p);
    whole := !faulty[far][1 - p] & !chan[far][1 - p].spoiled &
             port[st][p] = Forwarding & !window[st][p];
    chan[far][1 - p].data := NoCopy;
    undefine chan[far][1 - p].spoiled;
    undefine chan[far][1 - p].stale;
    if whole then Deliver(st, p); end;
    Watch();
  end;

  -- W covers one hop, so the window can shut once the last topology change
  -- or test frame has been handed on and the wait is over
  rule "drop window closes"
    window[st][p] & isundefined(awaited[st][p]) &
    !HoldsKind(chan[st][p], Test) & !HoldsKind(chan[st][p], Change) &
    (st != 0 | changePend[p] = 0)
  ==>
  begin
    window[st][p] := false;
    Watch();
  end;
end;

-- manager timers

-- Handing one frame to the MAC takes a few microseconds, far less than a
-- round, so no handoff spans the start of a round.
function Handing(): boolean;
begin
  return exists st: Station do exists p: Port do chan[st][p].sending end end;
end;

-- A port finds silence within 31 us and flags it to its neighbour within
-- about 17 us more, while a round lasts at least 50 us. A fault from before
-- the last round start has therefore been found at both ends by the next.
function Overdue(): boolean;
begin
  if FaultNoContinuity then return false; end;
  return exists st: Station do exists p: Port do
    (Deaf(st, p) & !unheard[st][p] & !recent[PeerStation(st, p)][1 - p]) |
    (FlagComing(st, p) & faulty[st][p] & !recent[st][p])
  end end;
end;

-- A normal round ends when the next one starts, and ending it with frames
-- still on their way stands for a late round, which uses up a fault. An
-- urgent round lasts at least 60 us, the trip of an urgent frame, so it
-- ends only once both of its frames have returned or been lost.
function IntervalOver(): boolean;
begin
  return !Handing() & !OldInFlight() & !Overdue() &
         (!CurrentInFlight() |
          ((!urgent | FaultShortUrgentRound) & FrameLosses & faults < MaxFaults)) &
         (forall p: Port do changePend[p] < Repeats end);
end;

-- A port is known to be Disabled when one of the manager's own is at the
-- round's end, or a current report that carries the round has arrived.
function KnownDisabled(): boolean;
begin
  return indicated | port[0][0] = Disabled | port[0][1] = Disabled |
         FaultReleaseWithoutIndication;
end;

-- passed: 140 us have gone by since the last urgent round started
-- remember: whether an end seen in one-way loss counts as the first
-- indication once the loss is found in both directions, which the
-- specification leaves open, so both are checked
ruleset passed: boolean; remember: boolean do
  rule "test interval"
    IntervalOver() & (passed | spacing) &
    (!remember | (mode = OneWay & !isundefined(oneEnd)))
  ==>
  var lost: array[Port] of boolean; lostAny: boolean; none: boolean; both: boolean;
      wanted: boolean; arming: boolean; f: Frame;
  begin
    if CurrentInFlight() then faults := faults + 1; end;
    for st: Station do
      for p: Port do recent[st][p] := false; end;
    end;

    -- close the round just ended
    for d: Port do
      lost[d] := sent[d] & !returned[d];
      if returned[d] then missDir[d] := 0;
      elsif lost[d] & missDir[d] < Threshold then missDir[d] := missDir[d] + 1; end;
    end;
    lostAny := lost[0] | lost[1];
    none := !returned[0] & !returned[1];
    both := returned[0] & returned[1];
    if !none then missAll := 0; end;
    for d: Port do
      if lost[d] & missAll < Threshold then missAll := missAll + 1; end;
    end;

    -- Test-frame loss alone never opens the ring, because the outage that
    -- caused it may already be over.
    switch mode
    case Closed:
      if missAll >= Threshold & urgent & lostAny then
        if FaultLossOpens then OpenRing(); else mode := Loss; end;
      elsif !FaultSharedCountOnly & urgent &
            exists d: Port do missDir[d] >= Threshold & lost[d] end then
        mode := OneWay;
        undefine oneEnd;
      end;
    -- A round back both ways ends the loss state only while both of the
    -- manager's ring ports are up. Its frames can pass a port that goes
    -- down behind them, and in one-way loss that port was only one end.
    case Loss, OneWay:
      if both & ((port[0][0] != Disabled & port[0][1] != Disabled) | FaultLossEndsPortDown) then
        mode := Closed;
        undefine oneEnd;
      elsif mode = OneWay & missAll >= Threshold & urgent & lostAny & !FaultOneWayStaysShut then
        if FaultLossOpens | remember then
          OpenRing();
        else
          mode := Loss;
          undefine oneEnd;
        end;
      end;
    case Open:
      if urgent & none & KnownDisabled() then
        if probe then
          AnnounceChange();
          changeRound := 0;
        end;
        for p: Port do
          if back[p] = Armed then
            ForwardAfterReturn(0, p, 0);
            back[p] := Steady;
          end;
        end;
      end;
    end;

    -- send the next pair
    AgeRounds();
    if passed then spacing := false; end;
    wanted := lostAny | exists p: Port do back[p] = Waiting end;
    if !FaultProbeNotUrgent then wanted := wanted | probeWanted; end;
    urgent := wanted & !spacing;
    arming := false;
    if urgent then
      spacing := true;
      for p: Port do
        if back[p] = Waiting then
          back[p] := Armed;
          arming := true;
        end;
      end;
    end;
    if urgent | FaultProbeNotUrgent then
      probe := probeWanted;
      probeWanted := false;
    else
      probe := false;
    end;
    fresh := mode = Open;
    indicated := false;

    undefine f;
    f.kind := Test;
    f.tseq := 0;
    f.cseq := 0;
    f.open := mode != Closed;
    if !f.open & !isundefined(closeRound) then f.close := closeRound; end;
    f.urgent := urgent;
    f.restart := restarting;
    f.locate := mode = Loss | mode = OneWay | (urgent & (mode = Closed | probe | arming));
    if f.locate & restarting & isundefined(firstLocate) then firstLocate := 0; end;
    for p: Port do
      returned[p] := false;
      sent[p] := port[0][p] != Disabled;
      if sent[p] then Enqueue(chan[0][p], f); end;
    end;
    Watch();
  end;
end;

rule "topology change sent"
  (exists p: Port do changePend[p] > 0 end) &
  (forall p: Port do changePend[p] = 0 | Accepts(chan[0][p], ChangeFrame()) end)
==>
var f: Frame;
begin
  f := ChangeFrame();
  for p: Port do
    if changePend[p] > 0 then
      Enqueue(chan[0][p], f);
      changePend[p] := changePend[p] - 1;
      OpenWindow(0, p, 0);
    end;
  end;
  Watch();
end;

-- A client enabled again starts with no held port, no report and no
-- sequences until its first test frame. A port that is down counts as
-- failing, and a silent one as heard. A client that holds a port forgets
-- the hold, which loops the ring when both ends of a returned link are
-- enabled again while it is open, so only a client without a held port is
-- enabled again here.
ruleset c: Client do
  rule "client enabled again"
    clientRestarts < MaxClientRestarts & !held[c][0] & !held[c][1]
  ==>
  begin
    clientRestarts := clientRestarts + 1;
    known[c] := false;
    undefine lastTest[c];
    undefine lastChange[c];
    for p: Port do
      held[c][p] := false;
      upPend[c][p] := 0;
      downPend[c][p] := 0;
      undefine notedTest[c][p];
      undefine notedChange[c][p];
      undefine downTest[c][p];
      undefine downChange[c][p];
      ShutWindow(c, p);
      undefine shown[c][p];
      if Silent(c, p) then
        unheard[c][p] := false;
        flagged[c][p] := false;
      end;
      if linkUp[LinkOf(c, p)] then port[c][p] := Forwarding; end;
    end;
    for p: Port do
      if port[c][p] = Disabled then ClientLinkDown(c, p); end;
    end;
    Watch();
  end;
end;

-- client timers

ruleset c: Client; p: Port do
  -- A report without sequences is never stale, so it is taken only while
  -- its port is still Disabled, and is otherwise dropped. A frame that
  -- crosses the link after it comes back is then relayed behind the report.
  rule "link-down report sent"
    downPend[c][p] > 0 & port[c][1 - p] != Disabled &
    (Accepts(chan[c][1 - p], DownFrame(c, p)) |
     (!known[c] & port[c][p] != Disabled & !FaultFlaggedAnyTime))
  ==>
  begin
    if known[c] | port[c][p] = Disabled | FaultFlaggedAnyTime then
      Enqueue(chan[c][1 - p], DownFrame(c, p));
    end;
    downPend[c][p] := downPend[c][p] - 1;
    if downPend[c][p] = 0 then
      undefine downTest[c][p];
      undefine downChange[c][p];
    end;
    Watch();
  end;

  rule "link-up report sent"
    upPend[c][p] > 0 & (exists q: Port do UpReportOn(c, p, q) end) &
    (forall q: Port do !UpReportOn(c, p, q) | Accepts(chan[c][q], UpFrame(c, p)) end)
  ==>
  begin
    for q: Port do
      if UpReportOn(c, p, q) then Enqueue(chan[c][q], UpFrame(c, p)); end;
    end;

    -- a held port goes on reporting, because relays may drop every copy
    if !held[c][p] | FaultFiniteLinkUp then upPend[c][p] := upPend[c][p] - 1; end;
    Watch();
  end;
end;

-- An open ring whose link l has just come back: its ends are held or
-- marked returned, and the change of the opening has reached every switch.
-- The round under way lost its frames at the break.
procedure LinkReturned(l: Link);
var st: Station; q: Port;
begin
  mode := Open;
  undefine closeRound;
  fresh := true;
  port[0][1] := Forwarding;
  for p: Port do
    sent[p] := LinkOf(0, p) != l;
    returned[p] := false;
  end;
  for e: Port do
    if e = 0 then st := l; q := 0; else st := (l + 1) % 3; q := 1; end;
    port[st][q] := Blocking;
    if st = 0 then
      back[q] := Waiting;
    else
      held[st][q] := true;
      notedTest[st][q] := 0;
      if NotesChange() then notedChange[st][q] := 0; end;
      upPend[st][q] := Repeats;
    end;
  end;
end;

startstate "start"
begin
  undefine port;
  undefine chan;
  undefine awaited;
  undefine shown;
  for st: Station do
    for p: Port do
      port[st][p] := Forwarding;
      Empty(chan[st][p]);
      window[st][p] := false;
      faulty[st][p] := false;
      unheard[st][p] := false;
      flagged[st][p] := false;
      recent[st][p] := false;
    end;
  end;
  port[0][1] := Blocking;
  for l: Link do linkUp[l] := true; end;
  faults := 0;
  events := 0;
  restarts := 0;
  repairs := 0;

  mode := Closed;
  for p: Port do
    sent[p] := true;
    returned[p] := true;
    missDir[p] := 0;
    changePend[p] := 0;
    back[p] := Steady;
  end;
  missAll := 0;
  urgent := false;
  spacing := false;
  restarting := false;
  fresh := false;
  probe := false;
  probeWanted := false;
  indicated := false;
  undefine firstLocate;
  closeRound := 0;
  undefine changeRound;
  undefine oneEnd;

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
    known[c] := true;
  end;
  clientRestarts := 0;

  injected := false;
  undefine source;
  for st: Station do got[st] := false; end;
  undefine learned;

  if ReturnedLink < 3 then LinkReturned(ReturnedLink); end;
end;

-- A ring with every port Forwarding loops only if one way round it carries
-- frames on every link.
invariant "no data loop"
  (exists st: Station do exists p: Port do port[st][p] != Forwarding end end) |
  (forall p: Port do exists st: Station do faulty[st][p] end end);

invariant "closed ring blocks at the secondary only"
  (mode != Closed | (port[0][1] = Blocking & port[0][0] = Forwarding)) &
  ((mode != Loss & mode != OneWay) | port[0][1] != Forwarding);

invariant "held ports block"
  forall c: Client do forall p: Port do !held[c][p] | port[c][p] = Blocking end end;

invariant "no stale entry once settled"
  !Settled() | NoStale();

-- checked once every link event and restart has been used, so each size
-- checks its own number of events
liveness "ring settles after the last link event"
  events < MaxLinkEvents | restarts < MaxRestarts | clientRestarts < MaxClientRestarts |
  Settled();
