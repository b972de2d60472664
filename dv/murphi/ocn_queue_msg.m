const
  NUM_SQ: 2;
  SQ_SIZE: 3;
  CQ_SIZE: 3;
  NUM_TAG: 2;
  FQ_DEPTH: 3;
  BQ_DEPTH: 2;

type
  sq_t: 0..NUM_SQ-1;
  sqcount_t: 0..SQ_SIZE-1;
  sqsize_t: 2..SQ_SIZE;
  cqslot_t: 0..CQ_SIZE-1;
  tag_t: 0..NUM_TAG-1;

  rst_t: enum {R_RUN, R_DRAIN, R_OFF};
  hsq_st_t: enum {HS_LIVE, HS_DELETING, HS_DELETED};
  q_st_t: enum {Q_VALID, Q_DEL_IDLE, Q_DEL_MARK, Q_DEL_COUNT, Q_INVALID};
  a_st_t: enum {A_IDLE, A_QUEUED, A_SERV, A_REARM};
  fq_kind_t: enum {F_SQE, F_MARK};
  bq_kind_t: enum {K_XFER, K_CPL};
  tag_st_t: enum {T_FREE, T_DISP, T_HELD, T_CPL};
  be_st_t: enum {B_HAVE, B_GONE};
  xf_t: enum {X_NONE, X_REQ, X_WRITE, X_DONE, X_REJECTED};

  fq_ent_t: record
    kind: fq_kind_t;
    sq: sq_t;
  end;

  bq_ent_t: record
    kind: bq_kind_t;
    tag: tag_t;
  end;

  tag_rec_t: record
    st: tag_st_t;
    sq: sq_t;
    aborted: boolean;
    be: be_st_t;
    xf: xf_t;
    wr: boolean;
    slot: cqslot_t;
  end;

var
  -- host. SQ entries are counted in three groups (behind a tail doorbell
  -- not yet stored, stored and not fetched, fetched without a CQE).
  rst: rst_t;
  watch: boolean;
  h_sq_st: array [sq_t] of hsq_st_t;
  h_pend: array [sq_t] of sqcount_t;
  h_fetched: array [sq_t] of sqcount_t;

  -- CQ head doorbell past the register unit
  head_msg: boolean;

  -- queue context
  q_st: array [sq_t] of q_st_t;

  -- fetch engine, entries between fetch pointer and tail
  f_avail: array [sq_t] of sqcount_t;
  notify: array [sq_t] of boolean;
  done: array [sq_t] of boolean;
  fq: array [0..FQ_DEPTH-1] of fq_ent_t;
  fq_len: 0..FQ_DEPTH;

  -- arbiter
  a_st: array [sq_t] of a_st_t;
  credit: 0..NUM_TAG;

  -- tag pool, back end, data mover
  tag: array [tag_t] of tag_rec_t;
  bq: array [0..BQ_DEPTH-1] of bq_ent_t;
  bq_len: 0..BQ_DEPTH;

  -- completion engine. CQ positions count from the host's head, so the next
  -- CQE goes to c_tail and c_lag entries are consumed but not yet reported.
  c_tail: cqslot_t;
  c_lag: cqslot_t;
  park: array [0..NUM_TAG-1] of tag_t;
  park_len: 0..NUM_TAG;

  -- interrupt unit
  msix_wr: boolean;
  m_slot: cqslot_t;

-- queues

procedure fq_push(k: fq_kind_t; s: sq_t);
begin
  assert fq_len < FQ_DEPTH "fetch queue overflow";
  fq[fq_len].kind := k;
  fq[fq_len].sq := s;
  fq_len := fq_len + 1;
end;

procedure fq_pop();
begin
  for i: 0..FQ_DEPTH-2 do
    if i + 1 < fq_len then
      fq[i] := fq[i + 1];
    end;
  end;
  fq_len := fq_len - 1;
  undefine fq[fq_len];
end;

