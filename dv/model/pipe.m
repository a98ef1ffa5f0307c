-- Lamongan-LL replay and reorder pipelines, slot by slot

const
  SEQ: 16;      -- sequence space (10 bits in the design)
  EXT: 32;      -- sequence plus one epoch bit, used by the checks only
  W: 4;         -- replay window (256 in the design)
  NQ: 2;        -- NAK queue entries (8 in the design)
  LIM: 1;       -- replays before go-back-N (3 in the design)
  BUF: 4;       -- receive buffer of the modelled VC, in credit units
  CS: 8;        -- credit counter space (8192 in the design)
  TP: 6;        -- replay timer period on a quiet channel, in slots
  QK: 18;       -- quiet slots allowed without progress
  STALL: 0;     -- 1: the in-order stage may refuse a flit in any cycle

type
  seq_t: 0..SEQ-1;
  ext_t: 0..EXT-1;
  slot_t: 0..W-1;
  cnt_t: 0..LIM;
  crd_t: 0..CS-1;
  occ_t: 0..BUF;
  qidx_t: 0..NQ-1;
  qlen_t: 0..NQ;
  link_t: enum { ACTIVE, RESYNC };
  kind_t: enum { DATA, NUL };
  an_t: enum { ACK, NAK };
  src_t: enum { SRC_NEW, SRC_REPLAY, SRC_NULL };

  fwd_t: record
    kind: kind_t;
    seq: seq_t;
    ghost: ext_t;
  end;

  rev_t: record
    an: an_t;
    anseq: seq_t;
    limit: crd_t;
  end;

  nq_t: record
    seq: seq_t;
    sent: boolean;
  end;

var
  -- lmg_replay at A
  tack: ext_t;
  tnext: ext_t;
  tram: array [slot_t] of ext_t;      -- replay RAM words
  tcount: array [slot_t] of cnt_t;
  nq: array [qidx_t] of nq_t;
  nqlen: qlen_t;
  gbn: boolean;
  gbnptr: seq_t;
  tlink: link_t;
  tsent: crd_t;
  tlimit: crd_t;
  -- selected flit waiting for its RAM data (read) or RAM write (new)
  rdvalid: boolean;
  rdsrc: src_t;
  rdflit: fwd_t;

  -- lmg_rx_order at B
  rrel: ext_t;
  rtop: seq_t;                        -- absolute, as in the RTL
  rfront: seq_t;
  rram: array [slot_t] of ext_t;      -- word written, undefined when unoccupied
  rocc: occ_t;
  rfreed: crd_t;
  rlink: link_t;
  rlastnak: boolean;
  rackdue: boolean;

  -- one slot of wire each way; undefined when empty
  fwdwire: fwd_t;
  revwire: rev_t;
  quiet: boolean;
  qsteps: 0..QK;                      -- quiet slots since the last progress

function dist(a: ext_t; b: ext_t): seq_t;
begin
  return (b + EXT - a) % SEQ;
end;

function ext_add(a: ext_t; d: 0..EXT): ext_t;
begin
  return (a + d) % EXT;
end;

function inflight(): 0..SEQ-1;
begin
  return dist(tack, tnext);
end;

function reorder_held(): 0..W;
var n: 0..W;
begin
  n := 0;
  for i: slot_t do
    if !isundefined(rram[i]) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- NAK queue, kept sorted by distance from the ACK point

function nq_find(s: seq_t): 0..NQ;
begin
  for i: qidx_t do
    if i < nqlen then
      if nq[i].seq = s then
        return i;
      endif;
    endif;
  endfor;
  return NQ;
end;

function nq_unsent(): 0..NQ;
begin
  for i: qidx_t do
    if i < nqlen then
      if !nq[i].sent then
        return i;
      endif;
    endif;
  endfor;
  return NQ;
end;

procedure nq_clear();
begin
  for i: qidx_t do
    undefine nq[i];
  endfor;
  nqlen := 0;
end;

procedure nq_insert(s: seq_t);
var pos: qidx_t;
    k: qidx_t;
