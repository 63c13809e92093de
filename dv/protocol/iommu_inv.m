-- ============================================================================
-- iommu_inv.m : IOMMU invalidation against walks and queues, cycle by cycle
-- ============================================================================

const
  NP       : 2;   -- pages of the one device
  QD       : 2;   -- entries per translation queue
  NT       : 2;   -- IOTLB entries
  OUTS     : 2;   -- forwarded without a response, per channel
  TXMAX    : 2;   -- transaction numbers per channel

  -- events of a run, set per configuration by run_models.sh
  WRITES   : 2;   -- AW transactions per run, at most TXMAX
  READS    : 2;   -- AR transactions per run, at most TXMAX
  CHANGES  : 1;   -- mapping changes per run
  COMMANDS : 2;   -- invalidation commands per run
  ALLCMD   : 1;   -- software may invalidate every entry
  SYNCCMD  : 1;   -- software may issue sync
  WCACHE   : 1;   -- walks fill and use the walk cache
  PROGRESS : 1;   -- check that the drained state stays reachable

type
  Pid   : 0..NP-1;
  Cid   : 0..1;      -- 0 AW, 1 AR
  Qid   : 0..QD-1;
  Tid   : 0..NT-1;
  Txn   : 0..TXMAX-1;
  Ver   : 0..CHANGES;
  Gen   : 0..COMMANDS;
  Epoch : 0..1;
  Kind  : 0..NP+1;   -- page p, NP every entry, NP+1 sync

  EntSt  : enum { Q_LOOKUP, Q_SELECT, Q_MISS, Q_FOLLOW, Q_DONE };
  WalkSt : enum { W_FREE, W_READ, W_TAIL, W_END, W_FILL };
  CmdSt  : enum { C_IDLE, C_ISSUED, C_WAITQ, C_DRAIN };

  Entry : record
    st    : EntSt;
    page  : Pid;
    txn   : Txn;
    epoch : Epoch;     -- from the compare cycle on
    hit   : boolean;   -- registered hit vector, Q_SELECT only
    way   : Tid;       -- the hit entry
    ver   : Ver;       -- mapping version used, Q_DONE only
    older : 0..QD;     -- AR only, AW entries accepted before it still queued
    agen  : Gen;       -- commands written before its acceptance
  end;

  Queue : record
    n : 0..QD;
    e : array [Qid] of Entry;
  end;

  Sent : record
    txn  : Txn;
    page : Pid;
    ver  : Ver;
    gen  : Gen;        -- commands run before its forward
  end;

  Outstanding : record
    n : 0..OUTS;
    s : array [0..OUTS-1] of Sent;
  end;

  Translation : record
    valid : boolean;
    page  : Pid;
    ver   : Ver;
  end;

  Walk : record
    st    : WalkSt;
    page  : Pid;
    epoch : Epoch;
    ver   : Ver;       -- from W_TAIL on
  end;

var
  q        : array [Cid] of Queue;
  tlb      : array [Tid] of Translation;
  wcache   : Translation;               -- one walk cache entry
  walk     : Walk;                      -- one walk slot
  out      : array [Cid] of Outstanding;
  epoch    : Epoch;
  cst      : CmdSt;
  kind     : Kind;
  drain    : array [Cid] of 0..OUTS;
  mver     : array [Pid] of Ver;        -- mapping version in the tables
  accepted : array [Cid] of 0..TXMAX;
  changes  : 0..CHANGES;
  gen      : Gen;                       -- commands run

  -- ghosts
  removed  : array [Pid] of Ver;        -- versions below are removed by a completed command
  floor    : array [Gen] of array [Pid] of Ver;   -- the same once command g has run
  fwd      : array [Cid] of array [Txn] of boolean;
  rsp      : array [Cid] of array [Txn] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================

function Old(e : Entry) : boolean;
begin
  return e.st != Q_LOOKUP & e.epoch != epoch;
end;

function OldQueued() : boolean;
begin
  return exists c : Cid do exists i : Qid do
    i < q[c].n & Old(q[c].e[i])
  endexists endexists;
end;

-- an entry set in a registered hit vector is read in the next cycle
function InHit(t : Tid) : boolean;
begin
  return exists c : Cid do exists i : Qid do
    i < q[c].n & q[c].e[i].st = Q_SELECT & q[c].e[i].hit & q[c].e[i].way = t
  endexists endexists;
end;

