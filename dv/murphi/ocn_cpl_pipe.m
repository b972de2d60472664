const
  NUM_CQ: 2;
  CQ_SIZE: 3;
  NUM_TAG: 3;

type
  cq_t: scalarset(NUM_CQ);
  slot_t: 0..CQ_SIZE-1;
  tag_t: scalarset(NUM_TAG);
  taglen_t: 0..NUM_TAG;

  rst_t: enum {R_RUN, R_DRAIN};
  op_kind_t: enum {O_CPL, O_HDB, O_POP, O_FLUSH};
  tag_st_t: enum {T_FREE, T_REQ, T_PIPE, T_PARK};

  -- CQ tail RAM word, read and rewritten whole by every operation
  cqs_t: record
    tail: slot_t;
    phase: boolean;
    pkv: boolean;
    pkh: tag_t;
    pkt: tag_t;
    rp: boolean;
  end;

  op_t: record
    kind: op_kind_t;
    cq: cq_t;
    tag: tag_t;
    val: slot_t;
  end;

  rd_t: record
    cqs: cqs_t;
    head: slot_t;
    link: tag_t;
  end;

  res_t: record
    cqs: cqs_t;
    head_we: boolean;
    head: slot_t;
    link_we: boolean;
    link_addr: tag_t;
    link: tag_t;
    cqe: boolean;
    slot: slot_t;
    phase: boolean;
    release: boolean;
    park: boolean;
    next: boolean;
    next_tag: tag_t;
    chain_up: boolean;
    chain_down: boolean;
  end;

var
  -- pipeline registers
  reg_r: op_t;
  reg_c: op_t;
  rd_c: rd_t;
  reg_w: op_t;
  res_w: res_t;

  -- RAMs, written only in W
  ram_cqs: array [cq_t] of cqs_t;
  ram_head: array [cq_t] of slot_t;
  ram_link: array [tag_t] of tag_t;

  -- flops
  chains: 0..NUM_CQ;
  walked: array [cq_t] of boolean;
  rst: rst_t;

  -- completion requests from the tag pool, CQ head doorbells from the
  -- register unit, next chain operation per CQ
  cpl_in: array [0..NUM_TAG-1] of tag_t;
  cpl_len: taglen_t;
  db_in: array [cq_t] of slot_t;
  pop_in: array [cq_t] of tag_t;

  -- tags and their CQ
  tag_st: array [tag_t] of tag_st_t;
  tag_cq: array [tag_t] of cq_t;

  -- order in which completions entered, per CQ
  ord: array [cq_t] of array [0..NUM_TAG-1] of tag_t;
  ord_len: array [cq_t] of taglen_t;

  -- host CQ memory phase bits, and whether one consumed CQE is not yet
  -- covered by a head doorbell. Every CQ position is kept relative to the
  -- host's head, which is slot 0 with phase 1, so the model turns the CQ
  -- back by one slot when the host consumes a CQE.
  mem_ph: array [cq_t] of array [slot_t] of boolean;
  lag: array [cq_t] of boolean;

  watch: boolean;

-- helpers

function busy(o: op_t): boolean;
begin
  return !isundefined(o.kind);
end;

function full(w: cqs_t; h: slot_t): boolean;
begin
  return (w.tail + 1) % CQ_SIZE = h;
end;

procedure ord_remove(c: cq_t; t: tag_t);
var j: taglen_t;
begin
  j := 0;
  for i: 0..NUM_TAG-1 do
    if i < ord_len[c] & ord[c][i] != t then
      ord[c][j] := ord[c][i];
      j := j + 1;
    end;
  end;
  assert j + 1 = ord_len[c] "completion missing from the order list";
  ord_len[c] := j;
  undefine ord[c][j];
end;

procedure cq_create(c: cq_t);
begin
  ram_cqs[c].tail := 0;
  ram_cqs[c].phase := true;
  ram_cqs[c].pkv := false;
  undefine ram_cqs[c].pkh;
  undefine ram_cqs[c].pkt;
  ram_cqs[c].rp := false;
  ram_head[c] := 0;
  for s: slot_t do
    mem_ph[c][s] := false;
  end;
  lag[c] := false;
  undefine ord[c];
  ord_len[c] := 0;
end;

