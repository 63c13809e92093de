-- ============================================================================
-- iocb_pipe.m : hazard, snoop and commit pipeline, cycle by cycle
-- ============================================================================

const
  NR     : 3;   -- line records, one tracker each
  NL     : 2;   -- lines
  NLINES : 4;   -- lines accepted per run

type
  Rid  : 0..NR-1;
  Lid  : 0..NL-1;
  Age  : 0..NLINES;
  St   : enum { E_FREE, E_WAIT, E_REQ, E_GRANTED, E_COMMITTED };

  Entry : record
    st    : St;
    line  : Lid;
    age   : Age;
    pred  : Rid;       -- record waited on, when st = E_WAIT
  end;

  Stage : record
    v     : boolean;
    snoop : boolean;
    line  : Lid;
    rec   : Rid;       -- record of a line lookup
    hits  : array [Rid] of boolean;
  end;

var
  e       : array [Rid] of Entry;
  s1      : Stage;     -- address compare
  s2      : Stage;     -- state applied
  dec     : Stage;     -- snoop decision
  forced  : boolean;   -- forced commit owed to the decided snoop
  frec    : Rid;
  accepted: Age;
  nextage : Age;
  fwait   : 0..3;
  hgrant  : array [Lid] of boolean;  -- home view: granted to this bridge

function Oldest(r : Rid) : boolean;
begin
  return forall o : Rid do
    (e[o].st = E_WAIT | e[o].st = E_REQ | e[o].st = E_GRANTED) & o != r
    -> e[o].age > e[r].age
  endforall;
end;

function Live(r : Rid) : boolean;
begin
  return e[r].st != E_FREE;
end;

procedure ClearStage(var s : Stage);
begin
  s.v := false;
  undefine s.snoop;
  undefine s.line;
  undefine s.rec;
  undefine s.hits;
end;

startstate "reset"
begin
  for r : Rid do
    e[r].st := E_FREE;
    undefine e[r].line;
    undefine e[r].age;
    undefine e[r].pred;
  endfor;
  ClearStage(s1);
  ClearStage(s2);
  ClearStage(dec);
  forced := false;
  undefine frec;
  accepted := 0;
  nextage := 0;
  fwait := 0;
  for l : Lid do
    hgrant[l] := false;
  endfor;
end;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- Inputs: a new line (or none), a snoop (or none), one grant, one COMP.
-- newl = NL and snpl = NL mean no input; gr = NR and cr = NR likewise.

