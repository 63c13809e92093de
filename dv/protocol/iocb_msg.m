-- ============================================================================
-- iocb_msg.m : fabric message model, two bridges and one home
-- ============================================================================

const
  NB       : 2;   -- bridges
  NL       : 3;   -- lines
  NS       : 2;   -- write records per bridge, also writes issued per bridge
  NW1      : 2;   -- writes issued by bridge 1
  NRES     : 2;   -- home grant resources
  QD       : 1;   -- lane depth
  DQD      : 1;   -- DAT.O lane depth
  RLIM     : 1;   -- retry limit
  MAXV     : 5;   -- data versions per line
  NRD      : 2;   -- read slots per bridge
  RTAG     : NS;  -- tag of the first read tracker

  -- events of a run, set per configuration by run_models.sh
  PHANTOM  : 1;   -- phantom agent on line 0
  READS    : 1;   -- reads by bridge 0, at most NRD
  RDLAST   : 1;   -- reads may also go to the last line
  RELAXED  : 1;   -- second write of bridge 0 may be relaxed
  PARTIAL  : 1;   -- second write of bridge 0 may be partial
  ERRORS   : 0;   -- ERROR on a write request
  TIMEOUTS : 0;   -- timeouts
  SPURIOUS : 0;   -- RETRY with a resource free
  POISON   : 0;   -- poisoned line at the home
  COMPERR  : 0;   -- COMP with error
  FAULTS   : 1;   -- faults of the enabled kinds per run
  RDSHORT  : 0;   -- a read needs a free grant resource
  CLEARS   : 0;   -- containment clears per run
  CLEARREAD: 0;   -- a read may be accepted in the cycle of a clear
  PROGRESS : 1;   -- check that the drained state stays reachable

type
  Bid  : 0..NB-1;
  Lid  : 0..NL-1;
  Sid  : 0..NS-1;
  Tag  : 0..NS+NRD-1;
  Rid  : 0..NRD-1;
  Ver  : 0..MAXV;
  Seq  : 0..NS+1;
  Cnt  : 0..NS+2;
  Win  : 0..CLEARS;

  RecSt : enum {
    R_FREE, R_CHAIN, R_SENDQ, R_REQ, R_RETRIED, R_GRANTED, R_CANCELQ,
    R_COMMITTED, R_ORPH_REQ, R_ORPH_COMP, R_WAITPRED, R_ENDED
  };

  RdSt : enum {
    D_NONE, D_GATE, D_SENDQ, D_REQ, D_RETRIED, D_ORPH, D_DONE
  };

  MsgT : enum {
    M_GFULL, M_GPART, M_CANCEL, M_CRDRET, M_READ,
    M_GRANT, M_GDATA, M_RETRY, M_ERROR, M_CRDGRANT, M_SNP,
    M_COMP, M_COMPERR, M_RDATA, M_COMMIT, M_RELEASED, M_CANCELLED
  };

  Msg : record
    t        : MsgT;
    tag      : Tag;
    line     : Lid;
    credited : boolean;
    ver      : Ver;
    poison   : boolean;
  end;

  Queue : record
    n : 0..DQD;
    m : array [0..DQD-1] of Msg;
  end;

  Rec : record
    st       : RecSt;
    line     : Lid;
    strict   : boolean;
    part     : boolean;
    seq      : Seq;
    credited : boolean;   -- defined in R_SENDQ only
    retries  : 0..RLIM;
    live     : boolean;   -- tracker not yet retired
    failed   : boolean;   -- tracker retires failed
    gver     : Ver;       -- line version carried by GRANT_DATA
    gpois    : boolean;   -- poison carried by GRANT_DATA
  end;

  Read : record
    st       : RdSt;
    line     : Lid;
    stamp    : Seq;
    age      : 0..NS;     -- writes accepted before the read
    clears   : Win;       -- windows closed before the read
    epoch    : 0..1;      -- read epoch at acceptance
    cred     : boolean;
    retries  : 0..RLIM;
  end;

  Bridge : record
    rec      : array [Sid] of Rec;
    issued   : 0..NS;
    seqctr   : Seq;       -- youngest strict write accepted
    cseq     : Seq;       -- youngest strict write retired
    crdret   : Cnt;

    -- reads in acceptance order, fields undefined outside a read
    rq       : array [Rid] of Read;

    -- containment windows, only the latest may be open
    nwin     : 0..CLEARS+1;
    wopen    : boolean;
    wfirst   : array [Win] of Seq;
    wlast    : array [Win] of Seq;

    -- read gate, one epoch bit per read
    repoch   : 0..1;      -- current read epoch
    seen     : boolean;   -- clear taken, epoch step in the next cycle
    pending  : boolean;   -- clear waits for reads of the previous epoch
    curfirst : Seq;       -- first number of the window that the clear closed
    prevfirst: Seq;       -- judges reads of the previous epoch

    -- lanes out
    reqw     : Queue;
    reqr     : Queue;
    rsps     : Queue;
    dato     : Queue;

    -- lanes in, SNP and RSP.A share one ordered queue
    hq       : Queue;
    rspc     : Queue;
    dati     : Queue;
  end;

  PhSt : enum { P_I, P_S, P_M };

  Grant : record
    live : boolean;
    b    : Bid;
    tag  : Sid;
  end;

var
  br       : array [Bid] of Bridge;
  mem      : array [Lid] of Ver;
  latest   : array [Lid] of Ver;
  pst      : array [Lid] of PhSt;
  pver     : array [Lid] of Ver;
  pwant    : array [Lid] of boolean;
  mpois    : array [Lid] of boolean;
  gnt      : array [Lid] of Grant;
  snp      : array [Bid] of array [Lid] of boolean;
  freeres  : 0..NRES;
  reserved : 0..NRES;
  owed     : array [Bid] of Cnt;

  -- budgets for rare events
  faultbud : 0..FAULTS;
  clrbud   : 0..CLEARS;
  phbud    : 0..1;

  -- ghosts
  anyfail  : boolean;
  outfault : boolean;   -- ERROR, RETRY or a timeout seen
  wapplied : array [Bid] of array [Sid] of boolean;
  wsent    : array [Bid] of array [Sid] of boolean;
  wtime    : array [Sid] of Ver;   -- bridge 0, kept while a read is open
  clearseq : array [Bid] of Seq;   -- strict sequence at the latest clear
  rack     : array [Bid] of array [Rid] of Seq;       -- clearseq at read acceptance
  rin      : array [Bid] of array [Rid] of boolean;   -- window open at acceptance, at or below the stamp
  rhit     : array [Bid] of array [Rid] of boolean;   -- a window opened at or below the stamp since
  rsame    : array [Bid] of array [Rid] of boolean;   -- accepted in the cycle of a clear

