-- Map-entry ownership protocol of Bressay-FTL, at the smallest size where requests collide

const
  LBAS: 2;
  HOST_SLOTS: 2;
  SLOTS: 3;
  GC_SLOT: 2;
  SUPERBLOCKS: 3;
  UNITS_PER_SB: 2;
  UNITS: 6;
  WORK: 2;
  READS: 1;
  FLUSHES: 1;
  VERSION_MAX: 3;
  POSITIONS: 4;
  RECORDS: 2;
  COUNT_DEPTH: 2;
  STRIPE: 2;

type
  lba_t: scalarset(LBAS);
  slot_t: 0..SLOTS-1;
  host_t: 0..HOST_SLOTS-1;
  sb_t: 0..SUPERBLOCKS-1;
  sb_opt_t: 0..SUPERBLOCKS;
  unit_t: 0..UNITS-1;
  index_t: 0..UNITS_PER_SB;
  version_t: 0..VERSION_MAX;
  gen_t: 0..1;
  count_t: 0..UNITS_PER_SB;
  nval_t: 0..UNITS;
  mval_t: 0..UNITS+SLOTS;
  pos_t: 0..POSITIONS-1;
  pcount_t: 0..POSITIONS;
  tail_t: 0..POSITIONS+1;
  rcount_t: 0..RECORDS;
  rec_index_t: 0..RECORDS-1;
  cq_index_t: 0..COUNT_DEPTH-1;
  cq_count_t: 0..COUNT_DEPTH;

  nand_state_t: enum { N_ERASED, N_FLIGHT, N_DONE, N_GARBAGE };
  sb_state_t: enum { SB_FREE, SB_OPEN, SB_CLOSED, SB_UNCLEAN };
  slot_state_t: enum { SLOT_FREE, SLOT_LIVE };
  prog_t: enum { PROG_NONE, PROG_FLIGHT, PROG_OK };
  jpos_state_t: enum { J_ERASED, J_SKIPPED, J_FLIGHT, J_DONE, J_BAD };
  read_state_t: enum { RD_IDLE, RD_NAND };
  gc_state_t: enum { GC_IDLE, GC_SCAN };
  flush_state_t: enum { FL_NONE, FL_RESOLVE, FL_DURABLE };

  unit_r: record
    st: nand_state_t;
    lba: lba_t;
    v: version_t;
  end;

  -- prev is the previous NAND reference of a host slot and the expected PUA of the GC slot
  slot_r: record
    st: slot_state_t;
    lba: lba_t;
    v: version_t;
    gen: gen_t;
    upd: boolean;
    prev: nval_t;
    dest: nval_t;
    prog: prog_t;
  end;

  trim_r: record
    on: boolean;
    v: version_t;
    gen: gen_t;
  end;

  rec_r: record
    lba: lba_t;
    val: nval_t;
  end;

  junit_r: record
    n: rcount_t;
    recs: array[rec_index_t] of rec_r;
  end;

  jpos_r: record
    st: jpos_state_t;
    seq: pos_t;
  end;

  cq_r: record
    inc: sb_opt_t;
    dec: sb_opt_t;
    rel: sb_opt_t;
  end;

  nmap_t: array[lba_t] of nval_t;

var
  -- DDR map and NAND
  map: array[lba_t] of mval_t;
  nand: array[unit_t] of unit_r;

  -- bft_sbt and bft_alloc
  sb_state: array[sb_t] of sb_state_t;
  valid: array[sb_t] of count_t;
  zero_tail: array[sb_t] of tail_t;
  dests: array[sb_t] of 0..SLOTS;
  open_sb: sb_opt_t;
  open_index: index_t;
  cq: array[cq_index_t] of cq_r;
  cq_n: cq_count_t;

  -- bft_wbuf, and UPDATE requests on their way to bft_mapc
  slot: array[slot_t] of slot_r;
  update_flight: array[host_t] of boolean;

  -- bft_trim, bft_cmd_in and bft_gc
  trim: array[lba_t] of trim_r;
  cur_gen: gen_t;
  cur_filter: array[lba_t] of boolean;
  flush_state: flush_state_t;
  flush_gen: gen_t;
  flush_filter: array[lba_t] of boolean;
  flush_acked: array[lba_t] of version_t;
  flush_tail: tail_t;
  read_state: read_state_t;
  read_unit: unit_t;
  read_lba: lba_t;
  read_v: version_t;
  gc_state: gc_state_t;
  gc_victim: sb_t;
  gc_index: index_t;

  -- bft_jrnl, staging in DDR and positions on NAND
  stage: array[rec_index_t] of rec_r;
  stage_n: rcount_t;
  junit: array[pos_t] of junit_r;
  sealed: pcount_t;
  issued: pcount_t;
  jpos: array[pos_t] of jpos_r;
  next_pos: pcount_t;
  image: nmap_t;

  -- reference model
  ver: array[lba_t] of version_t;
  acked: array[lba_t] of version_t;
  floor: array[lba_t] of version_t;
  trim_ver: array[lba_t] of version_t;
  work_left: 0..WORK;
  reads_left: 0..READS;
  flushes_left: 0..FLUSHES;
  fault_left: boolean;

