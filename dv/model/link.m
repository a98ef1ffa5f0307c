-- Lamongan-LL link protocol, message model

const
  SEQ: 16;      -- sequence space (10 bits in the design)
  EXT: 32;      -- sequence plus one epoch bit, used by the checks only
  W: 4;         -- replay window (256 in the design)
  NQ: 2;        -- NAK queue entries (8 in the design)
  LIM: 2;       -- replays before go-back-N (3 in the design)
  FCAP: 1;      -- flits in flight from A to B
  RCAP: 1;      -- flits in flight from B to A
  BUF: 4;       -- receive buffer of the modelled VC, in credit units
  CS: 8;        -- credit counter space (8192 in the design)
  QK: 16;       -- quiet steps allowed without progress

type
  seq_t: 0..SEQ-1;
  ext_t: 0..EXT-1;
  off_t: 0..W;
  slot_t: 0..W-1;
  cnt_t: 0..LIM;
  crd_t: 0..CS-1;
  occ_t: 0..BUF;
  qidx_t: 0..NQ-1;
  qlen_t: 0..NQ;
  fidx_t: 0..FCAP-1;
  flen_t: 0..FCAP;
  ridx_t: 0..RCAP-1;
  rlen_t: 0..RCAP;
  link_t: enum { ACTIVE, RESYNC };
  kind_t: enum { DATA, NUL };
  an_t: enum { ACK, NAK };

  -- A to B: kind and sequence. ghost is the extended sequence of the
  -- stored flit and is read only by the checks.
  fwd_t: record
    kind: kind_t;
    seq: seq_t;
    ghost: ext_t;
  end;

  -- B to A: the one ACK/NAK field and the credit limit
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
  -- transmitter (lmg_replay and credit side of lmg_tx_pack) at A
  tack: ext_t;                        -- ACK point
  tnext: ext_t;                       -- next new sequence
  tram: array [slot_t] of ext_t;      -- replay RAM contents
  tcount: array [slot_t] of cnt_t;    -- replays per entry
  nq: array [qidx_t] of nq_t;         -- kept sorted by distance from tack
  nqlen: qlen_t;
  gbn: boolean;
  gbnptr: seq_t;
  tlink: link_t;
  tsent: crd_t;
  tlimit: crd_t;

  -- receiver (lmg_rx_order) at B
  rrel: ext_t;                        -- release pointer
  rtop: off_t;                        -- top - release
  rfront: off_t;                      -- NAK frontier - release
  rram: array [slot_t] of ext_t;      -- reorder RAM, undefined when empty
  rocc: occ_t;                        -- receive buffer occupancy
  rfreed: crd_t;
  rlink: link_t;
  rlastnak: boolean;                  -- previous header carried a NAK
  rackdue: boolean;                   -- release moved since the last ACK

  -- channels
  fwd: array [fidx_t] of fwd_t;
  fwdlen: flen_t;
  rev: array [ridx_t] of rev_t;
  revlen: rlen_t;
  quiet: boolean;                     -- the channel has stopped losing
  qsteps: 0..QK;                      -- quiet steps since the last progress

-- distance from a to b in the sequence space
function dist(a: ext_t; b: ext_t): seq_t;
begin
  return (b + EXT - a) % SEQ;
end;

function ext_add(a: ext_t; d: 0..EXT): ext_t;
begin
  return (a + d) % EXT;
end;

function inflight(): off_t;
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

-- NAK queue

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

-- drop entries that the ACK point has passed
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

-- transmitter actions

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

procedure t_ack(a: seq_t);
var d: seq_t;
    old: ext_t;
begin
  d := dist(tack, a);
  if d > inflight() then
    error "ACK beyond the newest sent flit";
  endif;
  old := tack;
  for k: 0..W - 1 do
    if k < d then
      undefine tram[(old + k) % W];
      undefine tcount[(old + k) % W];
    endif;
  endfor;
  tack := ext_add(old, d);
  nq_trim(old, d);
  if gbn then
    if dist(old, gbnptr) < d then
      gbnptr := tack % SEQ;
    endif;
    end_gbn_if_done();
  endif;
end;

procedure t_nak(s: seq_t);
var slot: slot_t;
begin
  if dist(tack, s) >= inflight() then
    error "NAK outside the unacknowledged window";
  endif;
  -- NAKs during a go-back-N pass are dropped
  if !gbn then
    slot := s % W;
    if tcount[slot] >= LIM then
      cover "go-back-N on replay count" true;
      start_gbn();
    elsif nq_find(s) != NQ then
      -- already queued
    elsif nqlen = NQ then
      cover "go-back-N on NAK queue overflow" true;
      start_gbn();
    else
      nq_insert(s);
    endif;
  endif;
end;

