-- ============================================================================
-- mpsn_msg.m
-- Message model of the exactly-once replay protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------

const
  HOSTS         : 2;
  TAGS          : 1;      -- tags per host
  SEQ_MOD       : 2;      -- 1-bit sequence and broadcast numbers
  BWRAP         : 1;      -- broadcasts per synchronization, SEQ_MOD / 2
  RETRY_LIMIT   : 1;      -- R, two attempts per phase
  CHAN          : 2;      -- packets in flight per ring direction
  MAX_REQS      : 2;
  H0_REQS       : 1;      -- requests of host 0
  H1_REQS       : 1;      -- requests of host 1
  H0_UNICAST    : true;   -- host 0 also issues writes and rmw
  BCAST_ON      : true;   -- host 0 issues broadcasts
  NVALS         : HOSTS * MAX_REQS + 1;
  CTRL_RESETS   : 1;
  NODE_RESETS   : 0;
  LOSSES        : 1;      -- packets lost, corrupted or dropped from insertion

  -- Rules of the revised specification (true) against the first text (false)
  FIX_RST_QUAR  : true;   -- M-1, no tag allocated until the reset quarantine ends
  FIX_ACK_CODE  : true;   -- M-2, only an OK acknowledgement counts
  FIX_TIMEOUT   : true;   -- M-3, TIMEOUT and NOT_SENT unsynchronize the pair
  FIX_REC_OP    : true;   -- M-3, the record holds the op and rule 4 compares it
  FIX_BWRAP     : true;   -- M-4, broadcasts resynchronized every BWRAP broadcasts
  FIX_DONE_SEQ  : true;   -- M-5, a completion sets done only while the record holds its seq
  FIX_REFUSAL   : true;   -- M-6, a refusal is cached as the done answer
  FIX_SYNC_BUSY : true;   -- M-7, sync op PENDING while the host's entry is occupied

-- ----------------------------------------------------------------------------
-- Types
-- ----------------------------------------------------------------------------

type
  host_t  : 0..HOSTS-1;
  tag_t   : 0..TAGS-1;
  seq_t   : 0..SEQ_MOD-1;
  req_t   : 0..MAX_REQS-1;
  val_t   : 0..NVALS-1;     -- 0 reset value, h*MAX_REQS+r+1 written by request r of host h

  op_t    : enum { OP_WRITE, OP_READ, OP_CAS, OP_SYNC, OP_BCAST };
  kind_t  : enum { K_REQ, K_FINAL, K_BCAST, K_ACK };
  code_t  : enum { C_OK, C_MISMATCH, C_BUSY, C_STALLED, C_BTIMEOUT, C_NORECORD };

  pkt_t : record
    kind   : kind_t;
    host   : host_t;
    tag    : tag_t;
    op     : op_t;
    retry  : boolean;
    seq    : seq_t;
    member : boolean;        -- broadcast group holds the node
    w0     : val_t;          -- data or expected value
    w1     : val_t;          -- new value of a compare-and-write
    bprop  : seq_t;          -- proposed broadcast number of a sync op
    code   : code_t;
    data   : val_t;
    rvalid : boolean;        -- record returned by a sync op
    rseq   : seq_t;
    rid    : req_t;          -- ghost request identity
    live   : boolean;        -- ghost, sent by the phase now on its tag
  end;

  chan_t : record
    n : 0..CHAN;
    p : array [0..CHAN-1] of pkt_t;
  end;

  hreq_t    : enum { R_WRITE, R_RMW, R_BCAST_IN, R_BCAST_OUT };
  phase_t   : enum { P_SYNC, P_WRITE, P_READ, P_CAS, P_BCAST };
  tstate_t  : enum { T_FREE, T_WAIT, T_QUAR };
  verdict_t : enum { V_NONE, V_OPEN, V_DONE, V_NOT, V_UNKNOWN };

  ctl_t : record
    next      : 0..MAX_REQS;
    active    : boolean;
    kind      : hreq_t;
    phase     : phase_t;
    has_tag   : boolean;
    tag       : tag_t;
    attempts  : 0..RETRY_LIMIT;
    sent      : 0..RETRY_LIMIT+1;
    want_send : boolean;
    cur_seq   : seq_t;
    expect    : val_t;
    seq       : seq_t;
    bseq      : seq_t;
    bcount    : 0..BWRAP;   -- broadcasts since the last broadcast synchronization
    synced    : boolean;
    bsynced   : boolean;
  end;

  rec_t : record
    valid : boolean;
    seq   : seq_t;
    op    : op_t;
    done  : boolean;
    code  : code_t;
    data  : val_t;
  end;

  brec_t : record
    valid   : boolean;
    seq     : seq_t;
    applied : boolean;
  end;

  qst_t : enum { Q_WAIT, Q_HANDED, Q_RAISED };

  qent_t : record
    valid  : boolean;
    st     : qst_t;
    bcast  : boolean;
    op     : op_t;
    seq    : seq_t;
    tag    : tag_t;
    w0     : val_t;
    w1     : val_t;
    rid    : req_t;
    live   : boolean;
  end;

  ins_t : record
    valid : boolean;
    p     : pkt_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  up       : chan_t;                     -- controller to node
  down     : chan_t;                     -- node to controller
  ctl      : array [host_t] of ctl_t;
  tags     : array [host_t] of array [tag_t] of tstate_t;
  rst_quar : boolean;                    -- no allocation after a controller reset
  rec      : array [host_t] of rec_t;
  brec     : array [host_t] of brec_t;
  qent     : array [host_t] of qent_t;
  ins      : array [host_t] of ins_t;
  stalled  : boolean;
  orphan   : qent_t;                     -- access held across a node reset
  ohost    : host_t;
  reg      : val_t;
  applied  : array [host_t] of array [req_t] of boolean;
  verdict  : array [host_t] of array [req_t] of verdict_t;
  cresets  : 0..CTRL_RESETS;
  nresets  : 0..NODE_RESETS;
  losses   : 0..LOSSES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function value_of(h : host_t; r : req_t) : val_t;