-- Values

function is_pua(x: mval_t): boolean;
begin
  return x >= 1 & x <= UNITS;
end;

function is_bufres(x: mval_t): boolean;
begin
  return x > UNITS;
end;

function bufres(s: slot_t): mval_t;
begin
  return UNITS + 1 + s;
end;

function slot_of(x: mval_t): slot_t;
begin
  return x - UNITS - 1;
end;

function sb_of(x: mval_t): sb_t;
begin
  return (x - 1) / UNITS_PER_SB;
end;

function is_host(s: slot_t): boolean;
begin
  return s < HOST_SLOTS;
end;

-- Journal

function jtail(): tail_t;
begin
  if stage_n > 0 then
    return sealed + 1;
  end;
  return sealed;
end;

-- Durable prefix: every position below the first one still in flight
function durable_units(): pcount_t;
var expect: pcount_t;
    open: boolean;
begin
  expect := 0;
  open := true;
  for p: pos_t do
    if open then
      if p >= next_pos then
        open := false;
      elsif jpos[p].st = J_FLIGHT then
        open := false;
      elsif jpos[p].st = J_DONE then
        if jpos[p].seq = expect then
          expect := expect + 1;
        end;
      end;
    end;
  end;
  return expect;
end;

function journal_flight(): boolean;
begin
  return exists p: pos_t do p < next_pos & jpos[p].st = J_FLIGHT end;
end;

-- Replay walk over the checkpoint image and the journal as a cut would leave it
procedure replay_walk(lost_bad: boolean; var m: nmap_t; var applied: pcount_t);
var expect: pcount_t;
    erased: 0..STRIPE;
    open: boolean;
    st: jpos_state_t;
begin
  m := image;
  expect := 0;
  erased := 0;
  open := true;
  for p: pos_t do
    if open then
      st := jpos[p].st;
      if st = J_FLIGHT then
        if lost_bad then
          st := J_BAD;
        else
          st := J_ERASED;
        end;
      end;
      if st = J_ERASED | st = J_SKIPPED then
        erased := erased + 1;
        if erased >= STRIPE then
          open := false;
        end;
      else
        erased := 0;
        if st = J_DONE then
          if jpos[p].seq = expect then
            for r: rec_index_t do
              if r < junit[expect].n then
                m[junit[expect].recs[r].lba] := junit[expect].recs[r].val;
              end;
            end;
            expect := expect + 1;
          end;
        end;
      end;
    end;
  end;
  applied := expect;
end;

-- Valid counts

function refs_in(x: sb_t): 0..LBAS;
var n: 0..LBAS;
begin
  n := 0;
  for l: lba_t do
    if is_pua(map[l]) then
      if sb_of(map[l]) = x then
        n := n + 1;
      end;
    elsif is_bufres(map[l]) then
      if is_pua(slot[slot_of(map[l])].prev) then
        if sb_of(slot[slot_of(map[l])].prev) = x then
          n := n + 1;
        end;
      end;
    end;
  end;
  return n;
end;

function pending_delta(x: sb_t): -COUNT_DEPTH..COUNT_DEPTH;
var d: -COUNT_DEPTH..COUNT_DEPTH;
begin
  d := 0;
  for i: cq_index_t do
    if i < cq_n then
      if cq[i].inc = x then
        d := d + 1;
      end;
      if cq[i].dec = x then
        d := d - 1;
      end;
    end;
  end;
  return d;
end;

procedure count_push(inc: sb_opt_t; dec: sb_opt_t; rel: sb_opt_t);
begin
  assert cq_n < COUNT_DEPTH "count queue overflow";
  cq[cq_n].inc := inc;
  cq[cq_n].dec := dec;
  cq[cq_n].rel := rel;
  cq_n := cq_n + 1;
