-- bft_mapc pipeline, cycle by cycle, at one set of two ways

const
  OPS: 3;
  SEGS: 3;
  ROWS: 2;
  ENTS: 2;
  WAYS: 2;
  MSHRS: 2;
  TXNS: 4;
  STAGES: 6;
  INIT: OPS + 1;
  -- false drops the forward of the select stage's change into the compare result
  BYPASS: true;
  CHOICES: 15;

type
  id_t: 1..OPS;
  idc_t: 0..OPS;
  seg_t: 0..SEGS-1;
  row_t: 0..ROWS-1;
  ent_t: 0..ENTS-1;
  way_t: 0..WAYS-1;
  way_opt_t: 0..WAYS;
  mshr_t: 0..MSHRS-1;
  mshr_opt_t: 0..MSHRS;
  txn_t: 0..TXNS-1;
  txn_opt_t: 0..TXNS;
  stage_t: 1..STAGES;
  list_t: 0..OPS-1;
  val_t: 0..INIT;
  choice_t: 0..CHOICES;

  row_data_t: array[ent_t] of val_t;
  seg_data_t: array[row_t] of row_data_t;

  kind_t: enum { K_LOOKUP, K_UPDATE, K_GCCAS, K_EV_WAY, K_EV_FILL, K_EV_FREE };

  -- A request carries its id
  op_r: record
    valid: boolean;
    kind: kind_t;
    id: id_t;
    seg: seg_t;
    row: row_t;
    ent: ent_t;
    expect: val_t;
    res: val_t;
    way: way_t;
    mshr: mshr_t;
    replay: boolean;
    bypass: boolean;
    data: row_data_t;
    cmp_m: mshr_opt_t;
    cmp_w: way_opt_t;
  end;

  req_r: record
    kind: kind_t;
    seg: seg_t;
    row: row_t;
    ent: ent_t;
    expect: val_t;
  end;

  mshr_state_t: enum { M_FREE, M_BYPASS_READ, M_BYPASS_RUN, M_BYPASS_WRITE, M_MISS, M_REPLAY, M_DONE };

  mshr_r: record
    st: mshr_state_t;
    seg: seg_t;
    list: array[list_t] of id_t;
    n: idc_t;
    way: way_opt_t;
    fill_back: boolean;
    wb_need: boolean;
    wb_rows: 0..ROWS;
    wb_buf: seg_data_t;
    victim_seg: seg_t;
    fill_rows: 0..ROWS;
    read_sent: boolean;
    fill: seg_data_t;
    gc: id_t;
    beat: row_data_t;
    landed: boolean;
    ev_sent: boolean;
  end;

  txn_kind_t: enum { T_READ_SEG, T_READ_ROW, T_WRITE_SEG, T_WRITE_ENT };

  txn_r: record
    valid: boolean;
    kind: txn_kind_t;
    seg: seg_t;
    row: row_t;
    ent: ent_t;
    mshr: mshr_t;
    data: seg_data_t;
  end;

  status_t: enum { R_NONE, R_WAIT, R_DONE };

var
  ddr: array[seg_t] of seg_data_t;
  ref: array[seg_t] of seg_data_t;
  arr: array[way_t] of seg_data_t;
  tag_valid: array[way_t] of boolean;
  tag_seg: array[way_t] of seg_t;
  dirty: array[way_t] of boolean;
  wb_pending: array[seg_t] of boolean;
  stage: array[stage_t] of op_r;
  -- the pass entry between select and row read
  pentry: op_r;
  mshr: array[mshr_t] of mshr_r;
  txn: array[txn_t] of txn_r;
  req: array[id_t] of req_r;
  status: array[id_t] of status_t;
  expect_result: array[id_t] of val_t;
  next_id: 1..OPS+1;

-- Request choices: five entries times LOOKUP, UPDATE and GC CAS
function choice_seg(c: choice_t): seg_t;
var a: 0..4;
begin
  a := (c - 1) % 5;
  if a <= 2 then
    return 0;
  elsif a = 3 then
    return 1;
  end;
  return 2;
end;

function choice_row(c: choice_t): row_t;
begin
  if (c - 1) % 5 = 2 then
    return 1;
  end;
  return 0;
end;

function choice_ent(c: choice_t): ent_t;
begin
  if (c - 1) % 5 = 1 then
    return 1;
  end;
  return 0;