begin
  return h * MAX_REQS + r + 1;
end;

function reqs_of(h : host_t) : 0..MAX_REQS;
begin
  if h = 0 then return H0_REQS; else return H1_REQS; endif;
end;

function next_seq(s : seq_t) : seq_t;
begin
  if s = SEQ_MOD - 1 then return 0; else return s + 1; endif;
end;

procedure push(var c : chan_t; p : pkt_t);
begin
  assert c.n < CHAN "push to a full channel";
  c.p[c.n] := p;
  c.n := c.n + 1;
end;

procedure remove(var c : chan_t; i : 0..CHAN-1);
begin
  for j : 0..CHAN-1 do
    if j >= i & j + 1 < c.n then c.p[j] := c.p[j + 1]; endif;
  endfor;
  c.n := c.n - 1;
  undefine c.p[c.n];
end;

function on_ring(h : host_t; t : tag_t) : boolean;
begin
  for i : 0..CHAN-1 do
    if i < up.n then
      if up.p[i].host = h & up.p[i].tag = t then return true; endif;
    endif;
    if i < down.n then
      if down.p[i].host = h & down.p[i].tag = t then return true; endif;
    endif;
  endfor;
  return false;
end;

-- an answer of the tag may still reach the controller within QUARANTINE_TIME
function may_answer(h : host_t; t : tag_t) : boolean;
begin
  return on_ring(h, t)
         | (ins[h].valid & ins[h].p.tag = t)
         | (qent[h].valid & qent[h].tag = t & qent[h].st != Q_RAISED);
end;

function writes(k : hreq_t) : boolean;
begin
  return k = R_WRITE | k = R_RMW | k = R_BCAST_IN;
end;

-- the ghost live flag goes down on every packet of an ended phase
procedure retire(h : host_t);
begin
  for i : 0..CHAN-1 do
    if i < up.n then
      if up.p[i].host = h then up.p[i].live := false; endif;
    endif;
    if i < down.n then
      if down.p[i].host = h then down.p[i].live := false; endif;
    endif;
  endfor;
  if ins[h].valid then ins[h].p.live := false; endif;
  if qent[h].valid then qent[h].live := false; endif;
end;

-- ghost checks on the register

procedure apply_write(h : host_t; r : req_t);
begin
  if applied[h][r] then error "write applied twice"; endif;
  if verdict[h][r] = V_NOT then error "write applied after completion said not applied"; endif;
  if verdict[h][r] = V_NONE then error "write of a request never issued"; endif;
  applied[h][r] := true;
  reg := value_of(h, r);
end;