-- ============================================================================
-- Queues
-- ============================================================================

procedure Push(var q : Queue; t : MsgT; tag : Tag; l : Lid; cr : boolean; v : Ver);
begin
  assert q.n < DQD "lane overflow";
  q.m[q.n].t := t;
  q.m[q.n].tag := tag;
  q.m[q.n].line := l;
  q.m[q.n].credited := cr;
  q.m[q.n].ver := v;
  q.m[q.n].poison := false;
  q.n := q.n + 1;
end;

procedure MarkPoison(var q : Queue; p : boolean);
begin
  q.m[q.n-1].poison := p;
end;

procedure PushNoLine(var q : Queue; t : MsgT);
begin
  assert q.n < DQD "lane overflow";
  q.m[q.n].t := t;
  q.m[q.n].tag := 0;
  undefine q.m[q.n].line;
  q.m[q.n].credited := false;
  q.m[q.n].ver := 0;
  q.m[q.n].poison := false;
  q.n := q.n + 1;
end;

procedure Pop(var q : Queue);
begin
  for i : 0..DQD-1 do
    if i + 1 < q.n then
      q.m[i] := q.m[i+1];
    endif;
  endfor;
  q.n := q.n - 1;
  undefine q.m[q.n];
end;

function Room(q : Queue) : boolean;
begin
  return q.n < QD;
end;

function RoomData(q : Queue) : boolean;
begin
  return q.n < DQD;
end;

-- ============================================================================
-- Bridge helpers
-- ============================================================================

function IsHead(b : Bid; s : Sid) : boolean;
begin
  return forall o : Sid do o < s -> !br[b].rec[o].live endforall;
end;

function LatestOpen(b : Bid) : boolean;
begin
  return br[b].nwin > 0 & br[b].wopen;
end;

function Closed(b : Bid) : 0..CLEARS+1;
begin
  if LatestOpen(b) then
    return br[b].nwin - 1;
  endif;
  return br[b].nwin;
end;

function InWindow(b : Bid; q : Seq) : boolean;
begin
  return exists w : Win do
    w < br[b].nwin & q >= br[b].wfirst[w]
    & ((w = br[b].nwin - 1 & br[b].wopen) | q <= br[b].wlast[w])
  endexists;
end;

function Contained(b : Bid; s : Sid) : boolean;
begin
  return br[b].rec[s].strict & InWindow(b, br[b].rec[s].seq);
end;

-- A read of the previous epoch is judged by the first number of the window
-- whose clear ended that epoch, because later windows never start below it.
-- A read of the current epoch is judged by the open window, or by the window
-- that the latest clear closed while that clear is not yet through.
function ReadContained(b : Bid; k : Rid) : boolean;
begin
  alias g : br[b]; r : br[b].rq[k] do
    if r.epoch != g.repoch then
      return g.prevfirst <= r.stamp;
    elsif g.seen | g.pending then
      return g.curfirst <= r.stamp;
    else
      return LatestOpen(b) & g.wfirst[g.nwin - 1] <= r.stamp;
    endif;
  endalias;
end;

-- reads leave the AR queue in acceptance order
function GateHead(b : Bid; k : Rid) : boolean;
begin
  return forall j : Rid do j < k -> br[b].rq[j].st != D_GATE endforall;
end;

function PreviousWaiting(b : Bid) : boolean;
begin
  return exists k : Rid do
    br[b].rq[k].st = D_GATE & br[b].rq[k].epoch != br[b].repoch
  endexists;
end;

-- ARREADY is low in the cycle after a clear, and while the clear waits
function HoldAR(b : Bid) : boolean;
begin
  return br[b].seen | br[b].pending;
end;

function ReadsDone(b : Bid) : boolean;
begin
  return forall k : Rid do br[b].rq[k].st = D_DONE endforall;
end;

-- an older record of the same line has not ended
function PredLive(b : Bid; s : Sid) : boolean;
begin
  return exists o : Sid do
    o < s & br[b].rec[o].st != R_FREE & br[b].rec[o].st != R_ENDED
          & br[b].rec[o].line = br[b].rec[s].line
  endexists;
end;

procedure OpenWindow(b : Bid);
begin
  if !LatestOpen(b) then
    assert br[b].nwin <= CLEARS "window count";
    br[b].wfirst[br[b].nwin] := br[b].cseq + 1;
    br[b].nwin := br[b].nwin + 1;
    br[b].wopen := true;
    for k : Rid do
      if br[b].rq[k].st = D_GATE & br[b].cseq + 1 <= br[b].rq[k].stamp then
        rhit[b][k] := true;
      endif;
    endfor;
  endif;
end;

-- line, strict and seq stay for the read check
procedure EndRec(b : Bid; s : Sid);
begin
  br[b].rec[s].st := R_ENDED;
  undefine br[b].rec[s].credited;
  undefine br[b].rec[s].retries;
  undefine br[b].rec[s].gver;
  undefine br[b].rec[s].gpois;
  undefine br[b].rec[s].part;
end;

procedure AdvanceEpoch(b : Bid);
begin
  br[b].repoch := 1 - br[b].repoch;
  br[b].prevfirst := br[b].curfirst;
  br[b].pending := false;
  undefine br[b].curfirst;
end;

-- the clear closes the window at the strict sequence of its cycle
procedure ClearWindow(b : Bid);
begin
  clrbud := clrbud - 1;
  br[b].wopen := false;
  br[b].wlast[br[b].nwin - 1] := br[b].seqctr;
  clearseq[b] := br[b].seqctr;
  if !br[b].pending then
    br[b].curfirst := br[b].wfirst[br[b].nwin - 1];
  endif;
  br[b].seen := true;
end;

procedure AcceptRead(b : Bid; k : Rid; l : Lid);
begin
  alias r : br[b].rq[k] do
    r.st := D_GATE;
    r.line := l;
    r.stamp := br[b].seqctr;
    r.age := br[b].issued;
    r.clears := Closed(b);
    r.epoch := br[b].repoch;
    r.cred := false;
    r.retries := 0;
    rin[b][k] := LatestOpen(b) & br[b].wfirst[br[b].nwin - 1] <= r.stamp;
  endalias;
  rack[b][k] := clearseq[b];
  rhit[b][k] := false;
  rsame[b][k] := false;
end;