ruleset newl : 0..NL; snpl : 0..NL; gr : 0..NR; cr : 0..NR do
  rule "cycle"
    (newl = NL | accepted < NLINES)
    & (snpl = NL | ((hgrant[snpl] | (gr != NR & e[gr].st = E_REQ & e[gr].line = snpl))
                    & !(s1.v & s1.snoop) & !(s2.v & s2.snoop) & !dec.v & !forced))
    & (gr = NR | e[gr].st = E_REQ)
    & (cr = NR | e[cr].st = E_COMMITTED)
  ==>
  var ne     : array [Rid] of Entry;
  var n1     : Stage;
  var n2     : Stage;
  var nd     : Stage;
  var ended  : array [Rid] of boolean;
  var alloc  : boolean;
  var arec   : Rid;
  var sel    : boolean;
  var srec   : Rid;
  var locked : boolean;
  var lrec   : Rid;
  var hit    : boolean;
  var hrec   : Rid;
  begin
    ne := e;
    for r : Rid do
      ended[r] := false;
    endfor;
    ClearStage(n1);
    ClearStage(n2);
    ClearStage(nd);

    -- COMP arrival ends the record
    if cr != NR then
      ne[cr].st := E_FREE;
      undefine ne[cr].line;
      undefine ne[cr].age;
      undefine ne[cr].pred;
      ended[cr] := true;
    endif;

    -- grant arrival, seen by a lookup in its second cycle
    if gr != NR then
      ne[gr].st := E_GRANTED;
      hgrant[e[gr].line] := true;
    endif;

    -- snoop decision and lock
    locked := false;
    if dec.v then
      hit := false;
      for r : Rid do
        if dec.hits[r] & ne[r].st = E_GRANTED then
          hit := true;
          hrec := r;
        endif;
      endfor;
      if hit then
        locked := true;
        lrec := hrec;
        if Oldest(hrec) then
          forced := true;
          frec := hrec;
        else
          ne[hrec].st := E_REQ;
          hgrant[dec.line] := false;
        endif;
      else
        hgrant[dec.line] := false;
      endif;
    endif;

    -- commit select, a forced commit first, never the locked record
    sel := false;
    if forced & !(locked & lrec = frec) then
      sel := true;
      srec := frec;
      forced := false;
      hgrant[e[frec].line] := false;
    else
      for r : Rid do
        if !sel & ne[r].st = E_GRANTED & Oldest(r) & !(locked & lrec = r) then
          sel := true;
          srec := r;
        endif;
      endfor;
    endif;
    if sel then
      ne[srec].st := E_COMMITTED;
    endif;

    -- chained records wake when their predecessor ends
    for r : Rid do
      if ne[r].st = E_WAIT then
        if ended[ne[r].pred] then
          ne[r].st := E_REQ;
          undefine ne[r].pred;
        endif;
      endif;
    endfor;

    -- second lookup cycle: state applied, with both bypasses
    if s2.v then
      if s2.snoop then
        nd := s2;
      else
        hit := false;
        for r : Rid do
          -- hit on a record that ended during the lookup is dropped
          if s2.hits[r] & Live(r) & r != s2.rec & !ended[r]
             & e[r].age < e[s2.rec].age then
            if !hit | e[r].age > e[hrec].age then
              hit := true;
              hrec := r;
            endif;
          endif;
        endfor;
        if hit then
          ne[s2.rec].st := E_WAIT;
          ne[s2.rec].pred := hrec;
        else
          ne[s2.rec].st := E_REQ;
        endif;
      endif;
    endif;

    -- first lookup cycle: address compare, seeing records written meanwhile
    if s1.v then
      n2 := s1;
      if !s1.snoop then
        for r : Rid do
          if s2.v & !s2.snoop & s2.rec = r & e[r].line = s1.line then
            n2.hits[r] := true;
          endif;
        endfor;
      endif;
    endif;

    -- lookup entry, a snoop ahead of a new line
    alloc := false;
    if snpl != NL then
      n1.v := true;
      n1.snoop := true;
      n1.line := snpl;
      for r : Rid do
        n1.hits[r] := Live(r) & e[r].line = snpl;
      endfor;
    elsif newl != NL then
      for r : Rid do
        if !alloc & ne[r].st = E_FREE & !ended[r] then
          alloc := true;
          arec := r;
        endif;
      endfor;
      if alloc then
        ne[arec].st := E_WAIT;
        ne[arec].line := newl;
        ne[arec].age := nextage;
        ne[arec].pred := arec;
        nextage := nextage + 1;
        accepted := accepted + 1;
        n1.v := true;
        n1.snoop := false;
        n1.line := newl;
        n1.rec := arec;
        for r : Rid do
          n1.hits[r] := Live(r) & e[r].line = newl;
        endfor;
      endif;
    endif;

    if forced then
      fwait := fwait + 1;
    else
      fwait := 0;
    endif;
    e := ne;
    s1 := n1;
    s2 := n2;
    dec := nd;
  end;
endruleset;

invariant "one live grant per line"
  forall a : Rid do forall b : Rid do
    (e[a].st = E_GRANTED & e[b].st = E_GRANTED & e[a].line = e[b].line) -> a = b
  endforall endforall;

invariant "no wait on a free record"
  forall r : Rid do
    e[r].st = E_WAIT & e[r].pred != r -> e[e[r].pred].st != E_FREE
  endforall;

invariant "forced commit leaves in the next cycle"
  fwait <= 1;

invariant "strict order"
  forall r : Rid do
    e[r].st = E_COMMITTED ->
      forall o : Rid do
        (e[o].st = E_WAIT | e[o].st = E_REQ | e[o].st = E_GRANTED)
        -> e[o].age > e[r].age
      endforall
  endforall;

liveness "always drains"
  accepted = NLINES & forall r : Rid do e[r].st = E_FREE endforall;