-- W stage writes the RAMs and the CQE, releases the tag, issues the next
-- chain op
procedure stage_w();
var c: cq_t; t: tag_t; pending: 0..CQ_SIZE;
begin
  c := reg_w.cq;
  ram_cqs[c] := res_w.cqs;
  if res_w.head_we then
    ram_head[c] := res_w.head;
  end;
  if res_w.link_we then
    ram_link[res_w.link_addr] := res_w.link;
  end;
  if res_w.chain_up then
    chains := chains + 1;
  end;
  if res_w.chain_down then
    chains := chains - 1;
  end;

  if reg_w.kind = O_CPL | reg_w.kind = O_POP then
    t := reg_w.tag;
    assert tag_cq[t] = c "operation on the wrong CQ";
    if reg_w.kind = O_CPL then
      assert tag_st[t] = T_PIPE "completion for a tag not requested";
    else
      assert tag_st[t] = T_PARK "chain pop of a tag not parked";
    end;

    if res_w.cqe then
      pending := 0;
      for s: slot_t do
        if mem_ph[c][s] then
          pending := pending + 1;
        end;
      end;
      assert pending + (lag[c] ? 1 : 0) < CQ_SIZE - 1 "CQ tail passes the host's head";
      assert !mem_ph[c][res_w.slot] "CQE slot written twice before the host read it";
      assert res_w.phase "CQE with the wrong phase";
      assert ord_len[c] > 0 & ord[c][0] = t "CQE out of completion order";
      mem_ph[c][res_w.slot] := res_w.phase;
      ord_remove(c, t);
      tag_st[t] := T_FREE;
      undefine tag_cq[t];
    elsif res_w.release then
      assert rst = R_DRAIN "tag released without a CQE outside a reset";
      ord_remove(c, t);
      tag_st[t] := T_FREE;
      undefine tag_cq[t];
    elsif res_w.park then
      assert reg_w.kind = O_CPL "chain pop parks again";
      tag_st[t] := T_PARK;
    else
      assert reg_w.kind = O_POP "completion neither written, parked nor released";
    end;
  end;

  if res_w.next then
    assert isundefined(pop_in[c]) "second chain op for one CQ";
    pop_in[c] := res_w.next_tag;
  end;
end;

-- C stage decides on the data read in R, forwarded from the op in W
procedure stage_c(fw_op: op_t; fw: res_t; var o: op_t; var r: res_t);
var w: cqs_t; h: slot_t; l: tag_t; t: tag_t;
begin
  w := rd_c.cqs;
  if !isundefined(rd_c.head) then
    h := rd_c.head;
  end;
  if !isundefined(rd_c.link) then
    l := rd_c.link;
  end;
  if busy(fw_op) then
    if fw_op.cq = reg_c.cq then
      w := fw.cqs;
      if fw.head_we then
        h := fw.head;
      end;
    end;
    if reg_c.kind = O_POP & fw.link_we then
      if fw.link_addr = reg_c.tag then
        l := fw.link;
      end;
    end;
  end;

  o := reg_c;
  undefine r;
  r.head_we := false;
  r.link_we := false;
  r.cqe := false;
  r.release := false;
  r.park := false;
  r.next := false;
  r.chain_up := false;
  r.chain_down := false;

  switch reg_c.kind
  case O_CPL:
    t := reg_c.tag;
    if rst = R_DRAIN then
      r.release := true;
    elsif full(w, h) | w.pkv then
      r.park := true;
      if w.pkv then
        r.link_we := true;
        r.link_addr := w.pkt;
        r.link := t;
      else
        w.pkv := true;
        w.pkh := t;
      end;
      w.pkt := t;
    else
      r.cqe := true;
      r.slot := w.tail;
      r.phase := w.phase;
      w.tail := (w.tail + 1) % CQ_SIZE;
      if w.tail = 0 then
        w.phase := !w.phase;
      end;
    end;

  case O_HDB:
    assert (reg_c.val + CQ_SIZE - h) % CQ_SIZE <= (w.tail + CQ_SIZE - h) % CQ_SIZE
      "head doorbell outside the outstanding range";
    r.head_we := true;
    r.head := reg_c.val;
    h := reg_c.val;
    if rst = R_RUN & w.pkv & !w.rp & !full(w, h) then
      w.rp := true;
      r.chain_up := true;
      r.next := true;
      r.next_tag := w.pkh;
    end;

  case O_POP:
    t := reg_c.tag;
    assert w.rp & w.pkv "chain op for a CQ with no chain";
    assert w.pkh = t "chain op for a tag not at the head of the park list";
    if rst = R_RUN & full(w, h) then
      w.rp := false;
      r.chain_down := true;
    else
      if rst = R_DRAIN then
        r.release := true;
      else
        r.cqe := true;
        r.slot := w.tail;
        r.phase := w.phase;
        w.tail := (w.tail + 1) % CQ_SIZE;
        if w.tail = 0 then
          w.phase := !w.phase;
        end;
      end;
      if w.pkt = t then
        w.pkv := false;
        undefine w.pkh;
        undefine w.pkt;
        w.rp := false;
        r.chain_down := true;
      else
        w.pkh := l;
        r.next := true;
        r.next_tag := l;
      end;
    end;

  case O_FLUSH:
    if w.pkv & !w.rp then
      w.rp := true;
      r.chain_up := true;
      r.next := true;
      r.next_tag := w.pkh;
    end;
  endswitch;

  r.cqs := w;