procedure ReadDone(b : Bid; k : Rid);
begin
  undefine br[b].rq[k];
  br[b].rq[k].st := D_DONE;
  undefine rack[b][k];
  undefine rin[b][k];
  undefine rhit[b][k];
  undefine rsame[b][k];
  if ReadsDone(0) then
    undefine wtime;
  endif;
end;

procedure Commit(b : Bid; s : Sid);
begin
  alias r : br[b].rec[s] do
    if r.part then
      Push(br[b].dato, M_COMMIT, s, r.line, false, r.gver);
      MarkPoison(br[b].dato, r.gpois);
    else
      Push(br[b].dato, M_COMMIT, s, r.line, false, 0);
    endif;
    wsent[b][s] := true;
    r.st := R_COMMITTED;
    r.live := false;
    undefine r.gver;
    undefine r.gpois;
    undefine r.retries;
    if r.strict then
      br[b].cseq := r.seq;
    endif;
  endalias;
end;

-- ============================================================================
-- Home helpers
-- ============================================================================

function SnoopPending(l : Lid) : boolean;
begin
  return exists b : Bid do snp[b][l] endexists;
end;

function OwedAny() : boolean;
begin
  return exists b : Bid do owed[b] > 0 endexists;
end;

function Busy(l : Lid) : boolean;
begin
  return gnt[l].live | SnoopPending(l);
end;

-- a request or a phantom waits for line l
function Waiter(l : Lid) : boolean;
begin
  return pwant[l]
    | exists b : Bid do
        (br[b].reqw.n > 0
           & (br[b].reqw.m[0].t = M_GFULL | br[b].reqw.m[0].t = M_GPART)
           & br[b].reqw.m[0].line = l)
      | (br[b].reqr.n > 0 & br[b].reqr.m[0].line = l)
      endexists;
end;

-- write back a dirty copy and invalidate every other copy
procedure MakeCurrent(l : Lid);
begin
  if pst[l] = P_M then
    mem[l] := pver[l];
  endif;
  pst[l] := P_I;
  undefine pver[l];
end;

procedure HomeGrant(b : Bid; s : Sid; l : Lid; part : boolean);
begin
  MakeCurrent(l);
  gnt[l].live := true;
  gnt[l].b := b;
  gnt[l].tag := s;
  if part then
    Push(br[b].hq, M_GDATA, s, l, false, mem[l]);
    MarkPoison(br[b].hq, mpois[l]);
  else
    Push(br[b].hq, M_GRANT, s, l, false, 0);
  endif;
end;

procedure EndGrant(l : Lid);
begin
  gnt[l].live := false;
  undefine gnt[l].b;
  undefine gnt[l].tag;
  freeres := freeres + 1;
end;

-- ============================================================================
-- Start
-- ============================================================================

startstate "reset"
begin
  for b : Bid do
    for s : Sid do
      undefine br[b].rec[s];
      br[b].rec[s].st := R_FREE;
      br[b].rec[s].live := false;
      wapplied[b][s] := false;
      wsent[b][s] := false;
    endfor;
    br[b].issued := 0;
    br[b].seqctr := 0;
    br[b].cseq := 0;
    br[b].crdret := 0;
    for k : Rid do
      undefine br[b].rq[k];
      if b = 0 & k < READS then
        br[b].rq[k].st := D_NONE;
      else
        br[b].rq[k].st := D_DONE;
      endif;
      undefine rack[b][k];
      undefine rin[b][k];
      undefine rhit[b][k];
      undefine rsame[b][k];
    endfor;
    br[b].nwin := 0;
    br[b].wopen := false;
    undefine br[b].wfirst;
    undefine br[b].wlast;
    br[b].repoch := 0;
    br[b].seen := false;
    br[b].pending := false;
    undefine br[b].curfirst;
    undefine br[b].prevfirst;
    clearseq[b] := 0;
    undefine br[b].reqw;
    br[b].reqw.n := 0;
    undefine br[b].reqr;
    br[b].reqr.n := 0;
    undefine br[b].rsps;
    br[b].rsps.n := 0;
    undefine br[b].dato;
    br[b].dato.n := 0;
    undefine br[b].hq;
    br[b].hq.n := 0;
    undefine br[b].rspc;
    br[b].rspc.n := 0;
    undefine br[b].dati;
    br[b].dati.n := 0;
    owed[b] := 0;
    for l : Lid do
      snp[b][l] := false;
    endfor;
  endfor;
  for l : Lid do
    mem[l] := 0;
    latest[l] := 0;
    pst[l] := P_I;
    undefine pver[l];
    pwant[l] := false;
    mpois[l] := false;
    gnt[l].live := false;
    undefine gnt[l].b;
    undefine gnt[l].tag;
  endfor;
  undefine wtime;
  freeres := NRES;
  reserved := 0;
  if ERRORS + TIMEOUTS + SPURIOUS + POISON + COMPERR > 0 then
    faultbud := FAULTS;
  else
    faultbud := 0;
  endif;
  clrbud := CLEARS;
  phbud := PHANTOM;
  anyfail := false;

  -- Stays true where COMP errors are off, so the other runs keep their states.
  outfault := COMPERR = 0;
end;

-- ============================================================================
-- Bridge: acceptance
-- ============================================================================

-- Every write is a full strict line except the second write of bridge 0. A
-- first write goes to line 0 on bridge 0 and to line 0 or 1 on bridge 1.
ruleset b : Bid; l : Lid; strict : boolean; part : boolean do
  rule "accept write"
    br[b].issued < NS & (b = 0 | br[b].issued < NW1)
    & (strict | (RELAXED = 1 & b = 0 & br[b].issued = 1))
    & (!part | (PARTIAL = 1 & b = 0 & br[b].issued = 1))
    & (br[b].issued > 0 | l = 0 | (b = 1 & l = 1))
  ==>
  var s : Sid;
  begin
    s := br[b].issued;
    alias r : br[b].rec[s] do
      r.line := l;
      r.strict := strict;
      r.part := part;
      r.live := true;
      r.failed := false;
      r.retries := 0;
      if strict then
        br[b].seqctr := br[b].seqctr + 1;
        r.seq := br[b].seqctr;
      endif;
      if PredLive(b, s) then
        r.st := R_CHAIN;
      else
        r.st := R_SENDQ;
        r.credited := false;
      endif;
    endalias;
    br[b].issued := br[b].issued + 1;
  end;
endruleset;