begin
  assert nqlen < NQ "NAK queue insert when full";
  pos := nqlen;
  for i: qidx_t do
    if i < nqlen & pos = nqlen then
      if dist(tack, s) < dist(tack, nq[i].seq) then
        pos := i;
      endif;
    endif;
  endfor;
  for j: qidx_t do
    k := NQ - 1 - j;
    if k > pos & k <= nqlen then
      nq[k] := nq[k - 1];
    endif;
  endfor;
  nq[pos].seq := s;
  nq[pos].sent := false;
  nqlen := nqlen + 1;
end;

procedure nq_trim(old: ext_t; d: seq_t);
var k: qlen_t;
begin
  k := 0;
  for i: qidx_t do
    if i < nqlen then
      if dist(old, nq[i].seq) >= d then
        nq[k] := nq[i];
        k := k + 1;
      endif;
    endif;
  endfor;
  for i: qidx_t do
    if i >= k then
      undefine nq[i];
    endif;
  endfor;
  nqlen := k;
end;

procedure clear_counts();
begin
  for i: slot_t do
    if !isundefined(tcount[i]) then
      tcount[i] := 0;
    endif;
  endfor;
end;

procedure start_gbn();
begin
  assert tack != tnext "go-back-N with nothing outstanding";
  gbn := true;
  gbnptr := tack % SEQ;
  nq_clear();
  clear_counts();
end;

procedure end_gbn_if_done();
begin
  if gbn then
    if gbnptr = tnext % SEQ then
      gbn := false;
      undefine gbnptr;
    endif;
  endif;
end;

-- receiver delivery to the unpacker

procedure r_deliver(g: ext_t);
begin
  if g != rrel then
    error "delivery out of order, lost or duplicated";
  endif;
  if rocc = BUF then
    error "receive buffer overrun";
  endif;
  rocc := rocc + 1;
  rrel := ext_add(rrel, 1);
  rackdue := true;
end;

function timer_may_expire(): boolean;
begin
  return tlink = ACTIVE & !gbn & tack != tnext;
end;

function new_possible(): boolean;
begin
  return tlink = ACTIVE & !gbn & nq_unsent() = NQ
         & inflight() < W & tlimit != tsent;
end;

function drained(): boolean;
begin
  return tlink = ACTIVE & rlink = ACTIVE & !gbn
         & tack = tnext & rrel = tnext & rocc = 0
         & tlimit = (tsent + BUF) % CS;
end;

-- On a quiet channel the timer expires after TP slots without progress.
function quiet_expire(): boolean;
begin
  return timer_may_expire() & (qsteps = TP | qsteps = 2 * TP);
end;

startstate
begin
  tack := 0;
  tnext := 0;
  undefine tram;
  undefine tcount;
  nq_clear();
  gbn := false;
  undefine gbnptr;
  tlink := ACTIVE;
  tsent := 0;
  tlimit := BUF;
  rdvalid := false;
  undefine rdsrc;
  undefine rdflit;
  rrel := 0;
  rtop := 0;
  rfront := 0;
  undefine rram;
  rocc := 0;
  rfreed := 0;
  rlink := ACTIVE;
  rlastnak := false;
  rackdue := false;
  undefine fwdwire;
  undefine revwire;
  quiet := false;
  qsteps := 0;
end;

-- One step is one flit slot (two cycles). Inside it the units read and
-- write in the order of the numbered steps below. stage0 and stage1 say
-- whether the in-order stage takes a flit in cycle 0 and cycle 1.
ruleset lossf: boolean; lossr: boolean; ready: boolean;
        expire: boolean; retrain: boolean;
        stage0: boolean; stage1: boolean do
rule "slot"
  (STALL = 0 -> (stage0 & stage1))
  & (quiet -> stage0)
  & (quiet -> (!lossf & !lossr & !retrain))
  & (lossf -> !isundefined(fwdwire.kind))
  & (lossr -> !isundefined(revwire.an))
  & (ready -> new_possible())
  & (expire -> timer_may_expire())
  & (retrain -> !lossf & !lossr)
  & (quiet -> (!ready & expire = quiet_expire()))