procedure t_receive(h: rev_t);
var credit: crd_t;
begin
  credit := (h.limit + CS - tsent) % CS;
  if credit > BUF then
    error "credit limit outside the receive buffer";
  endif;
  tlimit := h.limit;
  if tlink = RESYNC then
    -- first good flit after retrain: rewind to the ACK point
    if h.an = ACK then
      t_ack(h.anseq);
    endif;
    tlink := ACTIVE;
    nq_clear();
    clear_counts();
    if tack != tnext then
      cover "resync rewinds into a pass" reorder_held() > 0;
      gbn := true;
      gbnptr := tack % SEQ;
    endif;
  elsif h.an = ACK then
    t_ack(h.anseq);
  else
    t_nak(h.anseq);
  endif;
end;

-- receiver actions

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
  if rtop > 0 then
    rtop := rtop - 1;
  endif;
  if rfront > 0 then
    rfront := rfront - 1;
  endif;
  rackdue := true;
end;

-- hand every held flit at release to the unpacker
procedure r_drain();
var g: ext_t;
begin
  while !isundefined(rram[rrel % W]) do
    g := rram[rrel % W];
    undefine rram[rrel % W];
    r_deliver(g);
  endwhile;
end;

procedure r_receive(f: fwd_t);
var d: seq_t;
    slot: slot_t;
begin
  rlink := ACTIVE;
  d := dist(rrel, f.seq);
  if f.kind = NUL then
    if d > W then
      error "null flit outside the window";
    endif;
    if d > rtop then
      cover "null flit opens a gap" d > rtop + 1;
      rtop := d;
    endif;
  elsif d < W then
    slot := f.seq % W;
    if !isundefined(rram[slot]) then
      if rram[slot] != f.ghost then
        error "held flit and its duplicate differ";
      endif;
    else
      rram[slot] := f.ghost;
      if d >= rtop then
        rtop := d + 1;
      endif;
      r_drain();
    endif;
  elsif d >= SEQ - W then
    -- behind release: must be a copy of a delivered flit
    if (rrel + EXT - f.ghost) % EXT = 0 | (rrel + EXT - f.ghost) % EXT > W then
      error "discarded flit was never delivered";
    endif;
    cover "duplicate discarded across the wrap" f.seq > rrel % SEQ;
  else
    error "data flit beyond the window";
  endif;
end;

-- channels

procedure fwd_push(f: fwd_t);
begin
  fwd[fwdlen] := f;
  fwdlen := fwdlen + 1;
end;

procedure fwd_pop();
begin
  for i: fidx_t do
    if i + 1 < fwdlen then
      fwd[i] := fwd[i + 1];
    endif;
  endfor;
  fwdlen := fwdlen - 1;
  undefine fwd[fwdlen];
end;

procedure rev_pop();
begin
  for i: ridx_t do
    if i + 1 < revlen then
      rev[i] := rev[i + 1];
    endif;
  endfor;
  revlen := revlen - 1;
  undefine rev[revlen];
end;

procedure send_data(s: seq_t; g: ext_t);
var f: fwd_t;
begin
  f.kind := DATA;
  f.seq := s;
  f.ghost := g;
  fwd_push(f);
end;

procedure send_null();
var f: fwd_t;
begin
  f.kind := NUL;
  f.seq := tnext % SEQ;
  undefine f.ghost;
  fwd_push(f);
end;

-- Once the channel is quiet one action is taken at a time in a fixed
-- order, so the liveness property below follows one lossless path.
function quiet_pick(): 1..9;
begin
  if fwdlen > 0 then
    return 1;
  elsif revlen > 0 then
    return 2;
  elsif rocc > 0 then
    return 3;
  elsif tlink = RESYNC & rlink = RESYNC then
    return 4;
  elsif tlink = RESYNC then
    return 8;
  elsif gbn | nq_unsent() != NQ then
    return 5;
  elsif rlink = RESYNC | dist(rrel, tnext) != rtop then
    return 7;
  elsif rfront < rtop | rrel != tack | tlimit != (rfreed + BUF) % CS then
    return 8;
  elsif tack != tnext then
    return 9;
  else
    return 7;
  endif;
end;

function drained(): boolean;
begin
  return tlink = ACTIVE & rlink = ACTIVE & !gbn
         & tack = tnext & rrel = tnext & rocc = 0
         & tlimit = (tsent + BUF) % CS;
end;

-- count quiet steps that neither release, acknowledge nor free anything
procedure quiet_account(rel0: ext_t; ack0: ext_t; freed0: crd_t; limit0: crd_t);
begin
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
  rrel := 0;
  rtop := 0;
  rfront := 0;
  undefine rram;
  rocc := 0;
  rfreed := 0;
  rlink := ACTIVE;
  rlastnak := false;
  rackdue := false;
  undefine fwd;
  fwdlen := 0;
  undefine rev;
  revlen := 0;
  quiet := false;
  qsteps := 0;
end;

-- A transmit selection

rule "A sends resync null"
  fwdlen < FCAP & tlink = RESYNC
  & (!quiet | quiet_pick() = 4)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  send_null();
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "A sends go-back-N flit"
  fwdlen < FCAP & tlink = ACTIVE & gbn
  & (!quiet | quiet_pick() = 5)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  send_data(gbnptr, tram[gbnptr % W]);
  gbnptr := (gbnptr + 1) % SEQ;
  end_gbn_if_done();
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "A replays a NAKed flit"
  fwdlen < FCAP & tlink = ACTIVE & !gbn & nq_unsent() != NQ
  & (!quiet | quiet_pick() = 5)