-- line 0 or the last line, in slot order
ruleset b : Bid; k : Rid; l : Lid do
  rule "accept read"
    br[b].rq[k].st = D_NONE & (l = 0 | (RDLAST = 1 & l = NL-1))
    & (forall j : Rid do j < k -> br[b].rq[j].st != D_NONE endforall)
    & !HoldAR(b)
  ==>
  begin
    AcceptRead(b, k, l);
  end;

  -- The read counts as accepted no later than the clear, so it takes the
  -- epoch and the window as they were at the start of the cycle.
  rule "accept read in the cycle of a clear"
    CLEARREAD = 1 & br[b].rq[k].st = D_NONE & (l = 0 | (RDLAST = 1 & l = NL-1))
    & (forall j : Rid do j < k -> br[b].rq[j].st != D_NONE endforall)
    & !HoldAR(b) & LatestOpen(b) & clrbud > 0
  ==>
  begin
    AcceptRead(b, k, l);
    rsame[b][k] := true;
    ClearWindow(b);
  end;
endruleset;

-- ============================================================================
-- Bridge: chains and record ends
-- ============================================================================

ruleset b : Bid; s : Sid do
  rule "chain wake"
    br[b].rec[s].st = R_CHAIN & !PredLive(b, s)
  ==>
  begin
    br[b].rec[s].st := R_SENDQ;
    br[b].rec[s].credited := false;
  end;

  rule "end after predecessor"
    br[b].rec[s].st = R_WAITPRED & !PredLive(b, s)
  ==>
  begin
    EndRec(b, s);
  end;
endruleset;

-- ============================================================================
-- Bridge: ordering engine
-- ============================================================================

ruleset b : Bid; s : Sid do
  rule "commit"
    br[b].rec[s].st = R_GRANTED & br[b].rec[s].live & !br[b].rec[s].failed
    & (!br[b].rec[s].strict | IsHead(b, s)) & !Contained(b, s)
    & RoomData(br[b].dato)
  ==>
  begin
    Commit(b, s);
  end;

  -- A failed line retires only as the head, so the window opens before
  -- any younger strict line can commit. A line inside a window opens none,
  -- even when it also failed on its own.
  rule "retire failed"
    br[b].rec[s].live & (br[b].rec[s].failed | Contained(b, s)) & IsHead(b, s)
  ==>
  begin
    alias r : br[b].rec[s] do
      anyfail := true;
      if r.failed & !Contained(b, s) then
        OpenWindow(b);
      endif;
      r.live := false;
      if r.strict then
        br[b].cseq := r.seq;
      endif;
      if r.st = R_GRANTED then
        r.st := R_CANCELQ;
        undefine r.gver;
        undefine r.gpois;
      elsif r.st = R_REQ then
        r.st := R_ORPH_REQ;
      elsif r.st = R_SENDQ & r.credited then
        br[b].crdret := br[b].crdret + 1;
        r.st := R_WAITPRED;
      elsif r.st = R_CHAIN | r.st = R_SENDQ | r.st = R_RETRIED then
        r.st := R_WAITPRED;
      endif;
      undefine r.credited;
    endalias;
  end;
endruleset;

ruleset b : Bid do
  -- APB writes are at least two cycles apart
  rule "contain clear"
    LatestOpen(b) & clrbud > 0 & !br[b].seen
  ==>
  begin
    ClearWindow(b);
  end;

  rule "clear seen"
    br[b].seen
  ==>
  begin
    br[b].seen := false;
    if PreviousWaiting(b) then
      br[b].pending := true;
    else
      AdvanceEpoch(b);
    endif;
  end;

  rule "epoch advance"
    br[b].pending & !br[b].seen & !PreviousWaiting(b)
  ==>
  begin
    AdvanceEpoch(b);
  end;
endruleset;

-- ============================================================================
-- Bridge: read gate
-- ============================================================================

ruleset b : Bid; k : Rid do
  rule "read gate"
    br[b].rq[k].st = D_GATE & GateHead(b, k) & br[b].cseq >= br[b].rq[k].stamp
  ==>
  begin
    if ReadContained(b, k) then
      assert rin[b][k] | rhit[b][k] "read outside every window answered by containment";
      ReadDone(b, k);
      anyfail := true;
    else
      assert !rin[b][k] & !rhit[b][k] "read in a window answered from the fabric";

      -- every lost strict write at or below the stamp was cleared before the read
      for s : Sid do
        if s < br[b].rq[k].age & br[b].rec[s].strict
           & br[b].rec[s].seq <= br[b].rq[k].stamp & !wsent[b][s] then
          assert br[b].rec[s].seq <= rack[b][k] "read stamped in an uncleared window answered OKAY";
        endif;
      endfor;
      br[b].rq[k].st := D_SENDQ;
    endif;
  end;
endruleset;

-- ============================================================================
-- Bridge: outbound lanes
-- ============================================================================

ruleset b : Bid; s : Sid do
  rule "send grant request"
    br[b].rec[s].st = R_SENDQ & Room(br[b].reqw)
  ==>
  begin
    alias r : br[b].rec[s] do
      if r.part then
        Push(br[b].reqw, M_GPART, s, r.line, r.credited, 0);
      else
        Push(br[b].reqw, M_GFULL, s, r.line, r.credited, 0);
      endif;
      undefine r.credited;
      r.st := R_REQ;
    endalias;
  end;

  rule "send cancel"
    br[b].rec[s].st = R_CANCELQ & Room(br[b].reqw)
  ==>
  begin
    Push(br[b].reqw, M_CANCEL, s, br[b].rec[s].line, false, 0);
    EndRec(b, s);
  end;
endruleset;

ruleset b : Bid do
  rule "send credit return"
    br[b].crdret > 0 & Room(br[b].reqw)
  ==>
  begin
    PushNoLine(br[b].reqw, M_CRDRET);
    br[b].crdret := br[b].crdret - 1;
  end;

endruleset;

ruleset b : Bid; k : Rid do
  rule "send read"
    br[b].rq[k].st = D_SENDQ & Room(br[b].reqr)
  ==>
  begin
    Push(br[b].reqr, M_READ, RTAG + k, br[b].rq[k].line, br[b].rq[k].cred, 0);
    br[b].rq[k].cred := false;
    br[b].rq[k].st := D_REQ;
  end;
endruleset;

-- ============================================================================
-- Bridge: timeouts
-- ============================================================================