procedure complete(h : host_t; v : verdict_t);
var r : req_t;
begin
  r := ctl[h].next - 1;
  if verdict[h][r] != V_OPEN then error "request completed twice"; endif;
  if v = V_DONE & writes(ctl[h].kind) & !applied[h][r] then
    error "write reported done but not applied";
  endif;
  if v = V_NOT & applied[h][r] then error "write reported not applied but applied"; endif;
  verdict[h][r] := v;
  ctl[h].active := false;
  undefine ctl[h].kind;
  undefine ctl[h].phase;
  undefine ctl[h].cur_seq;
  undefine ctl[h].expect;
end;

-- ----------------------------------------------------------------------------
-- Controller
-- ----------------------------------------------------------------------------

procedure first_phase(h : host_t);
begin
  if ctl[h].kind = R_BCAST_IN | ctl[h].kind = R_BCAST_OUT then
    if ctl[h].bsynced then ctl[h].phase := P_BCAST; else ctl[h].phase := P_SYNC; endif;
  else
    if !ctl[h].synced then ctl[h].phase := P_SYNC;
    elsif ctl[h].kind = R_WRITE then ctl[h].phase := P_WRITE;
    else ctl[h].phase := P_READ;
    endif;
  endif;
end;

procedure unsync_bcast(h : host_t);
begin
  ctl[h].bsynced := false;
  ctl[h].bcount := 0;
end;

procedure end_tag(h : host_t; quarantine : boolean);
begin
  if quarantine then tags[h][ctl[h].tag] := T_QUAR; else tags[h][ctl[h].tag] := T_FREE; endif;
  retire(h);
  ctl[h].has_tag := false;
  undefine ctl[h].tag;
  ctl[h].attempts := 0;
  ctl[h].sent := 0;
  ctl[h].want_send := false;
end;

function op_of(ph : phase_t) : op_t;
begin
  switch ph
    case P_SYNC:  return OP_SYNC;
    case P_WRITE: return OP_WRITE;
    case P_READ:  return OP_READ;
    case P_CAS:   return OP_CAS;
  else return OP_BCAST;
  endswitch;
end;

function build(h : host_t) : pkt_t;
var p : pkt_t;
begin
  undefine p;
  p.host := h;
  p.tag := ctl[h].tag;
  p.op := op_of(ctl[h].phase);
  p.retry := ctl[h].sent > 0;
  p.seq := ctl[h].cur_seq;
  p.rid := ctl[h].next - 1;
  p.live := true;
  switch ctl[h].phase
    case P_SYNC:
      p.kind := K_REQ;
      p.bprop := ctl[h].bseq;
    case P_WRITE:
      p.kind := K_REQ;
      p.w0 := value_of(h, ctl[h].next - 1);
    case P_READ:
      p.kind := K_REQ;
    case P_CAS:
      p.kind := K_REQ;
      p.w0 := ctl[h].expect;
      p.w1 := value_of(h, ctl[h].next - 1);
    case P_BCAST:
      p.kind := K_BCAST;
      p.member := ctl[h].kind = R_BCAST_IN;
      p.w0 := value_of(h, ctl[h].next - 1);
  endswitch;
  return p;
end;

-- a unicast phase ended with a node answer
procedure final_answer(h : host_t; c : code_t; d : val_t);
begin
  switch c
    case C_OK:
      switch ctl[h].phase
        case P_WRITE: complete(h, V_DONE);
        case P_CAS:   complete(h, V_DONE);
        case P_READ:
          ctl[h].expect := d;
          ctl[h].phase := P_CAS;
      else error "OK for an unexpected phase";
      endswitch;
    case C_MISMATCH:
      if ctl[h].phase != P_CAS then error "CAS_MISMATCH outside a compare-and-write"; endif;
      complete(h, V_NOT);                       -- CONFLICT at RMW_LIMIT 1
    case C_BUSY:     complete(h, V_NOT);
    case C_STALLED:  complete(h, V_NOT);
    case C_BTIMEOUT: complete(h, V_NOT);
    case C_NORECORD:
      ctl[h].synced := false;
      complete(h, V_UNKNOWN);
  endswitch;
end;