-- A fill also spares an entry that a compare of this cycle hits, because that
-- lookup selects the entry in the next cycle.
function Compared(t : Tid) : boolean;
begin
  return tlb[t].valid
    & exists c : Cid do exists i : Qid do
        i < q[c].n & q[c].e[i].st = Q_LOOKUP & q[c].e[i].page = tlb[t].page
      endexists endexists;
end;

function Claimed(t : Tid) : boolean;
begin
  return InHit(t) | Compared(t);
end;

function Covers(k : Kind; p : Pid) : boolean;
begin
  return k = p | k = NP;
end;

function FillReady() : boolean;
begin
  return (walk.st = W_END | walk.st = W_FILL)
    & walk.epoch = epoch & cst != C_ISSUED
    & !(exists t : Tid do tlb[t].valid & tlb[t].page = walk.page & Claimed(t) endexists)
    & (exists t : Tid do !Claimed(t) endexists);
end;

-- age across the two queues from the AR entry's count of older AW entries
function Older(c1 : Cid; i1 : Qid; c2 : Cid; i2 : Qid) : boolean;
begin
  if c1 = c2 then
    return i1 < i2;
  elsif c1 = 0 then
    return i1 < q[1].e[i2].older;
  else
    return q[1].e[i1].older <= i2;
  endif;
end;

procedure PopHead(var x : Queue);
begin
  for i : Qid do
    if i + 1 < x.n then
      x.e[i] := x.e[i+1];
    endif;
  endfor;
  x.n := x.n - 1;
  undefine x.e[x.n];
end;

procedure PopSent(var x : Outstanding);
begin
  for i : 0..OUTS-1 do
    if i + 1 < x.n then
      x.s[i] := x.s[i+1];
    endif;
  endfor;
  x.n := x.n - 1;
  undefine x.s[x.n];
end;

startstate "reset"
begin
  for c : Cid do
    q[c].n := 0;
    undefine q[c].e;
    out[c].n := 0;
    undefine out[c].s;
    accepted[c] := 0;
    for t : Txn do
      fwd[c][t] := false;
      rsp[c][t] := false;
    endfor;
  endfor;
  for t : Tid do
    tlb[t].valid := false;
    undefine tlb[t].page;
    undefine tlb[t].ver;
  endfor;
  wcache.valid := false;
  undefine wcache.page;
  undefine wcache.ver;
  walk.st := W_FREE;
  undefine walk.page;
  undefine walk.epoch;
  undefine walk.ver;
  epoch := 0;
  cst := C_IDLE;
  undefine kind;
  undefine drain;
  undefine floor;
  for p : Pid do
    mver[p] := 0;
    removed[p] := 0;
    floor[0][p] := 0;
  endfor;
  changes := 0;
  gen := 0;
end;

-- ============================================================================
-- Software
-- ============================================================================
-- Software changes the tables and writes a command only while no command is
-- in progress, and a command runs in the cycle after its register write.

ruleset p : Pid do
  rule "software changes a mapping"
    cst = C_IDLE & changes < CHANGES & mver[p] < CHANGES
  ==>
  begin
    mver[p] := mver[p] + 1;
    changes := changes + 1;
  end;
endruleset;

ruleset k : Kind do
  rule "software writes a command"
    cst = C_IDLE & gen < COMMANDS
    & (k != NP | ALLCMD = 1) & (k != NP + 1 | SYNCCMD = 1)
  ==>
  begin
    cst := C_ISSUED;
    kind := k;
  end;
endruleset;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- Inputs: a new AW and a new AR (page, or NP for none), the walk's next step,
-- the oldest response of each channel delivered upstream, and the fill
-- victim. Every decision reads the state at the start of the cycle.