ruleset b : Bid; s : Sid do
  rule "timeout request"
    br[b].rec[s].st = R_REQ & TIMEOUTS = 1 & faultbud > 0 & b = 0
  ==>
  begin
    faultbud := faultbud - 1;
    anyfail := true;
    outfault := true;
    br[b].rec[s].st := R_ORPH_REQ;
    if br[b].rec[s].live then
      br[b].rec[s].failed := true;
    endif;
  end;

  rule "timeout completion"
    br[b].rec[s].st = R_COMMITTED & TIMEOUTS = 1 & faultbud > 0 & b = 0
  ==>
  begin
    faultbud := faultbud - 1;
    anyfail := true;
    outfault := true;
    br[b].rec[s].st := R_ORPH_COMP;
  end;
endruleset;

ruleset b : Bid; k : Rid do
  rule "timeout read"
    br[b].rq[k].st = D_REQ & TIMEOUTS = 1 & faultbud > 0 & b = 0
  ==>
  begin
    faultbud := faultbud - 1;
    anyfail := true;
    outfault := true;
    br[b].rq[k].st := D_ORPH;
  end;
endruleset;

-- ============================================================================
-- Bridge: home-to-bridge ordered lane (SNP and RSP.A)
-- ============================================================================

-- oldest retried request by acceptance order, reads and writes together
procedure CreditGrant(b : Bid);
var found : boolean;
begin
  found := false;
  for s : 0..NS do
    for k : Rid do
      if !found & br[b].rq[k].st = D_RETRIED & br[b].rq[k].age <= s then
        found := true;
        br[b].rq[k].st := D_SENDQ;
        br[b].rq[k].cred := true;
      endif;
    endfor;
    if !found & s < NS then
      if br[b].rec[s].st = R_RETRIED then
        found := true;
        br[b].rec[s].st := R_SENDQ;
        br[b].rec[s].credited := true;
      endif;
    endif;
  endfor;
  if !found then
    br[b].crdret := br[b].crdret + 1;
  endif;
end;

procedure WriteResponse(b : Bid; s : Sid; t : MsgT; v : Ver; p : boolean);
begin
  alias r : br[b].rec[s] do
    if r.st = R_REQ then
      if t = M_GRANT | t = M_GDATA then
        r.st := R_GRANTED;
        if t = M_GDATA then
          r.gver := v;
          r.gpois := p;
        endif;
      elsif t = M_RETRY then
        if r.retries < RLIM then
          r.retries := r.retries + 1;
          r.st := R_RETRIED;
        else
          r.failed := true;
          anyfail := true;
          r.st := R_WAITPRED;
        endif;
      else
        r.failed := true;
        anyfail := true;
        r.st := R_WAITPRED;
      endif;
    elsif r.st = R_ORPH_REQ then
      if t = M_GRANT | t = M_GDATA then
        r.st := R_CANCELQ;
      else
        r.st := R_WAITPRED;
      endif;
    else
      error "unexpected response to a write request";
    endif;
  endalias;
end;

procedure ReadResponse(b : Bid; k : Rid; t : MsgT);
begin
  if br[b].rq[k].st = D_REQ then
    if t = M_RETRY & br[b].rq[k].retries < RLIM then
      br[b].rq[k].retries := br[b].rq[k].retries + 1;
      br[b].rq[k].st := D_RETRIED;
    elsif t = M_RETRY | t = M_ERROR then
      anyfail := true;
      ReadDone(b, k);
    else
      error "grant for a read tag";
    endif;
  elsif br[b].rq[k].st = D_ORPH then
    ReadDone(b, k);
  else
    error "unexpected response to a read";
  endif;
end;

ruleset b : Bid do
  rule "receive RSP.A"
    br[b].hq.n > 0 & br[b].hq.m[0].t != M_SNP
  ==>
  var m : Msg;
  begin
    m := br[b].hq.m[0];
    Pop(br[b].hq);
    if m.t = M_CRDGRANT then
      CreditGrant(b);
    elsif m.tag >= RTAG then
      ReadResponse(b, m.tag - RTAG, m.t);
    else
      WriteResponse(b, m.tag, m.t, m.ver, m.poison);
    endif;
  end;

  -- A snoop that meets a queued CANCEL drops the CANCEL and answers
  -- CANCELLED, so the grant is released exactly once.
  rule "receive SNP"
    br[b].hq.n > 0 & br[b].hq.m[0].t = M_SNP & Room(br[b].rsps)
    & RoomData(br[b].dato)
  ==>
  var l : Lid;
  var found : boolean;
  begin
    l := br[b].hq.m[0].line;
    Pop(br[b].hq);
    found := false;
    for s : Sid do
      alias r : br[b].rec[s] do
        if !found & r.st = R_CANCELQ & r.line = l then
          found := true;
          EndRec(b, s);
          Push(br[b].rsps, M_CANCELLED, 0, l, false, 0);
        elsif !found & r.st = R_GRANTED & r.line = l then
          found := true;
          if r.live & !r.failed & (!r.strict | IsHead(b, s)) & !Contained(b, s) then
            Commit(b, s);
            Push(br[b].rsps, M_RELEASED, 0, l, false, 0);
          else
            r.st := R_SENDQ;
            r.credited := false;
            undefine r.gver;
            undefine r.gpois;
            Push(br[b].rsps, M_CANCELLED, 0, l, false, 0);
          endif;
        endif;
      endalias;
    endfor;
    if !found then
      Push(br[b].rsps, M_RELEASED, 0, l, false, 0);
    endif;
  end;

  -- A COMP with error leaves its line committed, so it opens no window.
  rule "receive RSP.C"
    br[b].rspc.n > 0
  ==>
  var s : Sid;
  begin
    s := br[b].rspc.m[0].tag;
    Pop(br[b].rspc);
    if br[b].rec[s].st = R_COMMITTED | br[b].rec[s].st = R_ORPH_COMP then
      EndRec(b, s);
    else
      error "COMP for a record that has not committed";
    endif;
  end;

  rule "receive DAT.I"
    br[b].dati.n > 0
  ==>
  var v : Ver;
  var k : Rid;
  begin
    v := br[b].dati.m[0].ver;
    k := br[b].dati.m[0].tag - RTAG;
    Pop(br[b].dati);
    alias r : br[b].rq[k] do
      if r.st = D_REQ then
        -- read freshness against every earlier strict write
        for s : Sid do
          if s < r.age & br[b].rec[s].strict & br[b].rec[s].line = r.line
             & br[b].rec[s].seq <= r.stamp then
            if wapplied[b][s] then
              assert v >= wtime[s] "read older than an earlier strict write";
            elsif !anyfail then
              error "read passed an uncommitted strict write";
            endif;
          endif;
        endfor;
        ReadDone(b, k);
      elsif r.st = D_ORPH then
        ReadDone(b, k);
      else
        error "unexpected READ_DATA";
      endif;
    endalias;
  end;