end;

procedure journal_push(l: lba_t; val: nval_t);
begin
  assert stage_n < RECORDS "journal staging overflow";
  stage[stage_n].lba := l;
  stage[stage_n].val := val;
  stage_n := stage_n + 1;
end;

-- Allocation and pacing

function free_units(): 0..UNITS;
var n: 0..UNITS;
begin
  n := 0;
  if open_sb != SUPERBLOCKS then
    n := UNITS_PER_SB - open_index;
  end;
  for x: sb_t do
    if sb_state[x] = SB_FREE then
      n := n + UNITS_PER_SB;
    end;
  end;
  return n;
end;

function free_superblocks(): sb_opt_t;
var n: sb_opt_t;
begin
  n := 0;
  for x: sb_t do
    if sb_state[x] = SB_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function unplaced(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if slot[s].st = SLOT_LIVE then
      if slot[s].dest = 0 then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function host_paced(): boolean;
begin
  return free_units() > unplaced() + UNITS_PER_SB;
end;

function update_pending(l: lba_t): boolean;
begin
  return exists s: host_t do
    slot[s].st = SLOT_LIVE & slot[s].lba = l & !slot[s].upd
  end;
end;

function older_write_open(l: lba_t): boolean;
begin
  return flush_state != FL_NONE & flush_filter[l];
end;

function quiescent(): boolean;
begin
  return (forall s: slot_t do slot[s].st = SLOT_FREE end)
    & (forall l: lba_t do !trim[l].on end)
    & cq_n = 0
    & read_state = RD_IDLE
    & gc_state = GC_IDLE
    & flush_state = FL_NONE
    & stage_n = 0
    & issued = sealed
    & !journal_flight()
    & durable_units() = sealed;
end;

procedure free_slot(s: slot_t);
begin
  slot[s].st := SLOT_FREE;
  undefine slot[s].lba;
  undefine slot[s].v;
  undefine slot[s].gen;
  undefine slot[s].upd;
  undefine slot[s].prev;
  undefine slot[s].dest;
  undefine slot[s].prog;
end;

procedure clear_journal();
begin
  stage_n := 0;
  undefine stage;
  sealed := 0;
  issued := 0;
  next_pos := 0;
  undefine junit;
  for p: pos_t do
    jpos[p].st := J_ERASED;
    undefine jpos[p].seq;
  end;
  for x: sb_t do
    zero_tail[x] := 0;
  end;
end;

-- A unit that nothing can reach again holds no data worth tracking
function unit_held(u: unit_t): boolean;
begin
  for l: lba_t do
    if map[l] = u + 1 | image[l] = u + 1 then
      return true;
    end;
    if is_bufres(map[l]) then
      if slot[slot_of(map[l])].prev = u + 1 then
        return true;
      end;
    end;
  end;
  for s: slot_t do
    if slot[s].st = SLOT_LIVE then
      if slot[s].dest = u + 1 then
        return true;
      end;
      if !is_host(s) & slot[s].prev = u + 1 then
        return true;
      end;
    end;
  end;
  if read_state = RD_NAND then
    if read_unit = u then
      return true;
    end;
  end;
  for r: rec_index_t do
    if r < stage_n then
      if stage[r].val = u + 1 then
        return true;
      end;
    end;
  end;
  for p: pos_t do
    if p < sealed then
      for r: rec_index_t do
        if r < junit[p].n then
          if junit[p].recs[r].val = u + 1 then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

procedure forget_dead();
begin
  for u: unit_t do
    if nand[u].st = N_DONE then
      if !unit_held(u) then
        nand[u].st := N_GARBAGE;
        undefine nand[u].lba;
        undefine nand[u].v;
      end;
    end;
  end;
end;

-- One LBA written and durable in superblock 0 next to a dead unit, the other LBA unmapped
startstate "one live unit"
var first: boolean;
begin
  for u: unit_t do
    nand[u].st := N_ERASED;
    undefine nand[u].lba;
    undefine nand[u].v;
  end;
  nand[1].st := N_GARBAGE;
  first := true;
  for l: lba_t do
    if first then
      map[l] := 1;
      nand[0].st := N_DONE;
      nand[0].lba := l;
      nand[0].v := 1;
      trim_ver[l] := 0;
    else
      map[l] := 0;
      trim_ver[l] := 1;
    end;
    first := false;
    image[l] := map[l];
    ver[l] := 1;
    acked[l] := 1;
    floor[l] := 1;
    trim[l].on := false;
    undefine trim[l].v;
    undefine trim[l].gen;
    cur_filter[l] := false;
    flush_filter[l] := false;
  end;
  undefine flush_acked;
  for x: sb_t do
    sb_state[x] := SB_FREE;
    valid[x] := 0;
    dests[x] := 0;
  end;
  sb_state[0] := SB_CLOSED;
  valid[0] := 1;
  open_sb := SUPERBLOCKS;
  open_index := 0;
  undefine cq;
  cq_n := 0;
  for s: slot_t do
    free_slot(s);
  end;
  for h: host_t do
    update_flight[h] := false;
  end;
  cur_gen := 0;
  flush_state := FL_NONE;
  undefine flush_gen;
  flush_tail := 0;
  read_state := RD_IDLE;
  undefine read_unit;
  undefine read_lba;
  undefine read_v;
  gc_state := GC_IDLE;
  undefine gc_victim;
  undefine gc_index;
  clear_journal();
  work_left := WORK;
  reads_left := READS;
  flushes_left := FLUSHES;
  fault_left := true;
end;

-- Host WRITE unit takes a slot; its UPDATE goes to bft_mapc later
ruleset l: lba_t do
  rule "host WRITE"
    exists h: host_t do slot[h].st = SLOT_FREE end
    & work_left > 0
    & !update_pending(l)
    & !trim[l].on
    & !older_write_open(l)
    & host_paced()
  ==>
  var s: host_t;
  begin
    s := 0;
    while slot[s].st != SLOT_FREE do
      s := s + 1;
    end;
    ver[l] := ver[l] + 1;
    work_left := work_left - 1;
    slot[s].st := SLOT_LIVE;
    slot[s].lba := l;
    slot[s].v := ver[l];
    slot[s].gen := cur_gen;
    slot[s].upd := false;
    slot[s].dest := 0;
    slot[s].prog := PROG_NONE;
    update_flight[s] := true;
    cur_filter[l] := true;
  end;
end;

-- UPDATE writes BUFRES(slot); the result acknowledges the unit and gives the previous value
ruleset s: host_t do
  rule "mapc UPDATE"
    update_flight[s]
  ==>
  var l: lba_t;
      old: mval_t;
      t: slot_t;
  begin
    update_flight[s] := false;
    if slot[s].st != SLOT_LIVE then
      error "UPDATE for a slot that is not live";
    end;
    if slot[s].upd then
      error "UPDATE for a slot that already has its result";
    end;
    l := slot[s].lba;
    old := map[l];
    map[l] := bufres(s);
    if is_bufres(old) then
      t := slot_of(old);
      if !is_host(t) | slot[t].st != SLOT_LIVE then
        error "UPDATE result names a slot that is not live";
      end;
      if slot[t].lba != l | !slot[t].upd then
        error "UPDATE result names a slot of another entry";
      end;
      slot[s].prev := slot[t].prev;
      slot[t].prev := 0;
    else
      slot[s].prev := old;
    end;
    slot[s].upd := true;
    acked[l] := slot[s].v;
  end;
end;

-- bft_alloc gives a PUA and the unit is programmed
ruleset s: slot_t do
  rule "alloc and PROGRAM"
    slot[s].st = SLOT_LIVE
    & slot[s].dest = 0
    & (open_sb != SUPERBLOCKS | free_superblocks() > 0)
  ==>
  var x: sb_t;
      u: unit_t;
  begin
    if open_sb = SUPERBLOCKS then
      x := 0;
      while sb_state[x] != SB_FREE do
        x := x + 1;
      end;
      sb_state[x] := SB_OPEN;
      open_sb := x;
      open_index := 0;
    end;
    x := open_sb;
    u := x * UNITS_PER_SB + open_index;
    if nand[u].st != N_ERASED then
      error "program to a unit that is not erased";
    end;
    nand[u].st := N_FLIGHT;
    nand[u].lba := slot[s].lba;
    nand[u].v := slot[s].v;
    slot[s].dest := u + 1;
    slot[s].prog := PROG_FLIGHT;
    dests[x] := dests[x] + 1;
    open_index := open_index + 1;
    if open_index = UNITS_PER_SB then
      sb_state[x] := SB_CLOSED;
      open_sb := SUPERBLOCKS;
      open_index := 0;
    end;
  end;
end;

-- s_nstat program OK for the op of one unit
ruleset u: unit_t do
  rule "program status OK"
    nand[u].st = N_FLIGHT
  ==>
  var owner: 0..SLOTS;
  begin
    owner := SLOTS;
    for s: slot_t do
      if slot[s].st = SLOT_LIVE then
        if slot[s].dest = u + 1 then
          owner := s;
        end;
      end;
    end;
    if owner = SLOTS then
      error "program status for a unit that no slot owns";
    end;
    if slot[owner].prog != PROG_FLIGHT then
      error "program status for a slot that is not programming";
    end;
    nand[u].st := N_DONE;
    slot[owner].prog := PROG_OK;
  end;
end;

-- Flip CAS: a host slot expects BUFRES(slot), the GC slot expects the PUA it copied
ruleset s: slot_t do
  rule "mapc flip CAS"
    slot[s].st = SLOT_LIVE
    & slot[s].prog = PROG_OK
    & slot[s].upd
    & cq_n < COUNT_DEPTH
    & stage_n < RECORDS
  ==>
  var l: lba_t;
      expect: mval_t;
      x: sb_t;
      dec: sb_opt_t;
  begin
    l := slot[s].lba;
    x := sb_of(slot[s].dest);
    if is_host(s) then
      expect := bufres(s);
    else
      expect := slot[s].prev;
    end;
    if map[l] = expect then
      map[l] := slot[s].dest;
      journal_push(l, slot[s].dest);
      dec := SUPERBLOCKS;
      if is_pua(slot[s].prev) then
        dec := sb_of(slot[s].prev);
      end;
      count_push(x, dec, x);
    else
      dests[x] := dests[x] - 1;
    end;
    free_slot(s);
    forget_dead();
  end;
end;

rule "sbt count"
  cq_n > 0
==>
var x: sb_t;
begin
  if cq[0].inc != SUPERBLOCKS then
    x := cq[0].inc;
    valid[x] := valid[x] + 1;
  end;
  if cq[0].dec != SUPERBLOCKS then
    x := cq[0].dec;
    valid[x] := valid[x] - 1;
    if valid[x] = 0 then
      zero_tail[x] := jtail();
    end;
  end;
  if cq[0].rel != SUPERBLOCKS then
    x := cq[0].rel;
    dests[x] := dests[x] - 1;
  end;
  for i: cq_index_t do
    if i + 1 < cq_n then
      cq[i] := cq[i + 1];
    end;
  end;
  undefine cq[cq_n - 1];
  cq_n := cq_n - 1;
end;

-- TRIM waits for older map operations of its range; later overlapping commands wait for it
ruleset l: lba_t do
  rule "host TRIM"
    !trim[l].on
    & work_left > 0
    & !update_pending(l)
    & !older_write_open(l)
  ==>
  begin
    ver[l] := ver[l] + 1;
    work_left := work_left - 1;
    trim[l].on := true;
    trim[l].v := ver[l];
    trim[l].gen := cur_gen;
  end;

  rule "mapc UNMAP"
    trim[l].on
    & cq_n < COUNT_DEPTH
    & stage_n < RECORDS
  ==>
  var old: mval_t;
      t: slot_t;
  begin
    old := map[l];
    map[l] := 0;
    journal_push(l, 0);
    if is_pua(old) then
      count_push(SUPERBLOCKS, sb_of(old), SUPERBLOCKS);
    elsif is_bufres(old) then
      t := slot_of(old);
      if !is_host(t) | slot[t].st != SLOT_LIVE then
        error "UNMAP result names a slot that is not live";
      end;
      if is_pua(slot[t].prev) then
        count_push(SUPERBLOCKS, sb_of(slot[t].prev), SUPERBLOCKS);
      end;
      slot[t].prev := 0;
    end;
    trim_ver[l] := trim[l].v;
    acked[l] := trim[l].v;
    trim[l].on := false;
    undefine trim[l].v;
    undefine trim[l].gen;
    forget_dead();
  end;
end;

-- READ: LOOKUP, then the NAND read of a mapped unit
ruleset l: lba_t do
  rule "READ lookup"
    read_state = RD_IDLE & reads_left > 0
  ==>
  var x: mval_t;
      t: slot_t;
      u: unit_t;
  begin
    reads_left := reads_left - 1;
    x := map[l];
    if x = 0 then
      if trim_ver[l] != acked[l] then
        error "READ returns ZERO but the latest acknowledged command is a WRITE";
      end;
    elsif is_bufres(x) then
      t := slot_of(x);
      if !is_host(t) | slot[t].st != SLOT_LIVE then
        error "HIT on a slot that is not live";
      elsif slot[t].lba != l | slot[t].v != acked[l] then
        error "HIT returns a stale token";
      end;
    else
      u := x - 1;
      if nand[u].st != N_DONE then
        error "READ translated to a unit that is not programmed";
      elsif nand[u].lba != l | nand[u].v != acked[l] then
        error "READ translated to a stale token";
      end;
      read_state := RD_NAND;
      read_unit := u;
      read_lba := l;
      read_v := acked[l];
    end;
  end;
end;

rule "READ data"
  read_state = RD_NAND
==>
begin
  if nand[read_unit].st != N_DONE then
    error "READ found its unit erased";
  elsif nand[read_unit].lba != read_lba | nand[read_unit].v != read_v then
    error "READ found another token";
  end;
  read_state := RD_IDLE;
  undefine read_unit;
  undefine read_lba;
  undefine read_v;
  forget_dead();
end;

-- GC: P2L walk of the victim, LOOKUP per unit, relocation slot if the map still holds the unit
ruleset x: sb_t do
  rule "GC victim"
    gc_state = GC_IDLE
    & sb_state[x] = SB_CLOSED
    & valid[x] > 0
    & valid[x] <= work_left
  ==>
  begin
    work_left := work_left - valid[x];
    gc_state := GC_SCAN;
    gc_victim := x;
    gc_index := 0;
  end;
end;

rule "GC lookup"
  gc_state = GC_SCAN & slot[GC_SLOT].st = SLOT_FREE
==>
var u: unit_t;
    l: lba_t;
begin
  u := gc_victim * UNITS_PER_SB + gc_index;
  if nand[u].st = N_DONE then
    l := nand[u].lba;
    if map[l] = u + 1 then
      slot[GC_SLOT].st := SLOT_LIVE;
      slot[GC_SLOT].lba := l;
      slot[GC_SLOT].v := nand[u].v;
      slot[GC_SLOT].upd := true;
      slot[GC_SLOT].prev := u + 1;
      slot[GC_SLOT].dest := 0;
      slot[GC_SLOT].prog := PROG_NONE;
    end;
  end;
  gc_index := gc_index + 1;
  if gc_index = UNITS_PER_SB then
    gc_state := GC_IDLE;
    undefine gc_victim;
    undefine gc_index;
  end;
end;

-- Erase by ordering rule 6, with the ground truth checked behind it
ruleset x: sb_t do
  rule "erase"
    (sb_state[x] = SB_CLOSED | sb_state[x] = SB_UNCLEAN)
    & valid[x] = 0
    & dests[x] = 0
    & !(slot[GC_SLOT].st = SLOT_LIVE & sb_of(slot[GC_SLOT].prev) = x)
    & !(read_state = RD_NAND & read_unit / UNITS_PER_SB = x)
    & !(gc_state = GC_SCAN & gc_victim = x)
    & durable_units() >= zero_tail[x]
  ==>
  var m: nmap_t;
      applied: pcount_t;
  begin
    for l: lba_t do
      if is_pua(map[l]) then
        if sb_of(map[l]) = x then
          error "erase of a superblock that the map references";
        end;
      elsif is_bufres(map[l]) then
        if is_pua(slot[slot_of(map[l])].prev) then
          if sb_of(slot[slot_of(map[l])].prev) = x then
            error "erase of a superblock that holds the previous value of a slot";
          end;
        end;
      end;
    end;
    for s: slot_t do
      if slot[s].st = SLOT_LIVE then
        if slot[s].dest != 0 then
          if sb_of(slot[s].dest) = x then
            error "erase of a superblock that a live slot programs into";
          end;
        end;
      end;
    end;
    for lost_bad: boolean do
      replay_walk(lost_bad, m, applied);
      for l: lba_t do
        if m[l] != 0 then
          if sb_of(m[l]) = x then
            error "erase of a superblock that the durable map references";
          end;
        end;
      end;
    end;
    for i: index_t do
      if i < UNITS_PER_SB then
        nand[x * UNITS_PER_SB + i].st := N_ERASED;
        undefine nand[x * UNITS_PER_SB + i].lba;
        undefine nand[x * UNITS_PER_SB + i].v;
      end;
    end;
    sb_state[x] := SB_FREE;
    zero_tail[x] := 0;
  end;
end;

-- FLUSH generations
rule "host FLUSH"
  flush_state = FL_NONE & flushes_left > 0
==>
begin
  flushes_left := flushes_left - 1;
  flush_state := FL_RESOLVE;
  flush_gen := cur_gen;
  cur_gen := 1 - cur_gen;
  for l: lba_t do
    flush_acked[l] := acked[l];
    flush_filter[l] := cur_filter[l];
    cur_filter[l] := false;
  end;
end;

rule "FLUSH older work resolved"
  flush_state = FL_RESOLVE
  & !(exists s: host_t do slot[s].st = SLOT_LIVE & slot[s].gen = flush_gen end)
  & !(exists l: lba_t do trim[l].on & trim[l].gen = flush_gen end)
==>
begin
  flush_state := FL_DURABLE;
  flush_tail := jtail();
end;

rule "FLUSH complete"
  flush_state = FL_DURABLE & durable_units() >= flush_tail
==>
begin
  for l: lba_t do
    if flush_acked[l] > floor[l] then
      floor[l] := flush_acked[l];
    end;
    flush_filter[l] := false;
  end;
  flush_state := FL_NONE;
  undefine flush_gen;
  undefine flush_acked;
  flush_tail := 0;
end;

-- Journal units: seal, issue in sequence, program, durable prefix
rule "journal seal and issue"
  stage_n > 0 & sealed < POSITIONS & issued = sealed & next_pos < POSITIONS
==>
begin
  junit[sealed].n := stage_n;
  for r: rec_index_t do
    if r < stage_n then
      junit[sealed].recs[r] := stage[r];
    end;
  end;
  jpos[next_pos].st := J_FLIGHT;
  jpos[next_pos].seq := sealed;
  sealed := sealed + 1;
  issued := sealed;
  next_pos := next_pos + 1;
  stage_n := 0;
  undefine stage;
end;

rule "journal issue again"
  issued < sealed & next_pos < POSITIONS
==>
begin
  jpos[next_pos].st := J_FLIGHT;
  jpos[next_pos].seq := issued;
  issued := issued + 1;
  next_pos := next_pos + 1;
end;

rule "allocator skips a journal position"
  fault_left & stage_n > 0 & next_pos + 1 < POSITIONS
==>
begin
  jpos[next_pos].st := J_SKIPPED;
  next_pos := next_pos + 1;
  fault_left := false;
end;

ruleset p: pos_t do
  rule "journal program OK"
    p < next_pos & jpos[p].st = J_FLIGHT
  ==>
  begin
    jpos[p].st := J_DONE;
  end;

  -- The failed unit and every later unit already issued go out again in order
  rule "journal program fail"
    p < next_pos & jpos[p].st = J_FLIGHT & fault_left
  ==>
  begin
    if jpos[p].seq < issued then
      issued := jpos[p].seq;
    end;
    jpos[p].st := J_BAD;
    undefine jpos[p].seq;
    fault_left := false;
  end;
end;

-- Checkpoint, taken whole: BUFRES(s) is written as the previous value of s (ordering rule 8)
rule "checkpoint"
  !journal_flight() & (sealed > 0 | stage_n > 0)
==>
begin
  for l: lba_t do
    if is_bufres(map[l]) then
      image[l] := slot[slot_of(map[l])].prev;
    else
      image[l] := map[l];
    end;
  end;
  clear_journal();
  flush_tail := 0;
  forget_dead();
end;

-- Power cut: unacknowledged programs, DDR and buffers are lost, then REPLAY
ruleset lost_bad: boolean do
  rule "power cut and REPLAY"
    fault_left
  ==>
  var m: nmap_t;
      applied: pcount_t;
      v: version_t;
      n: 0..LBAS;
  begin
    replay_walk(lost_bad, m, applied);
    for l: lba_t do
      if m[l] = 0 then
        if trim_ver[l] < floor[l] then
          error "flushed WRITE lost after REPLAY";
        end;
        v := trim_ver[l];
      elsif nand[m[l] - 1].st != N_DONE then
        error "REPLAY maps a unit that is not programmed";
      elsif nand[m[l] - 1].lba != l then
        error "REPLAY maps a unit of another LBA";
      elsif nand[m[l] - 1].v < floor[l] then
        error "flushed command lost after REPLAY";
      else
        v := nand[m[l] - 1].v;
      end;
      acked[l] := v;
      floor[l] := v;
    end;

    -- lost state
    for u: unit_t do
      if nand[u].st = N_FLIGHT then
        nand[u].st := N_GARBAGE;
        undefine nand[u].lba;
        undefine nand[u].v;
      end;
    end;
    for s: slot_t do
      free_slot(s);
    end;
    for h: host_t do
      update_flight[h] := false;
    end;
    for l: lba_t do
      trim[l].on := false;
      undefine trim[l].v;
      undefine trim[l].gen;
      cur_filter[l] := false;
      flush_filter[l] := false;
      map[l] := m[l];
      image[l] := m[l];
    end;
    undefine cq;
    cq_n := 0;
    flush_state := FL_NONE;
    undefine flush_gen;
    undefine flush_acked;
    flush_tail := 0;
    read_state := RD_IDLE;
    undefine read_unit;
    undefine read_lba;
    undefine read_v;
    gc_state := GC_IDLE;
    undefine gc_victim;
    undefine gc_index;
    clear_journal();

    -- rebuild by map scan; an unreferenced superblock is unclean
    open_sb := SUPERBLOCKS;
    open_index := 0;
    for x: sb_t do
      n := refs_in(x);
      valid[x] := n;
      dests[x] := 0;
      if n > 0 then
        sb_state[x] := SB_CLOSED;
      elsif exists i: index_t do
              i < UNITS_PER_SB & nand[x * UNITS_PER_SB + i].st != N_ERASED
            end then
        sb_state[x] := SB_UNCLEAN;
      else
        sb_state[x] := SB_FREE;
      end;
    end;
    fault_left := false;
    forget_dead();
  end;
end;

-- The run ends quiescent once the host has sent every command
rule "run complete"
  quiescent() & work_left = 0 & reads_left = 0 & flushes_left = 0
==>
begin
end;

-- Invariants

invariant "BUFRES names a live host slot of its own LBA"
  forall l: lba_t do
    is_bufres(map[l]) ->
      (is_host(slot_of(map[l]))
       & slot[slot_of(map[l])].st = SLOT_LIVE
       & slot[slot_of(map[l])].lba = l
       & slot[slot_of(map[l])].upd)
  end;

invariant "no unit is referenced by two entries"
  forall a: lba_t do
    forall b: lba_t do
      a != b ->
        !(is_pua(map[a]) & map[a] = map[b])
        & !(is_bufres(map[a]) & is_bufres(map[b])
            & is_pua(slot[slot_of(map[a])].prev)
            & slot[slot_of(map[a])].prev = slot[slot_of(map[b])].prev)
        & !(is_pua(map[a]) & is_bufres(map[b]) & slot[slot_of(map[b])].prev = map[a])
        & !(is_bufres(map[a]) & is_pua(map[b]) & slot[slot_of(map[a])].prev = map[b])
    end
  end;

invariant "valid count plus queued deltas equals references"
  forall x: sb_t do
    valid[x] + pending_delta(x) = refs_in(x)
  end;

invariant "valid count equals references at quiescence"
  quiescent() -> forall x: sb_t do valid[x] = refs_in(x) & dests[x] = 0 end;

invariant "every entry holds its latest acknowledged token"
  forall l: lba_t do
    (map[l] = 0 -> trim_ver[l] = acked[l])
    & (is_pua(map[l]) ->
         (nand[map[l] - 1].st = N_DONE
          & nand[map[l] - 1].lba = l
          & nand[map[l] - 1].v = acked[l]))
    & (is_bufres(map[l]) -> slot[slot_of(map[l])].v = acked[l])
  end;

function durable_ok(lost_bad: boolean): boolean;
var m: nmap_t;
    applied: pcount_t;
begin
  replay_walk(lost_bad, m, applied);
  if durable_units() > applied then
    return false;
  end;
  for l: lba_t do
    if m[l] = 0 then
      if trim_ver[l] < floor[l] then
        return false;
      end;
    elsif nand[m[l] - 1].st != N_DONE then
      return false;
    elsif nand[m[l] - 1].lba != l then
      return false;
    elsif nand[m[l] - 1].v < floor[l] then
      return false;
    end;
  end;
  return true;
end;

invariant "a cut now replays flushed data from programmed units"
  durable_ok(false);

liveness "quiescence is always reachable"
  quiescent();