ruleset write_page : 0..NP; read_page : 0..NP; walk_step : boolean;
        write_return : boolean; read_return : boolean; victim : Tid do
  rule "cycle"
    (write_page = NP | (accepted[0] < WRITES & q[0].n < QD))
    & (read_page = NP | (accepted[1] < READS & q[1].n < QD))
    & (!walk_step | walk.st = W_READ | walk.st = W_TAIL)
    & (!write_return | out[0].n > 0)
    & (!read_return | out[1].n > 0)
    & (FillReady() -> !Claimed(victim))
    & (!FillReady() -> victim = 0)
  ==>
  var nq          : array [Cid] of Queue;
  var ntlb        : array [Tid] of Translation;
  var nwcache     : Translation;
  var nwalk       : Walk;
  var nout        : array [Cid] of Outstanding;
  var ndrain      : array [Cid] of 0..OUTS;
  var running     : boolean;
  var returned    : boolean;
  var sent        : Sent;
  var head        : Entry;
  var found       : boolean;
  var grant_queue : Cid;
  var grant_entry : Qid;
  var referred    : boolean;
  begin
    nq := q;
    ntlb := tlb;
    nwcache := wcache;
    nwalk := walk;
    nout := out;
    ndrain := drain;
    running := cst = C_ISSUED;

    -- upstream delivery
    for c : Cid do
      if c = 0 then
        returned := write_return;
      else
        returned := read_return;
      endif;
      if returned then
        sent := out[c].s[0];
        assert fwd[c][sent.txn] "response of a transaction never forwarded";
        assert !rsp[c][sent.txn] "transaction responded twice";
        rsp[c][sent.txn] := true;
        PopSent(nout[c]);
        if cst = C_DRAIN & drain[c] > 0 then
          ndrain[c] := drain[c] - 1;
        endif;
      endif;
    endfor;

    -- walk table read, the walk cache looked up first
    if walk.st = W_READ & walk_step then
      if wcache.valid & wcache.page = walk.page then
        nwalk.ver := wcache.ver;
      else
        nwalk.ver := mver[walk.page];
      endif;
      nwalk.st := W_TAIL;
    endif;

    -- intermediate fill, some cycles after the read that it holds
    if walk.st = W_TAIL & walk_step then
      if WCACHE = 1 & walk.epoch = epoch & !running then
        nwcache.valid := true;
        nwcache.page := walk.page;
        nwcache.ver := walk.ver;
      endif;
      nwalk.st := W_END;
    endif;

    -- result broadcast
    if walk.st = W_END then
      for c : Cid do
        for i : Qid do
          if i < q[c].n then
            if q[c].e[i].st = Q_FOLLOW then
              nq[c].e[i].st := Q_DONE;
              nq[c].e[i].ver := walk.ver;
            endif;
          endif;
        endfor;
      endfor;
    endif;

    -- IOTLB fill
    if walk.st = W_END | walk.st = W_FILL then
      if FillReady() then
        for t : Tid do
          if tlb[t].valid & tlb[t].page = walk.page then
            ntlb[t].valid := false;
          endif;
        endfor;
        ntlb[victim].valid := true;
        ntlb[victim].page := walk.page;
        ntlb[victim].ver := walk.ver;
        nwalk.st := W_FREE;
      elsif walk.epoch != epoch | running then
        nwalk.st := W_FREE;
      else
        nwalk.st := W_FILL;
      endif;
      if nwalk.st = W_FREE then
        undefine nwalk.page;
        undefine nwalk.epoch;
        undefine nwalk.ver;
      endif;
    endif;

    -- IOTLB compare and select
    for c : Cid do
      for i : Qid do
        if i < q[c].n then
          if q[c].e[i].st = Q_LOOKUP then
            nq[c].e[i].st := Q_SELECT;
            nq[c].e[i].epoch := epoch;
            nq[c].e[i].hit := false;
            for t : Tid do
              if tlb[t].valid & tlb[t].page = q[c].e[i].page then
                nq[c].e[i].hit := true;
                nq[c].e[i].way := t;
              endif;
            endfor;
          elsif q[c].e[i].st = Q_SELECT then
            if q[c].e[i].hit then
              assert tlb[q[c].e[i].way].page = q[c].e[i].page "selected IOTLB entry of another page";
              nq[c].e[i].st := Q_DONE;
              nq[c].e[i].ver := tlb[q[c].e[i].way].ver;
            else
              nq[c].e[i].st := Q_MISS;
            endif;
            undefine nq[c].e[i].hit;
            undefine nq[c].e[i].way;
          endif;
        endif;
      endfor;
    endfor;

    -- walk grant, one per cycle, to the oldest request that can be served
    found := false;
    for c : Cid do
      for i : Qid do
        if i < nq[c].n & nq[c].e[i].st = Q_MISS
           & (walk.st = W_FREE
              | ((walk.st = W_READ | walk.st = W_TAIL) & walk.epoch = epoch
                 & walk.page = nq[c].e[i].page)) then
          if !found | Older(c, i, grant_queue, grant_entry) then
            found := true;
            grant_queue := c;
            grant_entry := i;
          endif;
        endif;
      endfor;
    endfor;
    if found then
      nq[grant_queue].e[grant_entry].st := Q_FOLLOW;
      nq[grant_queue].e[grant_entry].epoch := epoch;
      if walk.st = W_FREE then
        nwalk.st := W_READ;
        nwalk.page := nq[grant_queue].e[grant_entry].page;
        nwalk.epoch := epoch;
      endif;
    endif;

    -- in-order issue from each head
    for c : Cid do
      if q[c].n > 0 then
        head := q[c].e[0];
        if head.st = Q_DONE & out[c].n < OUTS & (c = 0 | head.older = 0) then
          assert !fwd[c][head.txn] "transaction forwarded twice";
          assert head.ver >= removed[head.page] "removed translation forwarded after completion";
          assert head.ver >= floor[head.agen][head.page] "translation removed by a command written before acceptance";
          fwd[c][head.txn] := true;
          nout[c].s[nout[c].n].txn := head.txn;
          nout[c].s[nout[c].n].page := head.page;
          nout[c].s[nout[c].n].ver := head.ver;
          nout[c].s[nout[c].n].gen := gen;
          nout[c].n := nout[c].n + 1;
          PopHead(nq[c]);
          if c = 0 then
            for i : Qid do
              if i < nq[1].n then
                if nq[1].e[i].older > 0 then
                  nq[1].e[i].older := nq[1].e[i].older - 1;
                endif;
              endif;
            endfor;
          endif;
        endif;
      endif;
    endfor;

    -- acceptance, an AW of the same cycle counts as older
    if write_page != NP then
      nq[0].e[nq[0].n].st := Q_LOOKUP;
      nq[0].e[nq[0].n].page := write_page;
      nq[0].e[nq[0].n].txn := accepted[0];
      nq[0].e[nq[0].n].agen := gen + (running ? 1 : 0);
      nq[0].n := nq[0].n + 1;
      accepted[0] := accepted[0] + 1;
    endif;
    if read_page != NP then
      nq[1].e[nq[1].n].st := Q_LOOKUP;
      nq[1].e[nq[1].n].page := read_page;
      nq[1].e[nq[1].n].txn := accepted[1];
      nq[1].e[nq[1].n].older := nq[0].n;
      nq[1].e[nq[1].n].agen := gen + (running ? 1 : 0);
      nq[1].n := nq[1].n + 1;
      accepted[1] := accepted[1] + 1;
    endif;

    -- command sequencer
    if running then
      for t : Tid do
        if tlb[t].valid & Covers(kind, tlb[t].page) then
          ntlb[t].valid := false;
        endif;
      endfor;
      if wcache.valid & Covers(kind, wcache.page) then
        nwcache.valid := false;
      endif;
      for p : Pid do
        if Covers(kind, p) then
          floor[gen + 1][p] := mver[p];
        else
          floor[gen + 1][p] := floor[gen][p];
        endif;
      endfor;
      epoch := 1 - epoch;
      gen := gen + 1;
      cst := C_WAITQ;
    elsif cst = C_WAITQ then
      -- Load the counts as they stand after this cycle, so that a response
      -- delivered in this cycle is not waited for.
      if !OldQueued() then
        for c : Cid do
          ndrain[c] := nout[c].n;
        endfor;
        cst := C_DRAIN;
      endif;
    elsif cst = C_DRAIN then
      if forall c : Cid do drain[c] = 0 endforall then
        for c : Cid do
          for k : 0..OUTS-1 do
            if k < nout[c].n then
              assert nout[c].s[k].gen = gen "completion before an earlier forward was responded";
              assert nout[c].s[k].ver >= floor[gen][nout[c].s[k].page] "completion with a removed translation outstanding";
            endif;
          endfor;
        endfor;
        removed := floor[gen];
        undefine kind;
        undefine ndrain;
        cst := C_IDLE;
      endif;
    endif;

    -- payload of an invalid entry is kept only while a hit vector names it
    for t : Tid do
      if !ntlb[t].valid then
        referred := false;
        for c : Cid do
          for i : Qid do
            if i < nq[c].n then
              if nq[c].e[i].st = Q_SELECT then
                if nq[c].e[i].hit & nq[c].e[i].way = t then
                  referred := true;
                endif;
              endif;
            endif;
          endfor;
        endfor;
        if !referred then
          undefine ntlb[t].page;
          undefine ntlb[t].ver;
        endif;
      endif;
    endfor;
    if !nwcache.valid then
      undefine nwcache.page;
      undefine nwcache.ver;
    endif;

    q := nq;
    tlb := ntlb;
    wcache := nwcache;
    walk := nwalk;
    out := nout;
    drain := ndrain;
  end;