endruleset;

-- ============================================================================
-- Home: requests
-- ============================================================================

ruleset b : Bid do
  rule "home grant request"
    br[b].reqw.n > 0
    & (br[b].reqw.m[0].t = M_GFULL | br[b].reqw.m[0].t = M_GPART)
    & !Busy(br[b].reqw.m[0].line)
    & Room(br[b].hq)
  ==>
  var m : Msg;
  begin
    m := br[b].reqw.m[0];
    Pop(br[b].reqw);
    if m.credited then
      assert reserved > 0 "credited request without a reserved resource";
      reserved := reserved - 1;
      HomeGrant(b, m.tag, m.line, m.t = M_GPART);
    elsif freeres > 0 & !OwedAny() then
      freeres := freeres - 1;
      HomeGrant(b, m.tag, m.line, m.t = M_GPART);
    else
      owed[b] := owed[b] + 1;
      outfault := true;
      Push(br[b].hq, M_RETRY, m.tag, m.line, false, 0);
    endif;
  end;

  -- RETRY with a resource free, once per run
  rule "home retry request"
    br[b].reqw.n > 0
    & (br[b].reqw.m[0].t = M_GFULL | br[b].reqw.m[0].t = M_GPART)
    & !br[b].reqw.m[0].credited
    & SPURIOUS = 1 & faultbud > 0 & b = 0 & Room(br[b].hq)
  ==>
  var m : Msg;
  begin
    faultbud := faultbud - 1;
    m := br[b].reqw.m[0];
    Pop(br[b].reqw);
    owed[b] := owed[b] + 1;
    outfault := true;
    Push(br[b].hq, M_RETRY, m.tag, m.line, false, 0);
  end;

  rule "home error request"
    br[b].reqw.n > 0
    & (br[b].reqw.m[0].t = M_GFULL | br[b].reqw.m[0].t = M_GPART)
    & !br[b].reqw.m[0].credited & !snp[b][br[b].reqw.m[0].line]
    & ERRORS = 1 & faultbud > 0 & Room(br[b].hq)
  ==>
  var m : Msg;
  begin
    m := br[b].reqw.m[0];
    Pop(br[b].reqw);
    faultbud := faultbud - 1;
    outfault := true;
    Push(br[b].hq, M_ERROR, m.tag, m.line, false, 0);
  end;

  rule "home cancel or credit return"
    br[b].reqw.n > 0
    & (br[b].reqw.m[0].t = M_CANCEL | br[b].reqw.m[0].t = M_CRDRET)
  ==>
  var m : Msg;
  begin
    m := br[b].reqw.m[0];
    Pop(br[b].reqw);
    if m.t = M_CRDRET then
      assert reserved > 0 "credit return without a credit grant";
      reserved := reserved - 1;
      freeres := freeres + 1;
    else
      if !(gnt[m.line].live & gnt[m.line].b = b & gnt[m.line].tag = m.tag) then
        error "CANCEL for a grant that is not live";
      endif;
      EndGrant(m.line);
    endif;
  end;

  rule "home read"
    br[b].reqr.n > 0 & !Busy(br[b].reqr.m[0].line) & Room(br[b].dati)
    & (RDSHORT = 0 | br[b].reqr.m[0].credited | (freeres > 0 & !OwedAny()))
  ==>
  var m : Msg;
  begin
    m := br[b].reqr.m[0];
    Pop(br[b].reqr);
    if m.credited then
      assert reserved > 0 "credited read without a reserved resource";
      reserved := reserved - 1;
      freeres := freeres + 1;
    endif;
    if pst[m.line] = P_M then
      mem[m.line] := pver[m.line];
      pst[m.line] := P_S;
    endif;
    Push(br[b].dati, M_RDATA, m.tag, m.line, false, mem[m.line]);
    MarkPoison(br[b].dati, mpois[m.line]);
  end;

  rule "home retry read"
    br[b].reqr.n > 0 & !br[b].reqr.m[0].credited
    & SPURIOUS = 1 & faultbud > 0 & Room(br[b].hq)
  ==>
  var m : Msg;
  begin
    faultbud := faultbud - 1;
    m := br[b].reqr.m[0];
    Pop(br[b].reqr);
    owed[b] := owed[b] + 1;
    outfault := true;
    Push(br[b].hq, M_RETRY, m.tag, m.line, false, 0);
  end;

  -- Under RDSHORT a read takes a grant resource for its data, so a read
  -- meets the same shortage as a write.
  rule "home retry read for a resource"
    br[b].reqr.n > 0 & !br[b].reqr.m[0].credited & !Busy(br[b].reqr.m[0].line)
    & RDSHORT = 1 & (freeres = 0 | OwedAny()) & Room(br[b].hq)
  ==>
  var m : Msg;
  begin
    m := br[b].reqr.m[0];
    Pop(br[b].reqr);
    owed[b] := owed[b] + 1;
    outfault := true;
    Push(br[b].hq, M_RETRY, m.tag, m.line, false, 0);
  end;

  rule "home credit grant"
    owed[b] > 0 & freeres > 0 & Room(br[b].hq)
  ==>
  begin
    owed[b] := owed[b] - 1;
    freeres := freeres - 1;
    reserved := reserved + 1;
    PushNoLine(br[b].hq, M_CRDGRANT);
  end;
endruleset;

-- ============================================================================
-- Home: snoops
-- ============================================================================

ruleset l : Lid do
  rule "home snoop owner for a waiter"
    gnt[l].live & !SnoopPending(l) & Waiter(l) & Room(br[gnt[l].b].hq)
  ==>
  begin
    snp[gnt[l].b][l] := true;
    Push(br[gnt[l].b].hq, M_SNP, 0, l, false, 0);
  end;

  -- With a retried request waiting and every resource granted, the home
  -- reclaims one, or two bridges holding one resource each can deadlock.
  rule "home reclaim resource"
    OwedAny() & freeres = 0 & gnt[l].live
    & !(exists k : Lid do SnoopPending(k) endexists)
    & Room(br[gnt[l].b].hq)
  ==>
  begin
    snp[gnt[l].b][l] := true;
    Push(br[gnt[l].b].hq, M_SNP, 0, l, false, 0);
  end;
endruleset;

-- ============================================================================
-- Home: DAT.O and RSP.S, always sunk
-- ============================================================================