procedure bq_push(k: bq_kind_t; t: tag_t);
begin
  assert bq_len < BQ_DEPTH "back-end queue overflow";
  bq[bq_len].kind := k;
  bq[bq_len].tag := t;
  bq_len := bq_len + 1;
end;

procedure bq_pop();
begin
  for i: 0..BQ_DEPTH-2 do
    if i + 1 < bq_len then
      bq[i] := bq[i + 1];
    end;
  end;
  bq_len := bq_len - 1;
  undefine bq[bq_len];
end;

procedure park_push(t: tag_t);
begin
  assert park_len < NUM_TAG "park list overflow";
  assert !exists i: 0..NUM_TAG-1 do i < park_len & park[i] = t end
    "tag parked twice";
  park[park_len] := t;
  park_len := park_len + 1;
end;

procedure park_pop();
begin
  for i: 0..NUM_TAG-2 do
    if i + 1 < park_len then
      park[i] := park[i + 1];
    end;
  end;
  park_len := park_len - 1;
  undefine park[park_len];
end;

-- helpers

-- SQ 1 is one entry smaller, which keeps the state space in reach
function sq_size(s: sq_t): sqsize_t;
begin
  return s = 0 ? SQ_SIZE : SQ_SIZE - 1;
end;

function cq_full(): boolean;
begin
  return c_tail + c_lag = CQ_SIZE - 1;
end;

function outstanding(s: sq_t): boolean;
begin
  return exists t: tag_t do tag[t].st != T_FREE & tag[t].sq = s end;
end;

function host_writes(): boolean;
begin
  return msix_wr |
         exists t: tag_t do
           tag[t].st != T_FREE & (tag[t].wr | tag[t].xf = X_WRITE)
         end;
end;

procedure tag_free(t: tag_t);
begin
  assert tag[t].st != T_FREE "tag released twice";
  assert !tag[t].wr & tag[t].xf != X_WRITE "tag released with a write in flight";
  assert !exists i: 0..NUM_TAG-1 do i < park_len & park[i] = t end
    "tag released while parked";
  assert !exists i: 0..BQ_DEPTH-1 do i < bq_len & bq[i].tag = t end
    "tag released with a back-end request queued";
  undefine tag[t];
  tag[t].st := T_FREE;
  credit := credit + 1;
end;

-- a CQE leaves as one host write and the tail moves on
procedure cqe_write(t: tag_t);
begin
  assert c_tail < CQ_SIZE - 1 "CQ tail passes the host's head";
  assert !tag[t].wr "second CQE write for one tag";
  tag[t].wr := true;
  tag[t].slot := c_tail;
  c_tail := c_tail + 1;
end;

-- completion request from the tag pool
procedure cpl_request(t: tag_t);
begin
  tag[t].st := T_CPL;
  if rst != R_RUN then
    tag_free(t);
  elsif cq_full() | park_len > 0 then
    park_push(t);
  else
    cqe_write(t);
  end;
end;

-- state of the function after CC.EN is set and the queues are created
procedure ctrl_init();
begin
  for s: sq_t do
    q_st[s] := Q_VALID;
    f_avail[s] := 0;
    notify[s] := false;
    undefine done[s];
    a_st[s] := A_IDLE;
  end;
  head_msg := false;
  undefine fq;
  fq_len := 0;
  credit := NUM_TAG;
  for t: tag_t do
    undefine tag[t];
    tag[t].st := T_FREE;
  end;
  undefine bq;
  bq_len := 0;
  c_tail := 0;
  c_lag := 0;
  undefine park;
  park_len := 0;
  msix_wr := false;
  undefine m_slot;
end;

procedure host_init();
begin
  for s: sq_t do
    h_sq_st[s] := HS_LIVE;
    h_pend[s] := 0;
    h_fetched[s] := 0;
  end;
end;

startstate "enabled"
begin
  rst := R_RUN;
  watch := false;
  host_init();
  ctrl_init();
end;

-- host