endruleset;

-- ============================================================================
-- Properties
-- ============================================================================

function Drained() : boolean;
begin
  return forall c : Cid do q[c].n = 0 & out[c].n = 0 endforall
    & walk.st = W_FREE & cst = C_IDLE;
end;

function Places(c : Cid; t : Txn) : 0..QD+OUTS+1;
var count : 0..QD+OUTS+1;
begin
  count := 0;
  for i : Qid do
    if i < q[c].n then
      if q[c].e[i].txn = t then
        count := count + 1;
      endif;
    endif;
  endfor;
  for k : 0..OUTS-1 do
    if k < out[c].n then
      if out[c].s[k].txn = t then
        count := count + 1;
      endif;
    endif;
  endfor;
  if rsp[c][t] then
    count := count + 1;
  endif;
  return count;
end;

invariant "every accepted transaction held once"
  forall c : Cid do forall t : Txn do
    (t < accepted[c] -> Places(c, t) = 1) & (t >= accepted[c] -> Places(c, t) = 0)
  endforall endforall;

invariant "exactly-once forward and response when drained"
  Drained()
  -> forall c : Cid do forall t : Txn do
       t < accepted[c] -> (fwd[c][t] & rsp[c][t])
     endforall endforall;

invariant "follower without a live walk"
  forall c : Cid do forall i : Qid do
    (i < q[c].n & q[c].e[i].st = Q_FOLLOW)
    -> (walk.st = W_READ | walk.st = W_TAIL | walk.st = W_END)
  endforall endforall;