ruleset h : host_t; k : hreq_t do
  rule "host issues a request"
    !ctl[h].active & ctl[h].next < reqs_of(h)
    & ((h = 0 & BCAST_ON & (k = R_BCAST_IN | k = R_BCAST_OUT))
       | ((h != 0 | H0_UNICAST) & (k = R_WRITE | k = R_RMW)))
  ==>
  begin
    ctl[h].active := true;
    ctl[h].kind := k;
    verdict[h][ctl[h].next] := V_OPEN;
    ctl[h].next := ctl[h].next + 1;
    first_phase(h);
  end;
endruleset;

ruleset h : host_t; t : tag_t do
  rule "allocate tag"
    ctl[h].active & !ctl[h].has_tag & tags[h][t] = T_FREE & !rst_quar
  ==>
  begin
    tags[h][t] := T_WAIT;
    ctl[h].has_tag := true;
    ctl[h].tag := t;
    ctl[h].attempts := 0;
    ctl[h].sent := 0;
    ctl[h].want_send := true;
    switch ctl[h].phase
      case P_SYNC:
        ctl[h].cur_seq := ctl[h].seq;
      case P_BCAST:
        if FIX_BWRAP & ctl[h].bcount = BWRAP then
          -- every node is synchronized again before a number can be reused
          unsync_bcast(h);
          ctl[h].phase := P_SYNC;
          ctl[h].cur_seq := ctl[h].seq;
        else
          ctl[h].bseq := next_seq(ctl[h].bseq);
          ctl[h].cur_seq := ctl[h].bseq;
          if ctl[h].bcount < BWRAP then ctl[h].bcount := ctl[h].bcount + 1; endif;
        endif;
    else
      ctl[h].seq := next_seq(ctl[h].seq);
      ctl[h].cur_seq := ctl[h].seq;
    endswitch;
  end;

  rule "quarantine ends"
    tags[h][t] = T_QUAR & !may_answer(h, t)
  ==>
  begin
    tags[h][t] := T_FREE;
  end;
endruleset;

rule "reset quarantine ends"
  rst_quar & forall h : host_t do forall t : tag_t do !may_answer(h, t) endforall endforall
==>
begin
  rst_quar := false;
end;

ruleset h : host_t do
  rule "transmit"
    ctl[h].active & ctl[h].has_tag & ctl[h].want_send & up.n < CHAN
  ==>
  begin
    push(up, build(h));
    ctl[h].want_send := false;
    if ctl[h].sent <= RETRY_LIMIT then ctl[h].sent := ctl[h].sent + 1; endif;
  end;

  rule "attempt deadline"
    ctl[h].active & ctl[h].has_tag
  ==>
  begin
    if ctl[h].attempts < RETRY_LIMIT then
      ctl[h].attempts := ctl[h].attempts + 1;
      ctl[h].want_send := true;
    elsif ctl[h].phase = P_BCAST then
      end_tag(h, true);
      if FIX_TIMEOUT then unsync_bcast(h); endif;
      if ctl[h].kind = R_BCAST_IN then complete(h, V_UNKNOWN); else complete(h, V_DONE); endif;
    elsif ctl[h].sent = 0 then
      end_tag(h, false);
      if FIX_TIMEOUT then ctl[h].synced := false; endif;
      complete(h, V_NOT);                       -- NOT_SENT
    else
      end_tag(h, true);
      if FIX_TIMEOUT then ctl[h].synced := false; endif;
      complete(h, V_UNKNOWN);                   -- TIMEOUT
    endif;
  end;
endruleset;

rule "controller receives"
  down.n > 0
==>
var p : pkt_t; h : host_t;
begin
  p := down.p[0];
  remove(down, 0);
  h := p.host;
  switch p.kind
    case K_REQ:
      error "unserved request returned from a node in SYNC";
    case K_BCAST:
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase = P_BCAST
         & ctl[h].cur_seq = p.seq & ctl[h].kind = R_BCAST_OUT then
        if !p.live then error "returned broadcast of an earlier phase matched"; endif;
        end_tag(h, ctl[h].sent > 1);
        complete(h, V_DONE);
      endif;
    case K_ACK:
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase = P_BCAST
         & ctl[h].cur_seq = p.seq & ctl[h].kind = R_BCAST_IN then
        if !p.live then error "acknowledgement of an earlier phase matched"; endif;
        end_tag(h, ctl[h].sent > 1);
        if p.code = C_OK | !FIX_ACK_CODE then
          complete(h, V_DONE);
        else
          unsync_bcast(h);
          complete(h, V_UNKNOWN);               -- PARTIAL
        endif;
      endif;
    case K_FINAL:
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase != P_BCAST
         & ctl[h].cur_seq = p.seq & op_of(ctl[h].phase) = p.op then
        if tags[h][p.tag] != T_WAIT then error "response matched a tag that is not waiting"; endif;
        if !p.live then error "late response matched a later phase"; endif;
        end_tag(h, ctl[h].sent > 1);
        if ctl[h].phase = P_SYNC then
          if p.code != C_OK | !p.rvalid then error "sync op answered without a valid record"; endif;
          ctl[h].seq := p.rseq;
          ctl[h].synced := true;
          ctl[h].bsynced := true;
          ctl[h].bcount := 0;
          first_phase(h);
        else
          final_answer(h, p.code, p.data);
        endif;
      endif;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Node