end;

-- R stage reads the RAMs after this edge's write, which is the write-to-read
-- bypass
procedure stage_r(var d: rd_t);
begin
  undefine d;
  d.cqs := ram_cqs[reg_r.cq];
  d.head := ram_head[reg_r.cq];
  if reg_r.kind = O_POP & !isundefined(ram_link[reg_r.tag]) then
    d.link := ram_link[reg_r.tag];
  end;
end;

function any_ready(): boolean;
begin
  return cpl_len > 0 |
         exists c: cq_t do
           !isundefined(db_in[c]) | !isundefined(pop_in[c]) |
           rst = R_DRAIN & !walked[c]
         end;
end;

-- one clock edge, after which the caller places the entering operation in R
procedure advance();
var fw_op: op_t; fw: res_t; o: op_t; r: res_t; d: rd_t;
begin
  fw_op := reg_w;
  fw := res_w;

  if busy(reg_w) then
    stage_w();
  end;

  if busy(reg_c) then
    stage_c(fw_op, fw, o, r);
    reg_w := o;
    res_w := r;
  else
    undefine reg_w;
    undefine res_w;
  end;

  if busy(reg_r) then
    stage_r(d);
    reg_c := reg_r;
    rd_c := d;
  else
    undefine reg_c;
    undefine rd_c;
  end;

  undefine reg_r;
end;

-- move the frame of CQ c on by one slot, so slot s becomes s - 1 and slot 0
-- becomes the last slot of the previous pass
function back(s: slot_t): slot_t;
begin
  return (s + CQ_SIZE - 1) % CQ_SIZE;
end;

procedure back_pair(var s: slot_t; var p: boolean);
begin
  if s = 0 then
    p := !p;
  end;
  s := back(s);
end;

procedure turn(c: cq_t);
var m0: boolean;
begin
  m0 := mem_ph[c][0];
  for s: 0..CQ_SIZE-2 do
    mem_ph[c][s] := mem_ph[c][s + 1];
  end;
  mem_ph[c][CQ_SIZE - 1] := !m0;

  back_pair(ram_cqs[c].tail, ram_cqs[c].phase);
  ram_head[c] := back(ram_head[c]);
  if !isundefined(db_in[c]) then
    db_in[c] := back(db_in[c]);
  end;

  if busy(reg_r) then
    if reg_r.cq = c & reg_r.kind = O_HDB then
      reg_r.val := back(reg_r.val);
    end;
  end;
  if busy(reg_c) then
    if reg_c.cq = c then
      if reg_c.kind = O_HDB then
        reg_c.val := back(reg_c.val);
      end;
      back_pair(rd_c.cqs.tail, rd_c.cqs.phase);
      rd_c.head := back(rd_c.head);
    end;
  end;
  if busy(reg_w) then
    if reg_w.cq = c then
      if reg_w.kind = O_HDB then
        reg_w.val := back(reg_w.val);
      end;
      back_pair(res_w.cqs.tail, res_w.cqs.phase);
      if res_w.head_we then
        res_w.head := back(res_w.head);
      end;
      if res_w.cqe then
        back_pair(res_w.slot, res_w.phase);
      end;
    end;
  end;
end;

startstate "CQs created"
begin
  undefine reg_r;
  undefine reg_c;
  undefine rd_c;
  undefine reg_w;
  undefine res_w;
  undefine ram_link;
  chains := 0;
  for c: cq_t do
    walked[c] := false;
  end;
  rst := R_RUN;
  undefine cpl_in;
  cpl_len := 0;
  undefine db_in;
  undefine pop_in;
  for t: tag_t do
    tag_st[t] := T_FREE;
    undefine tag_cq[t];
  end;
  for c: cq_t do
    cq_create(c);
  end;
  watch := false;