invariant "drain counter within the outstanding responses"
  cst = C_DRAIN -> forall c : Cid do drain[c] <= out[c].n endforall;

-- The epoch has one bit, so a fill held into a second command would match again
invariant "held fill of the current epoch"
  walk.st = W_FILL -> walk.epoch = epoch;

invariant "one IOTLB entry per page"
  forall a : Tid do forall b : Tid do
    (tlb[a].valid & tlb[b].valid & tlb[a].page = tlb[b].page) -> a = b
  endforall endforall;

-- With PROGRESS at 0 only rumur's deadlock check remains
liveness "always drains"
  PROGRESS = 0 | Drained();

-- ============================================================================
-- Cover points
-- ============================================================================

-- Each holds trivially where its events are off, so a run fails only when an
-- enabled event is never reached.
cover "walk ends in the command cycle"
  COMMANDS = 0
  | (walk.st = W_END & cst = C_ISSUED & walk.epoch = epoch);

cover "old-epoch walk in flight"
  COMMANDS = 0
  | (walk.st = W_READ & walk.epoch != epoch);

cover "miss waits behind an old-epoch walk of its page"
  COMMANDS = 0
  | (walk.st = W_READ & walk.epoch != epoch
     & exists c : Cid do exists i : Qid do
         i < q[c].n & q[c].e[i].st = Q_MISS & q[c].e[i].page = walk.page
       endexists endexists);

cover "select of an entry the command cleared"
  COMMANDS = 0
  | exists c : Cid do exists i : Qid do
      i < q[c].n & q[c].e[i].st = Q_SELECT & q[c].e[i].hit & !tlb[q[c].e[i].way].valid
    endexists endexists;

cover "fill waits on a hit vector"
  walk.st = W_FILL;

cover "drain waits on a response"
  COMMANDS = 0
  | (cst = C_DRAIN & exists c : Cid do drain[c] > 0 endexists);

cover "removed translation queued during a command"
  COMMANDS = 0 | CHANGES = 0
  | ((cst = C_WAITQ | cst = C_DRAIN)
     & exists c : Cid do exists i : Qid do
         i < q[c].n & q[c].e[i].st = Q_DONE & q[c].e[i].ver < floor[gen][q[c].e[i].page]
       endexists endexists);

cover "removed translation outstanding during the drain"
  COMMANDS = 0 | CHANGES = 0
  | (cst = C_DRAIN
     & exists c : Cid do exists k : 0..OUTS-1 do
         k < out[c].n & out[c].s[k].ver < floor[gen][out[c].s[k].page]
       endexists endexists);

cover "new-epoch head forwarded while the command waits"
  COMMANDS = 0 | WRITES = 0 | READS = 0
  | (cst = C_WAITQ
     & exists c : Cid do
         q[c].n > 0 & q[c].e[0].st = Q_DONE & q[c].e[0].epoch = epoch
         & q[1-c].n > 0 & Old(q[1-c].e[0])
       endexists);

cover "read held behind an older write"
  WRITES = 0 | READS = 0
  | (q[1].n > 0 & q[1].e[0].st = Q_DONE & q[1].e[0].older > 0);

cover "second command runs"
  COMMANDS < 2 | (gen = COMMANDS & cst = C_WAITQ);