==>
var f: fwd_t;
    fin: boolean;
    h: rev_t;
    hin: boolean;
    d: seq_t;
    act: enum { ACT_NONE, ACT_STRAIGHT, ACT_WRITE };
    drain0: boolean;
    drain1: boolean;
    newtop: boolean;
    hdr: rev_t;
    fs: seq_t;
    out: fwd_t;
    outvalid: boolean;
    -- replay decisions, all taken from the state at the slot start
    hack: boolean;
    ackd: seq_t;
    oldack: ext_t;
    hgbn: boolean;
    hins: boolean;
    hinsseq: seq_t;
    hrearm: 0..NQ;
    hrewind: boolean;
    sel: src_t;
    selidx: 0..NQ;
    selseq: seq_t;
    selgbn: boolean;
    slot: slot_t;
    rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;

  -- 1. arrivals on both wires (a lost flit is a CRC drop)
  fin := !isundefined(fwdwire.kind) & !lossf;
  if fin then
    f := fwdwire;
  else
    undefine f;
  endif;
  hin := !isundefined(revwire.an) & !lossr;
  if hin then
    h := revwire;
  else
    undefine h;
  endif;

  ---------------------------------------------------------------- B
  -- 2. classify the arriving flit against the slot-start state (cycle 0)
  act := ACT_NONE;
  newtop := false;
  if fin then
    rlink := ACTIVE;
    d := dist(rrel, f.seq);
    if f.kind = NUL then
      if d > W then
        error "null flit outside the window";
      endif;
      if d > dist(rrel, rtop) then
        newtop := true;
      endif;
    elsif d < W then
      if !isundefined(rram[f.seq % W]) then
        if rram[f.seq % W] != f.ghost then
          error "held flit and its duplicate differ";
        endif;
      elsif d = 0 & reorder_held() = 0 & stage0 then
        act := ACT_STRAIGHT;
      else
        act := ACT_WRITE;
      endif;
      if d >= dist(rrel, rtop) then
        newtop := true;
      endif;
    elsif d >= SEQ - W then
      if (rrel + EXT - f.ghost) % EXT = 0 | (rrel + EXT - f.ghost) % EXT > W then
        error "discarded flit was never delivered";
      endif;
    else
      error "data flit beyond the window";
    endif;
  endif;

  -- 3. hand the flit over straight, or drain the held flit at release (cycle 0)
  drain0 := stage0 & !isundefined(rram[rrel % W]);
  if act = ACT_STRAIGHT then
    r_deliver(f.ghost);
  elsif drain0 then
    cover "drain while a flit arrives" act != ACT_NONE;
    slot := rrel % W;
    r_deliver(rram[slot]);
    undefine rram[slot];
  endif;

  -- 4. write the reorder RAM and move top (end of cycle 0)
  if act = ACT_WRITE then
    cover "hole filled while release moves" drain0;
    cover "flit at release stored while the stage refuses it"
      STALL = 0 | (d = 0 & reorder_held() = 0 & !stage0);
    rram[f.seq % W] := f.ghost;
  endif;
  if newtop then
    if f.kind = NUL then
      rtop := f.seq;
    else
      rtop := (f.seq + 1) % SEQ;
    endif;
  endif;
  if dist(rrel, rtop) > W then
    rtop := rrel % SEQ;
  endif;
  if dist(rrel, rfront) > dist(rrel, rtop) then
    rfront := rrel % SEQ;
  endif;

  -- 5. build the outgoing header (cycle 1). It sees the cycle-0 drain and
  -- store, but not the drain of cycle 1.
  hdr.limit := (rfreed + BUF) % CS;
  hdr.an := ACK;
  hdr.anseq := rrel % SEQ;
  if rlink = ACTIVE & rfront != rtop & !(rlastnak & rackdue) then
    fs := rfront;
    rfront := (rfront + 1) % SEQ;
    if isundefined(rram[fs % W]) then
      hdr.an := NAK;
      hdr.anseq := fs;
    endif;
  endif;
  rlastnak := hdr.an = NAK;
  if hdr.an = ACK then
    rackdue := false;
  endif;

  -- 6. drain the flit now at release, possibly the one stored in cycle 0 (cycle 1)
  drain1 := stage1 & !isundefined(rram[rrel % W]);
  if drain1 then
    cover "two drains in one slot" drain0;
    cover "flit stored in cycle 0 drained in cycle 1"
      act = ACT_WRITE & f.seq = rrel % SEQ;
    cover "held flit at release refused in cycle 0" STALL = 0 | !stage0;
    slot := rrel % W;
    r_deliver(rram[slot]);
    undefine rram[slot];
  endif;
  if dist(rrel, rfront) > dist(rrel, rtop) then
    rfront := rrel % SEQ;
  endif;

  -- 7. the crossbar takes one buffer unit per slot
  if rocc > 0 then
    rocc := rocc - 1;
    rfreed := (rfreed + 1) % CS;
  endif;

  ---------------------------------------------------------------- A
  -- 8. send the flit selected last slot, writing new data into the RAM
  outvalid := rdvalid;
  if rdvalid then
    out := rdflit;
    if rdsrc = SRC_NEW then
      tram[out.seq % W] := out.ghost;
    endif;
  else
    undefine out;
  endif;

  -- 9. decide on the arriving header and the timer
  hack := false;
  hgbn := false;
  hins := false;
  hrearm := NQ;
  hrewind := false;
  undefine ackd;
  undefine hinsseq;
  oldack := tack;
  if hin then
    if (h.limit + CS - tsent) % CS > BUF then
      error "credit limit outside the receive buffer";
    endif;
    if h.an = ACK then
      ackd := dist(tack, h.anseq);
      if ackd > inflight() then
        error "ACK beyond the newest sent flit";
      endif;
      hack := ackd > 0;
    elsif tlink = ACTIVE & !gbn then
      if dist(tack, h.anseq) >= inflight() then
        error "NAK outside the unacknowledged window";
      endif;
      if tcount[h.anseq % W] >= LIM then
        hgbn := true;
      elsif nq_find(h.anseq) != NQ then
        -- already queued
      elsif nqlen = NQ then
        hgbn := true;
      else
        hins := true;
        hinsseq := h.anseq;
      endif;
    endif;
    hrewind := tlink = RESYNC;
  endif;
  -- 10. select the next flit from the same slot-start state (cycle 1)
  selgbn := false;
  selidx := NQ;
  undefine selseq;
  if tlink = RESYNC then
    sel := SRC_NULL;
  elsif gbn then
    sel := SRC_REPLAY;
    selgbn := true;
    selseq := gbnptr;
  elsif nq_unsent() != NQ then
    sel := SRC_REPLAY;
    selidx := nq_unsent();
    selseq := nq[selidx].seq;
  elsif ready then
    sel := SRC_NEW;
  else
    sel := SRC_NULL;
  endif;
  rdvalid := true;
  rdsrc := sel;
  if sel = SRC_REPLAY then
    -- RAM read in cycle 1, after the write of step 8
    slot := selseq % W;
    if isundefined(tram[slot]) then
      error "replay read of a freed entry";
    endif;
    if (tram[slot] % SEQ) != selseq then
      error "replay read returned another flit's data";
    endif;
    rdflit.kind := DATA;
    rdflit.seq := selseq;
    rdflit.ghost := tram[slot];
    cover "ACK frees the entry being read" hack & dist(oldack, selseq) < ackd;
    cover "NAK for the sequence being read" hin & h.an = NAK & h.anseq = selseq;
  elsif sel = SRC_NEW then
    rdflit.kind := DATA;
    rdflit.seq := tnext % SEQ;
    rdflit.ghost := tnext;
  else
    rdflit.kind := NUL;
    rdflit.seq := tnext % SEQ;
    undefine rdflit.ghost;
  endif;

  -- An ACK that advances, or a resend of the flit at the ACK point,
  -- restarts the timer, so an expiry in the same slot is dropped.
  if expire & !hack & !hgbn & !hins
     & !(sel = SRC_REPLAY & selseq = tack % SEQ) then
    if tcount[tack % W] >= LIM then
      hgbn := true;
    elsif nq_find(tack % SEQ) != NQ then
      hrearm := nq_find(tack % SEQ);
    elsif nqlen = NQ then
      hgbn := true;
    else
      hins := true;
      hinsseq := tack % SEQ;
    endif;
  endif;


  -- 11. write back: selection first, then the header decision
  if sel = SRC_REPLAY then
    if selgbn then
      gbnptr := (gbnptr + 1) % SEQ;
    else
      if tcount[selseq % W] = LIM then
        error "replay past the limit";
      endif;
      nq[selidx].sent := true;
      tcount[selseq % W] := tcount[selseq % W] + 1;
    endif;
  elsif sel = SRC_NEW then
    tcount[tnext % W] := 0;
    tnext := ext_add(tnext, 1);
    tsent := (tsent + 1) % CS;
  endif;
  if hin then
    tlimit := h.limit;
  endif;
  if hack then
    for k: 0..W - 1 do
      if k < ackd then
        undefine tcount[(oldack + k) % W];
      endif;
    endfor;
    tack := ext_add(oldack, ackd);
    nq_trim(oldack, ackd);
    if gbn then
      if dist(oldack, gbnptr) < ackd then
        gbnptr := tack % SEQ;
      endif;
    endif;
  endif;
  -- free RAM words whose sequence the ACK point has passed
  for k: slot_t do
    if !isundefined(tram[k]) then
      if dist(tack, tram[k] % SEQ) >= inflight() then
        undefine tram[k];
      endif;
    endif;
  endfor;
  if hrearm != NQ then
    nq[hrearm].sent := false;
  endif;
  if hins then
    if nqlen = NQ then
      hgbn := true;
    elsif nq_find(hinsseq) = NQ then
      nq_insert(hinsseq);
    endif;
  endif;
  if hgbn & tack != tnext then
    cover "go-back-N starts while a replay is selected" sel = SRC_REPLAY & !selgbn;
    start_gbn();
  endif;
  if hrewind then
    tlink := ACTIVE;
    nq_clear();
    clear_counts();
    gbn := false;
    undefine gbnptr;
    if tack != tnext then
      gbn := true;
      gbnptr := tack % SEQ;
    endif;
  endif;
  end_gbn_if_done();

  -- 12. drive the wires
  if outvalid then
    fwdwire := out;
  else
    undefine fwdwire;
  endif;
  revwire := hdr;

  -- 13. retrain at the slot boundary: wires and the selected flit are lost
  if retrain then
    cover "retrain while a replay read is in flight"
      rdvalid & rdsrc = SRC_REPLAY & reorder_held() = W / 2;
    undefine fwdwire;
    undefine revwire;
    if rdsrc = SRC_NEW then
      -- the new flit is kept in the RAM and resent by the rewind
      tram[rdflit.seq % W] := rdflit.ghost;
    endif;
    rdvalid := false;
    undefine rdsrc;
    undefine rdflit;
    tlink := RESYNC;
    rlink := RESYNC;
    gbn := false;
    undefine gbnptr;
    nq_clear();
    clear_counts();
  endif;

  -- 14. count quiet slots without progress
  if quiet then
    if drained() | rrel != rel0 | tack != ack0 | rfreed != freed0 | tlimit != limit0 then
      qsteps := 0;
    elsif qsteps = QK then
      error "no progress on a quiet channel";
    else
      qsteps := qsteps + 1;
    endif;
  endif;
end;
end;

rule "channel stops losing"
  !quiet
==>
begin
  quiet := true;
end;

invariant "ACK point never passes release"
  inflight() <= W & dist(tack, rrel) <= inflight()
  & (rrel + EXT - tack) % EXT <= W;

invariant "credits conserved"
  (tsent + CS - rfreed) % CS <= BUF
  & (tlimit + CS - tsent) % CS <= BUF
  & tsent = tnext % CS;

invariant "frontier inside the gap"
  dist(rrel, rfront) <= dist(rrel, rtop) & dist(rrel, rtop) <= dist(rrel, tnext);

invariant "replay RAM holds every unacknowledged flit"
  forall k: 0..W - 1 do
    k < inflight() -> (
      (!isundefined(tram[(tack + k) % W]) & tram[(tack + k) % W] = ext_add(tack, k))
      | (rdvalid & rdsrc = SRC_NEW & rdflit.ghost = ext_add(tack, k)))
  endforall;