==>
var i: qidx_t;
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
  i := nq_unsent();
  slot := nq[i].seq % W;
  if tcount[slot] = LIM then
    error "replay past the limit";
  endif;
  send_data(nq[i].seq, tram[slot]);
  nq[i].sent := true;
  tcount[slot] := tcount[slot] + 1;
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "A sends new data"
  fwdlen < FCAP & tlink = ACTIVE & !gbn & nq_unsent() = NQ
  & inflight() < W & tlimit != tsent & !quiet
==>
var slot: slot_t;
begin
  slot := tnext % W;
  tram[slot] := tnext;
  tcount[slot] := 0;
  send_data(tnext % SEQ, tnext);
  tnext := ext_add(tnext, 1);
  tsent := (tsent + 1) % CS;
  cover "window full" inflight() = W;
  cover "credit exhausted" tlimit = tsent;
end;

rule "A sends null"
  fwdlen < FCAP & tlink = ACTIVE & !gbn & nq_unsent() = NQ
  & (!quiet | quiet_pick() = 7)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  send_null();
  quiet_account(rel0, ack0, freed0, limit0);
end;

-- replay timer, nondeterministic while a flit is unacknowledged

rule "A replay timer expires"
  tlink = ACTIVE & !gbn & tack != tnext
  & (!quiet | quiet_pick() = 9)
==>
var s: seq_t;
    i: 0..NQ;
    rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  s := tack % SEQ;
  i := nq_find(s);
  cover "timer recovers a lost NAK"
    revlen = 0 & i = NQ & rrel = tack & rfront > 0 & isundefined(rram[s % W]);
  cover "replay lost again with a second NAK across the wrap"
    tcount[s % W] >= 1 & nqlen = NQ & nq[NQ - 1].seq < nq[0].seq;
  if tcount[s % W] >= LIM then
    start_gbn();
  elsif i != NQ then
    nq[i].sent := false;
  elsif nqlen = NQ then
    start_gbn();
  else
    nq_insert(s);
  endif;
  quiet_account(rel0, ack0, freed0, limit0);
end;

-- B side

rule "B receives a flit"
  fwdlen > 0
  & (!quiet | quiet_pick() = 1)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  r_receive(fwd[0]);
  fwd_pop();
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "B frees a receive buffer unit"
  rocc > 0
  & (!quiet | quiet_pick() = 3)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  rocc := rocc - 1;
  rfreed := (rfreed + 1) % CS;
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "B sends a header"
  revlen < RCAP
  & (!quiet | quiet_pick() = 8)
==>
var h: rev_t;
    f: seq_t;
    rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  h.limit := (rfreed + BUF) % CS;
  h.an := ACK;
  h.anseq := rrel % SEQ;
  if rlink = ACTIVE & rfront < rtop & !(rlastnak & rackdue) then
    f := (rrel + rfront) % SEQ;
    rfront := rfront + 1;
    if isundefined(rram[f % W]) then
      h.an := NAK;
      h.anseq := f;
    endif;
  endif;
  rlastnak := h.an = NAK;
  if h.an = ACK then
    rackdue := false;
  endif;
  rev[revlen] := h;
  revlen := revlen + 1;
  quiet_account(rel0, ack0, freed0, limit0);
end;

rule "A receives a header"
  revlen > 0
  & (!quiet | quiet_pick() = 2)
==>
var rel0: ext_t;
    ack0: ext_t;
    freed0: crd_t;
    limit0: crd_t;
begin
  rel0 := rrel;
  ack0 := tack;
  freed0 := rfreed;
  limit0 := tlimit;
  t_receive(rev[0]);
  rev_pop();
  quiet_account(rel0, ack0, freed0, limit0);
end;

-- channel faults

rule "flit A to B lost"
  fwdlen > 0 & !quiet
==>
begin
  fwd_pop();
end;

rule "flit B to A lost"
  revlen > 0 & !quiet
==>
begin
  cover "NAK lost" rev[0].an = NAK;
  rev_pop();
end;

rule "retrain"
  !quiet
==>
begin
  cover "retrain in mid-replay with the reorder RAM half full"
    (gbn | nqlen > 0) & reorder_held() = W / 2;
  undefine fwd;
  fwdlen := 0;
  undefine rev;
  revlen := 0;
  tlink := RESYNC;
  rlink := RESYNC;
  gbn := false;
  undefine gbnptr;
  nq_clear();
  clear_counts();
end;

rule "channel stops losing"
  !quiet
==>
begin
  quiet := true;
end;

-- properties

invariant "ACK point never passes release"
  inflight() <= W & dist(tack, rrel) <= inflight()
  & (rrel + EXT - tack) % EXT <= W;

invariant "credits conserved"
  (tsent + CS - rfreed) % CS <= BUF
  & (tlimit + CS - tsent) % CS <= BUF
  & tsent = tnext % CS;

invariant "frontier inside the gap"
  rfront <= rtop & rtop <= dist(rrel, tnext);