-- ----------------------------------------------------------------------------

procedure set_rec(h : host_t; s : seq_t; o : op_t);
begin
  rec[h].valid := true;
  rec[h].seq := s;
  if FIX_REC_OP then rec[h].op := o; else undefine rec[h].op; endif;
  rec[h].done := false;
  undefine rec[h].code;
  undefine rec[h].data;
end;

procedure refuse(h : host_t; s : seq_t; o : op_t; c : code_t);
begin
  set_rec(h, s, o);
  if FIX_REFUSAL then rec[h].done := true; rec[h].code := c; rec[h].data := 0; endif;
end;

function answer(p : pkt_t; k : kind_t; c : code_t) : pkt_t;
var q : pkt_t;
begin
  q := p;
  q.kind := k;
  undefine q.w0;
  undefine q.w1;
  undefine q.bprop;
  undefine q.member;
  undefine q.data;
  q.code := c;
  return q;
end;

function replay(p : pkt_t; c : code_t; d : val_t) : pkt_t;
var q : pkt_t;
begin
  q := answer(p, K_FINAL, c);
  q.data := d;
  return q;
end;

procedure enqueue(h : host_t; p : pkt_t);
begin
  qent[h].valid := true;
  qent[h].st := Q_WAIT;
  qent[h].bcast := p.kind = K_BCAST;
  qent[h].op := p.op;
  qent[h].seq := p.seq;
  qent[h].tag := p.tag;
  if p.op = OP_READ then undefine qent[h].w0; else qent[h].w0 := p.w0; endif;
  if p.op = OP_CAS then qent[h].w1 := p.w1; else undefine qent[h].w1; endif;
  qent[h].rid := p.rid;
  qent[h].live := p.live;
end;

-- PENDING answers are not carried back, because the controller only counts them.
procedure node_request(p : pkt_t);
var h : host_t; q : pkt_t;
begin
  h := p.host;
  if p.op = OP_SYNC & FIX_SYNC_BUSY & qent[h].valid then
    -- rule 1, PENDING
  elsif p.op = OP_SYNC then
    if FIX_SYNC_BUSY then
      undefine ins[h];
      ins[h].valid := false;
    endif;
    if !rec[h].valid then set_rec(h, p.seq, OP_SYNC); endif;
    brec[h].valid := true;
    brec[h].seq := p.bprop;
    brec[h].applied := false;
    q := answer(p, K_FINAL, C_OK);
    q.rvalid := rec[h].valid;
    q.rseq := rec[h].seq;
    push(down, q);
  elsif qent[h].valid & !qent[h].bcast & qent[h].seq = p.seq then
    -- rule 2, PENDING
    if !rec[h].valid then
      set_rec(h, p.seq, p.op);
    else
      rec[h].seq := p.seq;
      if FIX_REC_OP then rec[h].op := p.op; endif;
    endif;
  elsif p.retry & !rec[h].valid then
    push(down, answer(p, K_FINAL, C_NORECORD));
  elsif p.retry & rec[h].seq = p.seq & (!FIX_REC_OP | rec[h].op = p.op) & rec[h].done then
    push(down, replay(p, rec[h].code, rec[h].data));
  elsif qent[h].valid then
    refuse(h, p.seq, p.op, C_BUSY);
    push(down, answer(p, K_FINAL, C_BUSY));
  elsif stalled then
    refuse(h, p.seq, p.op, C_STALLED);
    push(down, answer(p, K_FINAL, C_STALLED));
  else
    set_rec(h, p.seq, p.op);
    enqueue(h, p);
  endif;
end;