procedure ApplyCommit(b : Bid; m : Msg; t : MsgT);
var s : Sid;
begin
  s := m.tag;
  if !(gnt[m.line].live & gnt[m.line].b = b & gnt[m.line].tag = s) then
    error "COMMIT without a live grant";
  endif;
  if br[b].rec[s].part then
    assert m.ver = latest[m.line] "merge over stale grant data";
    assert m.poison = mpois[m.line] "merge changed the poison of grant data";
  endif;
  mpois[m.line] := m.poison;

  -- strict order at the home
  if br[b].rec[s].strict then
    for o : Sid do
      if o < s then
        assert !br[b].rec[o].live & (wsent[b][o] -> wapplied[b][o])
          "strict commit passed an older write";
      endif;
    endfor;
  endif;
  assert !wapplied[b][s] "line committed twice";

  assert latest[m.line] < MAXV "version range";
  latest[m.line] := latest[m.line] + 1;
  mem[m.line] := latest[m.line];
  wapplied[b][s] := true;
  if b = 0 & !ReadsDone(0) then
    wtime[s] := latest[m.line];
  endif;
  EndGrant(m.line);
  Push(br[b].rspc, t, s, m.line, false, 0);
end;

ruleset b : Bid do
  rule "home commit"
    br[b].dato.n > 0 & Room(br[b].rspc)
  ==>
  var m : Msg;
  begin
    m := br[b].dato.m[0];
    Pop(br[b].dato);
    ApplyCommit(b, m, M_COMP);
  end;

  rule "home commit with error"
    br[b].dato.n > 0 & Room(br[b].rspc) & COMPERR = 1 & faultbud > 0
  ==>
  var m : Msg;
  begin
    faultbud := faultbud - 1;
    m := br[b].dato.m[0];
    Pop(br[b].dato);
    ApplyCommit(b, m, M_COMPERR);
  end;

  rule "home snoop response"
    br[b].rsps.n > 0
  ==>
  var m : Msg;
  begin
    m := br[b].rsps.m[0];
    Pop(br[b].rsps);
    if !snp[b][m.line] then
      error "snoop response without a snoop";
    endif;
    snp[b][m.line] := false;
    if m.t = M_CANCELLED then
      if !(gnt[m.line].live & gnt[m.line].b = b) then
        error "CANCELLED for a grant that is not live";
      endif;
      EndGrant(m.line);
    endif;
  end;
endruleset;

-- ============================================================================
-- Home: poison
-- ============================================================================

-- The home copy turns poisoned only while the line has no live grant, because
-- a merged COMMIT rewrites every byte and clears poison that came later.
ruleset l : Lid do
  rule "home poisons line"
    POISON = 1 & faultbud > 0 & !Busy(l) & pst[l] = P_I & !mpois[l]
  ==>
  begin
    faultbud := faultbud - 1;
    mpois[l] := true;
  end;
endruleset;

-- ============================================================================
-- Phantom caching agent
-- ============================================================================

ruleset l : Lid do
  rule "phantom wants line"
    !pwant[l] & phbud > 0 & pst[l] != P_M & l = 0
  ==>
  begin
    pwant[l] := true;
    phbud := phbud - 1;
  end;

  rule "phantom writes line"
    pwant[l] & !Busy(l)
  ==>
  begin
    assert latest[l] < MAXV "version range";
    latest[l] := latest[l] + 1;
    pst[l] := P_M;
    pver[l] := latest[l];
    pwant[l] := false;
  end;

  rule "phantom reads line"
    pwant[l] & !Busy(l)
  ==>
  begin
    if pst[l] = P_M then
      mem[l] := pver[l];
    endif;
    pst[l] := P_S;
    pver[l] := mem[l];
    pwant[l] := false;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

function Drained() : boolean;
begin
  return forall b : Bid do
      (br[b].issued = NS | (b = 1 & br[b].issued = NW1))
    & ReadsDone(b) & br[b].crdret = 0
    & (forall s : Sid do s < br[b].issued -> br[b].rec[s].st = R_ENDED endforall)
    & br[b].reqw.n = 0 & br[b].reqr.n = 0 & br[b].rsps.n = 0
    & br[b].dato.n = 0 & br[b].hq.n = 0 & br[b].rspc.n = 0 & br[b].dati.n = 0
  endforall
  & forall l : Lid do !pwant[l] & !gnt[l].live endforall
  & freeres = NRES & reserved = 0
  & forall b : Bid do owed[b] = 0 endforall;
end;

rule "drained"
  Drained()
==>
begin
end;

invariant "one live grant per line"
  forall l : Lid do
    forall b1 : Bid do forall s1 : Sid do
      forall b2 : Bid do forall s2 : Sid do
        ((br[b1].rec[s1].st = R_GRANTED | br[b1].rec[s1].st = R_CANCELQ)
         & (br[b2].rec[s2].st = R_GRANTED | br[b2].rec[s2].st = R_CANCELQ)
         & br[b1].rec[s1].line = l & br[b2].rec[s2].line = l)
        -> (b1 = b2 & s1 = s2)
      endforall endforall
    endforall endforall
  endforall;

invariant "no lost dirty data"
  forall l : Lid do pst[l] != P_M -> mem[l] = latest[l] endforall;

invariant "no stale shared copy"
  forall l : Lid do pst[l] = P_S -> pver[l] = latest[l] endforall;

invariant "exactly-once commit without errors"
  Drained() & !anyfail
  -> forall b : Bid do forall s : Sid do
       s < br[b].issued -> wapplied[b][s]
     endforall endforall;

-- only ERROR, RETRY or a timeout fails a line
invariant "no failure without ERROR, RETRY or a timeout"
  anyfail -> outfault;

-- AR hold needs no later write
invariant "AR hold waits on no later write"
  forall b : Bid do forall k : Rid do
    (br[b].pending & br[b].rq[k].st = D_GATE & br[b].rq[k].epoch != br[b].repoch)
    -> (ReadContained(b, k) | br[b].cseq >= br[b].rq[k].stamp)
  endforall endforall;

-- With PROGRESS at 0 only rumur's deadlock check remains
liveness "always drains"
  PROGRESS = 0 | Drained();

-- ============================================================================
-- Cover points
-- ============================================================================

-- Each holds trivially where its events are off, so a run fails only when an
-- enabled event is never reached.
cover "read meets a modified phantom copy and a live strict write"
  READS = 0 | PHANTOM = 0
  | (br[0].reqr.n > 0 & pst[br[0].reqr.m[0].line] = P_M
     & exists s : Sid do
         br[0].rec[s].live & br[0].rec[s].strict
         & br[0].rec[s].line = br[0].reqr.m[0].line
       endexists);