ruleset s: sq_t do
  -- an SQ entry is reused once its CQE is visible
  rule "host: submit and ring SQ tail"
    rst = R_RUN & !watch & h_sq_st[s] = HS_LIVE &
    h_pend[s] + f_avail[s] + h_fetched[s] < sq_size(s) - 1
  ==>
  begin
    h_pend[s] := h_pend[s] + 1;
  end;

  rule "host: delete SQ"
    rst = R_RUN & !watch & h_sq_st[s] = HS_LIVE &
    forall i: sq_t do q_st[i] = Q_VALID | q_st[i] = Q_INVALID end
  ==>
  begin
    assert q_st[s] = Q_VALID "delete of an SQ that is not valid";
    h_sq_st[s] := HS_DELETING;
    q_st[s] := Q_DEL_IDLE;
    if a_st[s] = A_QUEUED then
      a_st[s] := A_IDLE;
    end;
  end;

  rule "host: create SQ"
    rst = R_RUN & !watch & h_sq_st[s] = HS_DELETED
  ==>
  begin
    assert q_st[s] = Q_INVALID "create of an SQ that exists";
    q_st[s] := Q_VALID;
    f_avail[s] := 0;
    h_sq_st[s] := HS_LIVE;
  end;
end;

-- the host sees a CQE at its head once the write has landed
function head_visible(): boolean;
begin
  return c_tail > 0 &
         !exists t: tag_t do tag[t].st = T_CPL & tag[t].wr & tag[t].slot = 0 end;
end;

rule "host: consume CQE and ring CQ head"
  rst != R_OFF & head_visible() & !head_msg
==>
begin
  c_tail := c_tail - 1;
  c_lag := c_lag + 1;
  for t: tag_t do
    if tag[t].st = T_CPL & tag[t].wr then
      tag[t].slot := tag[t].slot - 1;
    end;
  end;
  if !isundefined(m_slot) then
    if m_slot = 0 then
      undefine m_slot;
    else
      m_slot := m_slot - 1;
    end;
  end;

  -- the register unit drops doorbells of a function in reset
  if rst = R_RUN then
    head_msg := true;
  end;
end;

rule "host: clear CC.EN"
  rst = R_RUN & !watch
==>
begin
  rst := R_DRAIN;
  for s: sq_t do
    if a_st[s] = A_QUEUED then
      a_st[s] := A_IDLE;
    end;
  end;
end;

rule "host: set CC.EN and create queues"
  rst = R_OFF
==>
begin
  host_init();
  ctrl_init();
  rst := R_RUN;
end;

-- host memory writes land in any order

ruleset t: tag_t do
  rule "host: data write lands"
    tag[t].st != T_FREE & tag[t].xf = X_WRITE
  ==>
  begin
    tag[t].xf := X_DONE;

    -- write response ends the transfer at the tag pool
    switch tag[t].st
    case T_HELD:
      cpl_request(t);
    case T_DISP:
    else
      error "transfer end for a tag not dispatched";
    endswitch;
  end;

  rule "host: CQE write lands"
    tag[t].st = T_CPL & tag[t].wr
  ==>
  var s: sq_t; i: cqslot_t;
  begin
    s := tag[t].sq;
    i := tag[t].slot;
    assert h_fetched[s] > 0 "CQE for an SQE never fetched";
    assert tag[t].xf = X_NONE | tag[t].xf = X_DONE "CQE visible before its data";
    assert !tag[t].aborted | h_sq_st[s] = HS_DELETING "aborted status outside a delete";
    h_fetched[s] := h_fetched[s] - 1;

    -- write response frees the tag and tells the interrupt unit
    if !msix_wr then
      msix_wr := true;
      m_slot := i;
    end;
    tag[t].wr := false;
    tag_free(t);
  end;
end;

rule "host: MSI-X write lands"
  msix_wr
==>
begin
  assert isundefined(m_slot) |
         !exists t: tag_t do tag[t].st = T_CPL & tag[t].wr & tag[t].slot = m_slot end
    "interrupt visible before its CQE";
  msix_wr := false;
  undefine m_slot;
end;

-- fetch engine and arbiter