-- a broadcast to a group that holds the node is answered by its acknowledgement
procedure node_broadcast(p : pkt_t);
var h : host_t;
begin
  h := p.host;
  if p.retry & !brec[h].valid then
    if p.member & !ins[h].valid then
      ins[h].valid := true;
      ins[h].p := answer(p, K_ACK, C_NORECORD);
    endif;
  elsif brec[h].valid & brec[h].seq = p.seq & brec[h].applied then
    if p.member & !ins[h].valid then
      ins[h].valid := true;
      ins[h].p := answer(p, K_ACK, C_OK);
    endif;
  else
    brec[h].valid := true;
    brec[h].seq := p.seq;
    brec[h].applied := false;
    if p.member & !qent[h].valid then enqueue(h, p); endif;
  endif;
  if !p.member then push(down, p); endif;
end;

rule "node takes a packet"
  up.n > 0 & down.n < CHAN
==>
var p : pkt_t;
begin
  p := up.p[0];
  remove(up, 0);
  switch p.kind
    case K_REQ:   node_request(p);
    case K_BCAST: node_broadcast(p);
  else error "node received an unexpected packet kind";
  endswitch;
end;

ruleset h : host_t do
  rule "node inserts a response"
    ins[h].valid & down.n < CHAN
  ==>
  begin
    push(down, ins[h].p);
    undefine ins[h];
    ins[h].valid := false;
  end;

  rule "insertion limit drops a response"
    ins[h].valid & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    undefine ins[h];
    ins[h].valid := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Instrument bridge
-- ----------------------------------------------------------------------------

function bridge_busy() : boolean;
begin
  if orphan.valid then return true; endif;
  for h : host_t do
    if qent[h].valid & qent[h].st != Q_WAIT then return true; endif;
  endfor;
  return false;
end;

-- result crosses back to the ring side
procedure finish(h : host_t; c : code_t; d : val_t);
var p : pkt_t;
begin
  stalled := false;
  undefine p;
  p.host := h;
  p.tag := qent[h].tag;
  p.op := qent[h].op;
  p.retry := false;
  p.seq := qent[h].seq;
  p.rid := qent[h].rid;
  p.live := qent[h].live;
  p.code := c;
  if qent[h].bcast then
    p.kind := K_ACK;
    if brec[h].valid & brec[h].seq = qent[h].seq & c = C_OK then brec[h].applied := true; endif;
    if c = C_OK then undefine ins[h]; ins[h].valid := true; ins[h].p := p; endif;
  else
    p.kind := K_FINAL;
    p.data := d;
    if rec[h].valid & (rec[h].seq = qent[h].seq | !FIX_DONE_SEQ) then
      rec[h].done := true;
      rec[h].code := c;
      rec[h].data := d;
    endif;
    undefine ins[h];
    ins[h].valid := true;
    ins[h].p := p;
  endif;
  undefine qent[h];
  qent[h].valid := false;
end;

ruleset h : host_t do
  rule "bridge takes an access"
    qent[h].valid & qent[h].st = Q_WAIT & !bridge_busy() & !stalled
  ==>
  begin
    qent[h].st := Q_HANDED;
  end;

  rule "instrument raises the access"
    qent[h].valid & qent[h].st = Q_HANDED & !stalled
  ==>
  begin
    qent[h].st := Q_RAISED;
  end;

  rule "instrument acknowledges"
    qent[h].valid & qent[h].st = Q_RAISED
  ==>
  var old : val_t;
  begin
    old := reg;
    switch qent[h].op
      case OP_READ:
        finish(h, C_OK, old);
      case OP_CAS:
        if reg = qent[h].w0 then
          apply_write(h, qent[h].rid);
          finish(h, C_OK, old);
        else
          finish(h, C_MISMATCH, old);
        endif;
    else
      apply_write(h, qent[h].rid);
      finish(h, C_OK, 0);
    endswitch;
  end;

  rule "bridge timeout raises the abort"
    qent[h].valid & qent[h].st != Q_WAIT & !stalled
  ==>
  begin
    stalled := true;
  end;

  rule "abort confirmed before the access was raised"
    qent[h].valid & qent[h].st = Q_HANDED & stalled
  ==>
  begin
    finish(h, C_BTIMEOUT, 0);
  end;
endruleset;

rule "instrument acknowledges the held access"
  orphan.valid