cover "read and write retried together"
  RDSHORT = 0
  | (br[0].rq[0].st = D_RETRIED
     & exists b : Bid do exists s : Sid do br[b].rec[s].st = R_RETRIED endexists endexists);

cover "credited read at the home"
  RDSHORT = 0 | (br[0].reqr.n > 0 & br[0].reqr.m[0].credited);

cover "poisoned merge committed"
  POISON = 0 | PARTIAL = 0
  | exists b : Bid do br[b].dato.n > 0 & br[b].dato.m[0].poison endexists;

cover "partial line failed"
  PARTIAL = 0 | ERRORS + TIMEOUTS = 0
  | exists b : Bid do exists s : Sid do
      br[b].rec[s].st != R_FREE & br[b].rec[s].st != R_ENDED
      & br[b].rec[s].failed & br[b].rec[s].part
    endexists endexists;

cover "merged grant cancelled"
  PARTIAL = 0 | ERRORS + TIMEOUTS = 0
  | exists b : Bid do exists s : Sid do
      br[b].rec[s].st = R_CANCELQ & br[b].rec[s].part
    endexists endexists;

cover "read judged by a closed window after a second window opened"
  READS = 0 | CLEARS = 0 | FAULTS < 2
  | (br[0].rq[0].st = D_GATE & br[0].cseq >= br[0].rq[0].stamp & br[0].nwin = 2
     & br[0].rq[0].clears = 0 & br[0].wfirst[0] <= br[0].rq[0].stamp
     & br[0].wfirst[1] > br[0].rq[0].stamp);

cover "read waits across two clears"
  READS = 0 | CLEARS < 2
  | (br[0].rq[0].st = D_GATE & br[0].nwin = 2 & !br[0].wopen & br[0].rq[0].clears = 0);

cover "read accepted after a clear proceeds"
  READS = 0 | CLEARS = 0
  | exists k : Rid do br[0].rq[k].st = D_SENDQ & br[0].rq[k].clears > 0 endexists;

cover "AR held after a second clear"
  READS < 2 | CLEARS < 2 | (br[0].pending & br[0].rq[1].st = D_NONE);

cover "reads of two clear periods wait after two clears"
  READS < 2 | CLEARS < 2
  | (br[0].rq[0].st = D_GATE & br[0].rq[1].st = D_GATE & Closed(0) = 2
     & br[0].rq[0].clears = 0 & br[0].rq[1].clears = 1);

cover "second read answered by containment after the first proceeds"
  READS < 2 | CLEARS = 0
  | (br[0].rq[0].st = D_REQ & br[0].rq[1].st = D_GATE
     & br[0].cseq >= br[0].rq[1].stamp & ReadContained(0, 1));

cover "read waits behind a failed partial line"
  READS = 0 | PARTIAL = 0 | ERRORS + TIMEOUTS = 0
  | (br[0].rq[0].st = D_GATE
     & exists s : Sid do
         br[0].rec[s].live & br[0].rec[s].failed & br[0].rec[s].st != R_ENDED
         & br[0].rec[s].part & s < br[0].rq[0].age
       endexists);

cover "line in a closed window fails on its own"
  CLEARS = 0 | FAULTS < 2
  | exists s : Sid do
      br[0].rec[s].live & br[0].rec[s].failed & Contained(0, s) & !LatestOpen(0)
    endexists;

cover "clear during the AR hold"
  READS = 0 | CLEARS < 3 | (br[0].pending & br[0].seen);

cover "read of the previous epoch contained after a third clear"
  READS = 0 | CLEARS < 3
  | exists k : Rid do
      br[0].rq[k].st = D_GATE & br[0].rq[k].clears = 0 & Closed(0) = 3
      & br[0].wfirst[1] > br[0].rq[k].stamp & ReadContained(0, k)
    endexists;

cover "read accepted in the cycle of a clear contained"
  READS = 0 | CLEARREAD = 0
  | exists k : Rid do
      br[0].rq[k].st = D_GATE & rsame[0][k] & !br[0].seen
      & br[0].rq[k].epoch != br[0].repoch & ReadContained(0, k)
    endexists;

cover "phantom wants a line of a failed write"
  PHANTOM = 0 | ERRORS + TIMEOUTS = 0
  | exists b : Bid do exists s : Sid do
      br[b].rec[s].st != R_FREE & br[b].rec[s].st != R_ENDED
      & br[b].rec[s].failed & br[b].rec[s].line = 0 & (pwant[0] | pst[0] = P_M)
    endexists endexists;

cover "poisoned read data"
  READS = 0 | POISON = 0
  | exists b : Bid do br[b].dati.n > 0 & br[b].dati.m[0].poison endexists;

cover "read after a clear meets a modified phantom copy"
  READS = 0 | PHANTOM = 0 | CLEARS = 0
  | (br[0].reqr.n > 0 & pst[br[0].reqr.m[0].line] = P_M & br[0].nwin > 0 & !br[0].wopen);

cover "read in a window while a phantom holds line 0 modified"
  READS = 0 | PHANTOM = 0 | ERRORS + TIMEOUTS = 0
  | (br[0].rq[0].st = D_GATE & br[0].rq[0].line = 0 & pst[0] = P_M
     & br[0].cseq >= br[0].rq[0].stamp & ReadContained(0, 0));

cover "COMP with error"
  COMPERR = 0
  | exists b : Bid do br[b].rspc.n > 0 & br[b].rspc.m[0].t = M_COMPERR endexists;

cover "late COMP with error ends an orphan"
  COMPERR = 0 | TIMEOUTS = 0 | FAULTS < 2
  | exists b : Bid do
      br[b].rspc.n > 0 & br[b].rspc.m[0].t = M_COMPERR
      & br[b].rec[br[b].rspc.m[0].tag].st = R_ORPH_COMP
    endexists;

cover "two reads of the last line"
  READS < 2 | RDLAST = 0
  | forall k : Rid do
      br[0].rq[k].st != D_NONE & br[0].rq[k].st != D_DONE & br[0].rq[k].line = NL-1
    endforall;

cover "read of the last line waits behind a read of line 0"
  READS < 2 | RDLAST = 0
  | (br[0].rq[0].st = D_GATE & br[0].rq[0].line = 0
     & br[0].rq[1].st = D_GATE & br[0].rq[1].line = NL-1);

cover "relaxed line failed and three windows opened"
  RELAXED = 0 | CLEARS < 3
  | (br[0].nwin = 3
     & exists s : Sid do
         br[0].rec[s].st != R_FREE & !br[0].rec[s].strict & br[0].rec[s].failed
       endexists);