ruleset s: sq_t do
  rule "fetch: tail doorbell"
    h_pend[s] > 0 & !notify[s]
  ==>
  begin
    f_avail[s] := f_avail[s] + h_pend[s];
    h_pend[s] := 0;
    notify[s] := true;
  end;

  rule "arb: doorbell"
    notify[s]
  ==>
  begin
    notify[s] := false;
    switch a_st[s]
    case A_IDLE:
      if rst = R_RUN & q_st[s] = Q_VALID then
        a_st[s] := A_QUEUED;
      end;
    case A_SERV:
      a_st[s] := A_REARM;
    case A_QUEUED, A_REARM:
    endswitch;
  end;

  -- the grant and its fetch are one step
  rule "arb: grant and fetch"
    a_st[s] = A_QUEUED & credit > 0 & rst = R_RUN & q_st[s] = Q_VALID
  ==>
  begin
    assert isundefined(done[s]) "grant with the previous one not done";
    a_st[s] := A_SERV;
    credit := credit - 1;
    if f_avail[s] > 0 then
      f_avail[s] := f_avail[s] - 1;
      h_fetched[s] := h_fetched[s] + 1;
      fq_push(F_SQE, s);
    else
      credit := credit + 1;
    end;
    done[s] := f_avail[s] > 0;
  end;

  rule "arb: fetch done"
    !isundefined(done[s])
  ==>
  var left: boolean;
  begin
    left := done[s];
    undefine done[s];
    switch a_st[s]
    case A_SERV:
      if left & rst = R_RUN & q_st[s] = Q_VALID then
        a_st[s] := A_QUEUED;
      else
        a_st[s] := A_IDLE;
      end;
    case A_REARM:
      if rst = R_RUN & q_st[s] = Q_VALID then
        a_st[s] := A_QUEUED;
      else
        a_st[s] := A_IDLE;
      end;
    else
      error "fetch done for an SQ not in service";
    endswitch;
  end;

  rule "fetch: delete marker"
    q_st[s] = Q_DEL_IDLE & a_st[s] = A_IDLE & h_pend[s] = 0 & !notify[s]
  ==>
  begin
    fq_push(F_MARK, s);
    q_st[s] := Q_DEL_MARK;
  end;

  rule "qctx: delete done"
    q_st[s] = Q_DEL_COUNT & !outstanding(s) & rst = R_RUN
  ==>
  begin
    assert a_st[s] = A_IDLE "delete done while the SQ is in the arbiter";
    assert h_pend[s] = 0 & !notify[s] "delete done with a doorbell in flight";
    assert !exists i: 0..FQ_DEPTH-1 do i < fq_len & fq[i].sq = s end
      "delete done with an SQE on its way to the parser";
    q_st[s] := Q_INVALID;
    undefine f_avail[s];

    -- delete response to the host, entries never fetched end silently
    assert h_fetched[s] = 0 "fetched SQE left without a CQE at delete";
    h_sq_st[s] := HS_DELETED;
  end;
end;

-- parser

rule "parse: SQE"
  fq_len > 0 & fq[0].kind = F_SQE
==>
var s: sq_t; t: tag_t; found: boolean;
begin
  s := fq[0].sq;
  fq_pop();

  -- the reserved tag, lowest free one
  found := false;
  for i: tag_t do
    if !found & tag[i].st = T_FREE then
      t := i;
      found := true;
    end;
  end;
  assert found "no free tag behind a credit";

  if rst != R_RUN then
    credit := credit + 1;
  else
    tag[t].sq := s;
    tag[t].xf := X_NONE;
    tag[t].wr := false;
    switch q_st[s]
    case Q_VALID:
      tag[t].st := T_DISP;
      tag[t].aborted := false;
      tag[t].be := B_HAVE;
    case Q_DEL_IDLE, Q_DEL_MARK:
      tag[t].aborted := true;
      cpl_request(t);
    else
      error "SQE behind its SQ's delete marker";
    endswitch;
  end;
end;

rule "parse: delete marker"
  fq_len > 0 & fq[0].kind = F_MARK