end;

function choice_kind(c: choice_t): kind_t;
begin
  if (c - 1) / 5 = 0 then
    return K_LOOKUP;
  elsif (c - 1) / 5 = 1 then
    return K_UPDATE;
  end;
  return K_GCCAS;
end;

function is_request(k: kind_t): boolean;
begin
  return k = K_LOOKUP | k = K_UPDATE | k = K_GCCAS;
end;

function mshr_in(ms: array[mshr_t] of mshr_r; s: seg_t): mshr_opt_t;
begin
  for m: mshr_t do
    if ms[m].st != M_FREE then
      if ms[m].seg = s then
        return m;
      end;
    end;
  end;
  return MSHRS;
end;

function hit_in(tv: array[way_t] of boolean; ts: array[way_t] of seg_t; s: seg_t): way_opt_t;
begin
  for w: way_t do
    if tv[w] then
      if ts[w] = s then
        return w;
      end;
    end;
  end;
  return WAYS;
end;

function hit_way(s: seg_t): way_opt_t;
begin
  return hit_in(tag_valid, tag_seg, s);
end;

function is_event(k: kind_t): boolean;
begin
  return k = K_EV_WAY | k = K_EV_FILL | k = K_EV_FREE;
end;

function free_mshrs(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if mshr[m].st = M_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function new_in_front(): 0..3;
var n: 0..3;
begin
  n := 0;
  for i: 1..3 do
    if stage[i].valid then
      if is_request(stage[i].kind) & !stage[i].replay & !stage[i].bypass then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- A way is busy while an MSHR holds it. Passes still in the array stages on a
-- chosen victim are covered by the line engine's row check.
function way_busy(w: way_t): boolean;
begin
  for m: mshr_t do
    if mshr[m].st = M_MISS | mshr[m].st = M_REPLAY then
      if mshr[m].way = w then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A row is held while a pass in the pass entry, row read, compute or row write
-- stage uses it
function row_held(st: array[stage_t] of op_r; sk: op_r; w: way_t; r: row_t): boolean;
begin
  if sk.valid then
    if is_request(sk.kind) & !sk.bypass then
      if sk.way = w & sk.row = r then
        return true;
      end;
    end;
  end;
  for i: stage_t do
    if i >= 4 then
      if st[i].valid then
        if is_request(st[i].kind) & !st[i].bypass then
          if st[i].way = w & st[i].row = r then
            return true;
          end;
        end;
      end;
    end;
  end;
  return false;
end;

-- A bank is busy in a cycle when the row read or the row write of a pass uses it
function bank_busy(st: array[stage_t] of op_r; rd4: boolean; wr6: boolean; r: row_t): boolean;
begin
  if rd4 then
    if st[4].row = r then
      return true;
    end;
  end;
  if wr6 then
    if st[6].row = r then
      return true;
    end;
  end;
  return false;
end;

function free_txn(): txn_opt_t;
begin
  for t: txn_t do
    if !txn[t].valid then
      return t;
    end;
  end;
  return TXNS;
end;

procedure clear_op(var o: op_r);
begin
  o.valid := false;
  undefine o.kind;
  undefine o.id;
  undefine o.seg;
  undefine o.row;
  undefine o.ent;
  undefine o.expect;
  undefine o.res;
  undefine o.way;
  undefine o.mshr;
  undefine o.replay;
  undefine o.bypass;
  undefine o.data;
  undefine o.cmp_m;
  undefine o.cmp_w;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshr[m].st := M_FREE;
  undefine mshr[m].seg;
  undefine mshr[m].list;
  mshr[m].n := 0;
  undefine mshr[m].way;
  undefine mshr[m].fill_back;
  undefine mshr[m].wb_need;
  undefine mshr[m].wb_rows;
  undefine mshr[m].wb_buf;
  undefine mshr[m].victim_seg;
  undefine mshr[m].fill_rows;
  undefine mshr[m].read_sent;
  undefine mshr[m].fill;
  undefine mshr[m].gc;
  undefine mshr[m].beat;
  mshr[m].landed := false;
  mshr[m].ev_sent := false;
end;

procedure clear_txn(t: txn_t);
begin
  txn[t].valid := false;
  undefine txn[t].kind;
  undefine txn[t].seg;
  undefine txn[t].row;
  undefine txn[t].ent;
  undefine txn[t].mshr;
  undefine txn[t].data;
end;

procedure send_txn(k: txn_kind_t; s: seg_t; r: row_t; e: ent_t; m: mshr_t; d: seg_data_t);
var t: txn_opt_t;
begin
  t := free_txn();
  assert t != TXNS "DDR transaction table overflow";
  txn[t].valid := true;
  txn[t].kind := k;
  txn[t].seg := s;
  if k = T_READ_ROW | k = T_WRITE_ENT then
    txn[t].row := r;
  end;
  if k = T_WRITE_ENT then
    txn[t].ent := e;
  end;
  if k != T_WRITE_SEG then
    txn[t].mshr := m;
  end;
  if k = T_WRITE_SEG | k = T_WRITE_ENT then
    txn[t].data := d;
  end;
end;

procedure list_push(m: mshr_t; i: id_t);
begin
  assert mshr[m].n < OPS "MSHR list overflow";
  mshr[m].list[mshr[m].n] := i;
  mshr[m].n := mshr[m].n + 1;
end;

-- Result leaves the pipeline: per-segment order, value and exactly once
procedure answer(i: id_t; v: val_t);
begin
  if status[i] != R_WAIT then
    error "result for a request that is not waiting";
  end;
  for j: id_t do
    if j < i & status[j] = R_WAIT then
      if req[j].seg = req[i].seg then
        error "results of one segment out of acceptance order";
      end;
    end;
  end;
  if v != expect_result[i] then
    error "stale or lost value in a result";
  end;
  status[i] := R_DONE;
end;

function computed(o: op_r; src: row_data_t): row_data_t;
var d: row_data_t;
begin
  d := src;
  if o.kind = K_UPDATE then
    d[o.ent] := o.id;
  elsif o.kind = K_GCCAS then
    if src[o.ent] = o.expect then
      d[o.ent] := o.id;
    end;
  end;
  return d;
end;

function quiet(): boolean;
begin
  return (forall i: stage_t do !stage[i].valid end)
    & !pentry.valid
    & (forall m: mshr_t do mshr[m].st = M_FREE end)
    & (forall t: txn_t do !txn[t].valid end);
end;

function done(): boolean;
begin
  return next_id = OPS + 1 & quiet();
end;

startstate "A clean in way 0, B dirty in way 1"
begin
  for s: seg_t do
    for r: row_t do
      for e: ent_t do
        ddr[s][r][e] := 0;
        ref[s][r][e] := 0;
      end;
    end;
  end;
  ref[1][0][0] := INIT;
  for w: way_t do
    tag_valid[w] := true;
    tag_seg[w] := w;
    for r: row_t do
      for e: ent_t do
        arr[w][r][e] := 0;
      end;
    end;
  end;
  arr[1][0][0] := INIT;
  dirty[0] := false;
  dirty[1] := true;
  for x: seg_t do
    wb_pending[x] := false;
  end;
  for i: stage_t do
    clear_op(stage[i]);
  end;
  clear_op(pentry);
  for m: mshr_t do
    clear_mshr(m);
  end;
  for t: txn_t do
    clear_txn(t);
  end;
  for i: id_t do
    undefine req[i];
    status[i] := R_NONE;
    undefine expect_result[i];
  end;
  next_id := 1;
end;

-- A way is taken for MSHR m in the select stage: the victim's tag is dropped at
-- once, and a dirty victim is written back by the line engine
procedure choose_way(m: mshr_t);
var w: way_opt_t;
begin
  w := WAYS;
  for x: way_t do
    if w = WAYS & !way_busy(x) then
      w := x;
    end;
  end;
  if w != WAYS then
    mshr[m].way := w;
    mshr[m].wb_need := tag_valid[w] & dirty[w];
    mshr[m].fill_rows := 0;
    if tag_valid[w] & dirty[w] then
      wb_pending[tag_seg[w]] := true;
      mshr[m].victim_seg := tag_seg[w];
      mshr[m].wb_rows := 0;
    end;
    tag_valid[w] := false;
    undefine tag_seg[w];
    dirty[w] := false;
  end;
end;

-- A GC fence with requests behind it becomes a normal miss without a way
procedure miss_again(m: mshr_t);
begin
  mshr[m].st := M_MISS;
  mshr[m].way := WAYS;
  mshr[m].fill_back := false;
  mshr[m].read_sent := false;
  mshr[m].wb_need := false;
  undefine mshr[m].gc;
  undefine mshr[m].beat;
end;

function any_free_way(): boolean;
begin
  return exists x: way_t do !way_busy(x) end;
end;

-- One clock: input choice, one DDR completion and result-stream backpressure.
-- The result stream can only stall a cycle in which it offers a result.
ruleset c: choice_t; d: txn_opt_t; stall: boolean do
  rule "clock"
    !done()
    & (c = 0 | next_id <= OPS)
    & (d = TXNS | txn[d].valid)
    & (!stall | stage[STAGES].valid)
  ==>
  var ns: array[stage_t] of op_r;
      m: mshr_opt_t;
      w: way_opt_t;
      hold4: boolean;
      hold3: boolean;
      wb_row: row_t;
      fill_row: row_t;
      rd4: boolean;
      eng_w: boolean;
      eng_bank: row_t;
      wb_seen: boolean;
      fill_seen: boolean;
      wb_left: boolean;
      merged: boolean;
      s6_writes: boolean;
      src: row_data_t;
      o: op_r;
      fed: boolean;
      i: id_t;
      empty: seg_data_t;
      start: array[way_t] of seg_data_t;
      before: array[stage_t] of op_r;
      pentry_start: op_r;
      sel_out: op_r;
      mshr_start: array[mshr_t] of mshr_r;
      tv_start: array[way_t] of boolean;
      ts_start: array[way_t] of seg_t;
  begin
    undefine empty;
    start := arr;
    before := stage;
    pentry_start := pentry;
    hold4 := false;
    s6_writes := false;

    -- DDR completion
    if d != TXNS then
      switch txn[d].kind
      case T_READ_SEG:
        m := txn[d].mshr;
        if mshr[m].st != M_MISS then
          error "fill data for an MSHR that is not waiting";
        end;
        mshr[m].fill := ddr[txn[d].seg];
        mshr[m].fill_back := true;
      case T_READ_ROW:
        m := txn[d].mshr;
        if mshr[m].st != M_BYPASS_READ then
          error "one-beat read data for an MSHR that is not waiting";
        end;
        mshr[m].beat := ddr[txn[d].seg][txn[d].row];
        mshr[m].st := M_BYPASS_RUN;
      case T_WRITE_SEG:
        ddr[txn[d].seg] := txn[d].data;
        wb_pending[txn[d].seg] := false;
      case T_WRITE_ENT:
        m := txn[d].mshr;
        if mshr[m].st != M_BYPASS_WRITE then
          error "write response for an MSHR that is not waiting";
        end;
        ddr[txn[d].seg][txn[d].row][txn[d].ent] := txn[d].data[txn[d].row][txn[d].ent];
        if mshr[m].n > 0 then
          miss_again(m);
        else
          mshr[m].st := M_DONE;
          undefine mshr[m].gc;
          undefine mshr[m].beat;
        end;
      end;
      clear_txn(d);
    end;

    -- Compare-stage view as it was at the start of the cycle
    mshr_start := mshr;
    tv_start := tag_valid;
    ts_start := tag_seg;

    if !stall then
      for k: stage_t do
        clear_op(ns[k]);
      end;
      hold3 := false;

      -- Row write and result
      merged := false;
      s6_writes := false;
      if stage[6].valid then
        o := stage[6];
        if is_request(o.kind) then
          answer(o.id, o.res);
          if o.bypass then
            m := o.mshr;
            if o.data[o.ent] != mshr[m].beat[o.ent] then
              mshr[m].st := M_BYPASS_WRITE;
              empty[o.row][o.ent] := o.data[o.ent];
              send_txn(T_WRITE_ENT, o.seg, o.row, o.ent, m, empty);
              undefine empty;
            elsif mshr[m].n > 0 then
              miss_again(m);
            else
              mshr[m].st := M_DONE;
              undefine mshr[m].gc;
              undefine mshr[m].beat;
            end;
          else
            if stage[5].valid then
              if is_request(stage[5].kind) & !stage[5].bypass then
                if stage[5].way = o.way & stage[5].row = o.row then
                  merged := true;
                end;
              end;
            end;
            if !merged then
              arr[o.way][o.row] := o.data;
              s6_writes := true;
            end;
          end;
        end;
      end;

      -- Compute, with whole-row forwarding from the row buffer
      if stage[5].valid then
        o := stage[5];
        if is_request(o.kind) then
          src := o.data;
          if !o.bypass & stage[6].valid then
            if is_request(stage[6].kind) & !stage[6].bypass then
              if stage[6].way = o.way & stage[6].row = o.row then
                src := stage[6].data;
              end;
            end;
          end;
          o.res := src[o.ent];
          o.data := computed(o, src);
        end;
        ns[6] := o;
      end;

      -- Row read on one-port banks; a write to the same bank this cycle wins
      if stage[4].valid then
        o := stage[4];
        if is_request(o.kind) & !o.bypass then
          if s6_writes & stage[6].row = o.row then
            if stage[6].way = o.way then
              o.data := stage[6].data;
              ns[5] := o;
            else
              hold4 := true;
            end;
          else
            o.data := start[o.way][o.row];
            ns[5] := o;
          end;
        else
          ns[5] := o;
        end;
      end;
      if hold4 then
        ns[4] := stage[4];
      end;

      -- Select: acts on what the compare stage registered. It is the only
      -- stage that changes tags and MSHRs, events included. It waits only
      -- while the pass entry is full.
      clear_op(sel_out);
      if stage[3].valid & !pentry.valid then
        o := stage[3];
        if is_event(o.kind) then
          m := o.mshr;
          mshr[m].ev_sent := false;
          if o.kind = K_EV_FILL then
            if mshr[m].st = M_MISS & mshr[m].landed then
              tag_valid[mshr[m].way] := true;
              tag_seg[mshr[m].way] := mshr[m].seg;
              dirty[mshr[m].way] := false;
              mshr[m].st := M_REPLAY;
              mshr[m].landed := false;
              undefine mshr[m].fill_back;
              undefine mshr[m].fill_rows;
              undefine mshr[m].wb_need;
              undefine mshr[m].wb_rows;
              undefine mshr[m].victim_seg;
              undefine mshr[m].read_sent;
            end;
          elsif o.kind = K_EV_WAY then
            if mshr[m].st = M_MISS & mshr[m].way = WAYS then
              choose_way(m);
            end;
          else
            if mshr[m].st = M_DONE then
              if mshr[m].n > 0 then
                miss_again(m);
              else
                clear_mshr(m);
              end;
            elsif mshr[m].st = M_REPLAY & mshr[m].n = 0 then
              if !(exists x: 1..2 do
                     stage[x].valid & stage[x].replay & !stage[x].bypass & stage[x].mshr = m
                   end) then
                clear_mshr(m);
              end;
            end;
          end;
        elsif is_request(o.kind) & !o.bypass then
          m := o.cmp_m;
          if o.replay & m != MSHRS then
            if mshr[m].st = M_REPLAY & o.mshr = m then
              m := MSHRS;
            end;
          end;
          if m != MSHRS then
            if mshr[m].st = M_FREE then
              error "request joins a released MSHR";
            end;
            if mshr[m].seg != o.seg then
              error "request joins the MSHR of another segment";
            end;
            list_push(m, o.id);
          else
            w := o.cmp_w;
            if w != WAYS then
              if !tag_valid[w] then
                error "hit on a way that no longer holds the segment";
              elsif tag_seg[w] != o.seg then
                error "hit on a way that holds another segment";
              end;
              o.way := w;
              if o.kind = K_UPDATE | o.kind = K_GCCAS then
                dirty[w] := true;
              end;
              sel_out := o;
            else
              m := 0;
              while mshr[m].st != M_FREE do
                m := m + 1;
              end;
              mshr[m].seg := o.seg;
              mshr[m].n := 0;
              mshr[m].landed := false;
              mshr[m].ev_sent := false;
              if o.kind = K_GCCAS then
                mshr[m].st := M_BYPASS_READ;
                mshr[m].gc := o.id;
                mshr[m].read_sent := false;
              else
                mshr[m].st := M_MISS;
                mshr[m].way := WAYS;
                mshr[m].fill_back := false;
                mshr[m].read_sent := false;
                mshr[m].wb_need := false;
                list_push(m, o.id);
                choose_way(m);
              end;
            end;
          end;
        else
          sel_out := o;
        end;
      end;
      if pentry.valid then
        if !hold4 then
          ns[4] := pentry;
          clear_op(pentry);
        end;
        if stage[3].valid then
          ns[3] := stage[3];
          hold3 := true;
        end;
      elsif sel_out.valid then
        if hold4 then
          pentry := sel_out;
        else
          ns[4] := sel_out;
        end;
      end;

      -- Compare: registers the MSHR match and the tag hit as the operation
      -- moves on, with the select stage's change of this cycle merged in
      if !hold3 then
        if stage[2].valid then
          o := stage[2];
          if is_request(o.kind) & !o.bypass then
            if BYPASS then
              o.cmp_m := mshr_in(mshr, o.seg);
              o.cmp_w := hit_in(tag_valid, tag_seg, o.seg);
            else
              o.cmp_m := mshr_in(mshr_start, o.seg);
              o.cmp_w := hit_in(tv_start, ts_start, o.seg);
            end;
          end;
          ns[3] := o;
        end;
      else
        ns[2] := stage[2];
      end;

      -- Tag read
      if !hold3 then
        if stage[1].valid then
          ns[2] := stage[1];
        end;
      else
        ns[1] := stage[1];
      end;

      -- Arbitration: GC beat, MSHR events, replay, then new requests
      if !hold3 then
        fed := false;
        for k: mshr_t do
          if !fed & mshr[k].st = M_BYPASS_RUN & !isundefined(mshr[k].gc) then
            i := mshr[k].gc;
            ns[1].valid := true;
            ns[1].kind := req[i].kind;
            ns[1].id := i;
            ns[1].seg := req[i].seg;
            ns[1].row := req[i].row;
            ns[1].ent := req[i].ent;
            if req[i].kind = K_GCCAS then
              ns[1].expect := req[i].expect;
            end;
            ns[1].mshr := k;
            ns[1].replay := true;
            ns[1].bypass := true;
            ns[1].data := mshr[k].beat;
            undefine mshr[k].gc;
            fed := true;
          end;
        end;
        for k: mshr_t do
          if !fed & !mshr[k].ev_sent then
            if (mshr[k].st = M_MISS & mshr[k].landed)
               | (mshr[k].st = M_MISS & mshr[k].way = WAYS & any_free_way())
               | mshr[k].st = M_DONE
               | (mshr[k].st = M_REPLAY & mshr[k].n = 0) then
              ns[1].valid := true;
              if mshr[k].st = M_DONE | mshr[k].st = M_REPLAY then
                ns[1].kind := K_EV_FREE;
              elsif mshr[k].landed then
                ns[1].kind := K_EV_FILL;
              else
                ns[1].kind := K_EV_WAY;
              end;
              ns[1].seg := mshr[k].seg;
              ns[1].mshr := k;
              ns[1].replay := false;
              ns[1].bypass := false;
              mshr[k].ev_sent := true;
              fed := true;
            end;
          end;
        end;
        for k: mshr_t do
          if !fed & mshr[k].st = M_REPLAY & mshr[k].n > 0 then
            i := mshr[k].list[0];
            ns[1].valid := true;
            ns[1].kind := req[i].kind;
            ns[1].id := i;
            ns[1].seg := req[i].seg;
            ns[1].row := req[i].row;
            ns[1].ent := req[i].ent;
            if req[i].kind = K_GCCAS then
              ns[1].expect := req[i].expect;
            end;
            ns[1].mshr := k;
            ns[1].replay := true;
            ns[1].bypass := false;
            for j: list_t do
              if j + 1 < mshr[k].n then
                mshr[k].list[j] := mshr[k].list[j + 1];
              end;
            end;
            undefine mshr[k].list[mshr[k].n - 1];
            mshr[k].n := mshr[k].n - 1;
            fed := true;
          end;
        end;
        if !fed & c != 0 & free_mshrs() > new_in_front() then
          i := next_id;
          next_id := next_id + 1;
          req[i].kind := choice_kind(c);
          req[i].seg := choice_seg(c);
          req[i].row := choice_row(c);
          req[i].ent := choice_ent(c);
          if req[i].kind = K_GCCAS then
            req[i].expect := ref[req[i].seg][req[i].row][req[i].ent];
          end;
          status[i] := R_WAIT;
          expect_result[i] := ref[req[i].seg][req[i].row][req[i].ent];
          if req[i].kind = K_UPDATE | req[i].kind = K_GCCAS then
            ref[req[i].seg][req[i].row][req[i].ent] := i;
          end;
          ns[1].valid := true;
          ns[1].kind := req[i].kind;
          ns[1].id := i;
          ns[1].seg := req[i].seg;
          ns[1].row := req[i].row;
          ns[1].ent := req[i].ent;
          if req[i].kind = K_GCCAS then
            ns[1].expect := req[i].expect;
          end;
          ns[1].replay := false;
          ns[1].bypass := false;
        end;
      end;

      for k: stage_t do
        stage[k] := ns[k];
      end;
    end;

    -- Line engine: one write-back row read and one fill row write, each in a bank
    -- that the row read and the row write of the passes leave free, and only on
    -- a row that no pass in the pass entry, row read, compute or row write stage
    -- holds. Each
    -- side serves one MSHR at a time, so a write-back can wait behind another.
    rd4 := false;
    if before[4].valid & !hold4 then
      rd4 := is_request(before[4].kind) & !before[4].bypass;
    end;
    eng_w := false;
    eng_bank := 0;
    wb_seen := false;
    fill_seen := false;
    for k: mshr_t do
      if mshr[k].st = M_MISS & mshr[k].way != WAYS then
        wb_left := false;
        if mshr[k].wb_need then
          wb_left := mshr[k].wb_rows < ROWS;
        end;
        if wb_left & !wb_seen then
          wb_seen := true;
          wb_row := mshr[k].wb_rows;
          if !bank_busy(before, rd4, s6_writes, wb_row)
             & !row_held(before, pentry_start, mshr[k].way, wb_row) then
            mshr[k].wb_buf[wb_row] := start[mshr[k].way][wb_row];
            mshr[k].wb_rows := mshr[k].wb_rows + 1;
            eng_w := true;
            eng_bank := wb_row;
            if mshr[k].wb_rows = ROWS then
              send_txn(T_WRITE_SEG, mshr[k].victim_seg, 0, 0, k, mshr[k].wb_buf);
              undefine mshr[k].wb_buf;
            end;
          end;
        elsif !wb_left & mshr[k].fill_back & !fill_seen then
          fill_seen := true;
          fill_row := mshr[k].fill_rows;
          if !bank_busy(before, rd4, s6_writes, fill_row) & !(eng_w & eng_bank = fill_row)
             & !row_held(before, pentry_start, mshr[k].way, fill_row) then
            arr[mshr[k].way][fill_row] := mshr[k].fill[fill_row];
            mshr[k].fill_rows := mshr[k].fill_rows + 1;
            -- the line becomes valid only when the fill event passes select
            if mshr[k].fill_rows = ROWS then
              mshr[k].landed := true;
              mshr[k].fill_back := false;
              undefine mshr[k].fill;
            end;
          end;
        end;
      end;
    end;

    -- MSHR bookkeeping: read requests. Way choice, fill and release are
    -- events through the pipeline.
    for k: mshr_t do
      -- A segment is never read while its write-back is outstanding
      if mshr[k].st = M_MISS then
        if !mshr[k].read_sent & !wb_pending[mshr[k].seg] then
          send_txn(T_READ_SEG, mshr[k].seg, 0, 0, k, empty);
          mshr[k].read_sent := true;
        end;
      end;
      if mshr[k].st = M_BYPASS_READ then
        if !mshr[k].read_sent & !wb_pending[mshr[k].seg] then
          send_txn(T_READ_ROW, mshr[k].seg, req[mshr[k].gc].row, 0, k, empty);
          mshr[k].read_sent := true;
        end;
      end;
    end;
  end;
end;

rule "all requests answered"
  done()
==>
begin
end;

invariant "array and DDR hold the reference map when quiet"
  quiet() ->
    forall s: seg_t do
      forall r: row_t do
        forall e: ent_t do
          (hit_way(s) != WAYS -> arr[hit_way(s)][r][e] = ref[s][r][e])
          & (hit_way(s) = WAYS -> ddr[s][r][e] = ref[s][r][e])
        end
      end
    end;

invariant "a clean way matches DDR"
  forall w: way_t do
    (tag_valid[w] & !dirty[w] & quiet()) -> arr[w] = ddr[tag_seg[w]]
  end;

liveness "every request is answered"
  done();