end;

-- clock, with at most one operation entering

rule "clock, completion enters"
  cpl_len > 0
==>
var t: tag_t; c: cq_t;
begin
  advance();
  t := cpl_in[0];
  for i: 0..NUM_TAG-2 do
    if i + 1 < cpl_len then
      cpl_in[i] := cpl_in[i + 1];
    end;
  end;
  cpl_len := cpl_len - 1;
  undefine cpl_in[cpl_len];
  assert tag_st[t] = T_REQ "completion request for a tag not held";
  tag_st[t] := T_PIPE;
  c := tag_cq[t];
  reg_r.kind := O_CPL;
  reg_r.cq := c;
  reg_r.tag := t;
  ord[c][ord_len[c]] := t;
  ord_len[c] := ord_len[c] + 1;
end;

ruleset c: cq_t do
  rule "clock, head doorbell enters"
    !isundefined(db_in[c])
  ==>
  begin
    advance();
    reg_r.kind := O_HDB;
    reg_r.cq := c;
    reg_r.val := db_in[c];
    undefine db_in[c];
  end;

  rule "clock, chain op enters"
    !isundefined(pop_in[c])
  ==>
  begin
    advance();
    reg_r.kind := O_POP;
    reg_r.cq := c;
    reg_r.tag := pop_in[c];
    undefine pop_in[c];
  end;

  rule "clock, flush op enters"
    rst = R_DRAIN & !walked[c]
  ==>
  begin
    advance();
    reg_r.kind := O_FLUSH;
    reg_r.cq := c;
    walked[c] := true;
  end;
end;

rule "clock, nothing to enter"
  !any_ready() & (busy(reg_r) | busy(reg_c) | busy(reg_w))
==>
begin
  advance();
end;

-- environment

ruleset t: tag_t; c: cq_t do
  rule "tag pool: completion request"
    tag_st[t] = T_FREE & rst = R_RUN & !watch
  ==>
  begin
    tag_st[t] := T_REQ;
    tag_cq[t] := c;
    cpl_in[cpl_len] := t;
    cpl_len := cpl_len + 1;
  end;
end;

-- the host rings its head after one or two CQEs, and leaves its CQs alone
-- while CC.EN is clear
ruleset c: cq_t do
  rule "host: consume CQE"
    rst = R_RUN & mem_ph[c][0] & !lag[c]
  ==>
  begin
    turn(c);
    lag[c] := true;
  end;

  rule "host: consume CQE and ring CQ head"
    rst = R_RUN & mem_ph[c][0] & isundefined(db_in[c])
  ==>
  begin
    turn(c);
    lag[c] := false;
    db_in[c] := 0;
  end;

  rule "host: ring CQ head"
    rst = R_RUN & lag[c] & isundefined(db_in[c])
  ==>
  begin
    lag[c] := false;
    db_in[c] := 0;
  end;
end;

rule "host: clear CC.EN"
  rst = R_RUN & !watch
==>
begin
  rst := R_DRAIN;
end;

rule "reset done, CQs created again"
  rst = R_DRAIN & chains = 0 & (forall c: cq_t do walked[c] end) &
  !busy(reg_r) & !busy(reg_c) & !busy(reg_w) &
  cpl_len = 0 & (forall t: tag_t do tag_st[t] = T_FREE end)
==>
begin
  assert forall c: cq_t do
    isundefined(pop_in[c]) & isundefined(db_in[c]) & !ram_cqs[c].pkv & !ram_cqs[c].rp
  end "park list or chain left at the end of the flush";
  for c: cq_t do
    cq_create(c);
  end;
  for c: cq_t do
    walked[c] := false;
  end;
  rst := R_RUN;
end;

-- liveness observer. While watch is set no completion is requested and the
-- host does not reset.

rule "observer: watch"
  !watch & rst = R_RUN
==>
begin
  watch := true;
end;

rule "observer: release"
  watch & forall t: tag_t do tag_st[t] = T_FREE end
==>
begin
  watch := false;
end;

function chain_bits(): 0..NUM_CQ;
var n: 0..NUM_CQ;
begin
  n := 0;
  for c: cq_t do
    if ram_cqs[c].rp then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "chain count matches the chain bits"
  chains = chain_bits();

invariant "park list only while a completion is parked"
  forall c: cq_t do
    ram_cqs[c].pkv -> exists t: tag_t do tag_st[t] = T_PARK & tag_cq[t] = c end
  end;