==>
var s: sq_t;
begin
  s := fq[0].sq;
  fq_pop();
  assert q_st[s] = Q_DEL_MARK "delete marker for an SQ not deleting";
  q_st[s] := Q_DEL_COUNT;
end;

-- back end

ruleset t: tag_t do
  rule "back end: transfer request"
    tag[t].st = T_DISP & tag[t].be = B_HAVE & tag[t].xf = X_NONE &
    bq_len < BQ_DEPTH
  ==>
  begin
    bq_push(K_XFER, t);
    tag[t].xf := X_REQ;
  end;

  rule "back end: completion"
    tag[t].st = T_DISP & tag[t].be = B_HAVE & bq_len < BQ_DEPTH
  ==>
  begin
    bq_push(K_CPL, t);
    tag[t].be := B_GONE;
  end;
end;

-- tag pool

rule "tag pool: back-end request"
  bq_len > 0
==>
var t: tag_t; k: bq_kind_t;
begin
  t := bq[0].tag;
  k := bq[0].kind;
  bq_pop();
  assert tag[t].st = T_DISP "back-end request for a tag not dispatched";
  switch k
  case K_XFER:
    assert tag[t].xf = X_REQ "transfer request with a transfer active";
    if rst != R_RUN then
      tag[t].xf := X_REJECTED;
    else
      tag[t].xf := X_WRITE;
    end;
  case K_CPL:
    if tag[t].xf = X_WRITE then
      tag[t].st := T_HELD;
    else
      cpl_request(t);
    end;
  endswitch;
end;

-- completion engine

rule "cpl: head doorbell"
  head_msg
==>
begin
  head_msg := false;
  c_lag := 0;
end;

rule "cpl: replay parked"
  park_len > 0 & !cq_full() & rst = R_RUN
==>
var t: tag_t;
begin
  t := park[0];
  park_pop();
  cqe_write(t);
end;

rule "cpl: flush parked"
  park_len > 0 & rst = R_DRAIN
==>
var t: tag_t;
begin
  t := park[0];
  park_pop();
  tag_free(t);
end;

-- reset and error manager

rule "rst: drain done"
  rst = R_DRAIN & park_len = 0 &
  (forall t: tag_t do tag[t].st = T_FREE end) &
  fq_len = 0 & !host_writes() &
  (forall s: sq_t do
     a_st[s] = A_IDLE & h_pend[s] = 0 & !notify[s]
   end) &
  !head_msg
==>
begin
  assert credit = NUM_TAG "tag credit lost";
  assert fq_len = 0 & bq_len = 0 "request left in a queue at drain";
  assert !host_writes() "host write left in flight at drain";
  assert !head_msg & forall s: sq_t do
    h_pend[s] = 0 & !notify[s] & isundefined(done[s])
  end "doorbell left in flight at drain";
  ctrl_init();
  rst := R_OFF;
end;

-- liveness observer. While watch is set the host only consumes CQEs and
-- rings CQ heads.

rule "observer: watch"
  rst = R_RUN & !watch
==>
begin
  watch := true;
end;

rule "observer: release"
  watch &
  (forall s: sq_t do
     (q_st[s] = Q_INVALID |
      q_st[s] = Q_VALID & h_pend[s] = 0 & f_avail[s] = 0) &
     h_fetched[s] = 0
   end)
==>
begin
  watch := false;
end;

function free_tags(): 0..NUM_TAG;
var n: 0..NUM_TAG;
begin
  n := 0;
  for t: tag_t do
    if tag[t].st = T_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function sqes_to_parse(): 0..FQ_DEPTH;
var n: 0..FQ_DEPTH;
begin
  n := 0;
  for i: 0..FQ_DEPTH-1 do
    if i < fq_len & fq[i].kind = F_SQE then
      n := n + 1;
    end;
  end;
  return n;
end;

invariant "every credit taken at a grant is one free tag held for its SQE"
  credit + sqes_to_parse() = free_tags();

liveness "traffic and every SQ delete finish once the host stops submitting" !watch;