==>
begin
  if orphan.op = OP_CAS then
    if reg = orphan.w0 then apply_write(ohost, orphan.rid); endif;
  elsif orphan.op != OP_READ then
    apply_write(ohost, orphan.rid);
  endif;
  undefine orphan;
  orphan.valid := false;
  undefine ohost;
end;

rule "held access is never raised"
  orphan.valid & orphan.st = Q_HANDED
==>
begin
  undefine orphan;
  orphan.valid := false;
  undefine ohost;
end;

-- ----------------------------------------------------------------------------
-- Ring faults and resets
-- ----------------------------------------------------------------------------

ruleset i : 0..CHAN-1 do
  rule "packet lost before the node"
    i < up.n & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    remove(up, i);
  end;

  rule "packet lost after the node"
    i < down.n & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    remove(down, i);
  end;
endruleset;

ruleset s : seq_t do
  rule "controller reset"
    cresets < CTRL_RESETS
  ==>
  begin
    cresets := cresets + 1;
    for h : host_t do
      if ctl[h].active then
        verdict[h][ctl[h].next - 1] := V_UNKNOWN;
      endif;
      retire(h);
      ctl[h].active := false;
      undefine ctl[h].kind;
      undefine ctl[h].phase;
      undefine ctl[h].cur_seq;
      undefine ctl[h].expect;
      ctl[h].has_tag := false;
      undefine ctl[h].tag;
      ctl[h].attempts := 0;
      ctl[h].sent := 0;
      ctl[h].want_send := false;
      ctl[h].seq := s;
      ctl[h].bseq := s;
      ctl[h].bcount := 0;
      ctl[h].synced := false;
      ctl[h].bsynced := false;
      for t : tag_t do tags[h][t] := T_FREE; endfor;
    endfor;
    rst_quar := FIX_RST_QUAR;
  end;
endruleset;

rule "node reset"
  nresets < NODE_RESETS
==>
begin
  nresets := nresets + 1;
  for h : host_t do
    if qent[h].valid & qent[h].st != Q_WAIT then
      orphan := qent[h];
      undefine orphan.live;
      ohost := h;
    endif;
    undefine qent[h];
    qent[h].valid := false;
    undefine rec[h];
    rec[h].valid := false;
    undefine brec[h];
    brec[h].valid := false;
    undefine ins[h];
    ins[h].valid := false;
  endfor;
  stalled := false;
end;

-- ----------------------------------------------------------------------------
-- Start and properties
-- ----------------------------------------------------------------------------

startstate
begin
  undefine up;
  up.n := 0;
  undefine down;
  down.n := 0;
  for h : host_t do
    undefine ctl[h];
    ctl[h].next := 0;
    ctl[h].active := false;
    ctl[h].has_tag := false;
    ctl[h].attempts := 0;
    ctl[h].sent := 0;
    ctl[h].want_send := false;
    ctl[h].seq := 0;
    ctl[h].bseq := 0;
    ctl[h].bcount := 0;
    ctl[h].synced := false;
    ctl[h].bsynced := false;
    for t : tag_t do tags[h][t] := T_FREE; endfor;
    undefine rec[h];
    rec[h].valid := false;
    undefine brec[h];
    brec[h].valid := false;
    undefine qent[h];
    qent[h].valid := false;
    undefine ins[h];
    ins[h].valid := false;
    for r : req_t do
      applied[h][r] := false;
      verdict[h][r] := V_NONE;
    endfor;
  endfor;
  rst_quar := false;
  undefine orphan;
  orphan.valid := false;
  undefine ohost;
  stalled := false;
  reg := 0;
  cresets := 0;
  nresets := 0;
  losses := 0;
end;

rule "every request has ended"
  forall h : host_t do ctl[h].next = reqs_of(h) & !ctl[h].active endforall
==>
begin
end;

invariant "a waiting tag belongs to its host's phase"
  forall h : host_t do forall t : tag_t do
    tags[h][t] = T_WAIT -> (ctl[h].active & ctl[h].has_tag & ctl[h].tag = t)
  endforall endforall;

invariant "a quarantined tag is never held by a phase"
  forall h : host_t do
    ctl[h].has_tag -> tags[h][ctl[h].tag] = T_WAIT
  endforall;

liveness "every request completes"
  forall h : host_t do ctl[h].next = reqs_of(h) & !ctl[h].active endforall;
