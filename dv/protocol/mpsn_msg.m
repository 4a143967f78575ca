-- ============================================================================
-- mpsn_msg.m
-- Message model of the exactly-once replay protocol
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and switches
-- ----------------------------------------------------------------------------

const
  HOSTS         : 2;
  NODES         : 1;      -- nodes on the ring, in ring order
  GROUPS        : 2;      -- broadcast groups, one for each set of nodes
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
  node_t  : 0..NODES-1;
  link_t  : 0..NODES;       -- link n enters node n, link NODES returns to the controller
  grp_t   : 0..GROUPS-1;    -- node n is a member of group g when bit n of g is set
  tag_t   : 0..TAGS-1;
  seq_t   : 0..SEQ_MOD-1;
  req_t   : 0..MAX_REQS-1;
  val_t   : 0..NVALS-1;     -- 0 reset value, h*MAX_REQS+r+1 written by request r of host h

  op_t    : enum { OP_WRITE, OP_READ, OP_CAS, OP_SYNC, OP_BCAST };
  kind_t  : enum { K_REQ, K_FINAL, K_BCAST, K_ACK };
  code_t  : enum { C_OK, C_MISMATCH, C_BUSY, C_STALLED, C_BTIMEOUT, C_NORECORD };

  pkt_t : record
    kind   : kind_t;
    node   : node_t;         -- target of a request, source of an answer
    host   : host_t;
    tag    : tag_t;
    op     : op_t;
    retry  : boolean;
    seq    : seq_t;
    grp    : grp_t;          -- group of a broadcast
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

  hreq_t    : enum { R_WRITE, R_RMW, R_BCAST };
  phase_t   : enum { P_SYNC, P_WRITE, P_READ, P_CAS, P_BCAST };
  tstate_t  : enum { T_FREE, T_WAIT, T_QUAR };
  verdict_t : enum { V_NONE, V_OPEN, V_DONE, V_NOT, V_UNKNOWN };

  ctl_t : record
    next      : 0..MAX_REQS;
    active    : boolean;
    kind      : hreq_t;
    grp       : grp_t;
    phase     : phase_t;
    target    : node_t;     -- node of a unicast or sync phase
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
    bsynced   : array [node_t] of boolean;
    acked     : array [node_t] of boolean;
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
  ring     : array [link_t] of chan_t;
  ctl      : array [host_t] of ctl_t;
  tags     : array [host_t] of array [tag_t] of tstate_t;
  rst_quar : boolean;                    -- no allocation after a controller reset
  rec      : array [node_t] of array [host_t] of rec_t;
  brec     : array [node_t] of array [host_t] of brec_t;
  qent     : array [node_t] of array [host_t] of qent_t;
  ins      : array [node_t] of array [host_t] of ins_t;
  stalled  : array [node_t] of boolean;
  orphan   : array [node_t] of qent_t;   -- access held across a node reset
  ohost    : array [node_t] of host_t;
  reg      : array [node_t] of val_t;
  applied  : array [node_t] of array [host_t] of array [req_t] of boolean;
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

function member(g : grp_t; n : node_t) : boolean;
var rest : 0..GROUPS-1;
begin
  rest := g;
  for i : node_t do
    if i = n then return rest % 2 = 1; endif;
    rest := rest / 2;
  endfor;
  return false;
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
  for l : link_t do
    for i : 0..CHAN-1 do
      if i < ring[l].n then
        if ring[l].p[i].host = h & ring[l].p[i].tag = t then return true; endif;
      endif;
    endfor;
  endfor;
  return false;
end;

-- an answer of the tag may still reach the controller within QUARANTINE_TIME
function may_answer(h : host_t; t : tag_t) : boolean;
begin
  if on_ring(h, t) then return true; endif;
  for n : node_t do
    if (ins[n][h].valid & ins[n][h].p.tag = t)
       | (qent[n][h].valid & qent[n][h].tag = t & qent[n][h].st != Q_RAISED) then
      return true;
    endif;
  endfor;
  return false;
end;

-- the request must be applied at node n before it may be reported done
function must_apply(h : host_t; n : node_t) : boolean;
begin
  switch ctl[h].kind
    case R_WRITE: return n = 0;
    case R_RMW:   return n = 0;
  else return member(ctl[h].grp, n);
  endswitch;
end;

function all_bsynced(h : host_t) : boolean;
begin
  for n : node_t do
    if !ctl[h].bsynced[n] then return false; endif;
  endfor;
  return true;
end;

function all_acked(h : host_t) : boolean;
begin
  for n : node_t do
    if member(ctl[h].grp, n) & !ctl[h].acked[n] then return false; endif;
  endfor;
  return true;
end;

-- the ghost live flag goes down on every packet of an ended phase
procedure retire(h : host_t);
begin
  for l : link_t do
    for i : 0..CHAN-1 do
      if i < ring[l].n then
        if ring[l].p[i].host = h then ring[l].p[i].live := false; endif;
      endif;
    endfor;
  endfor;
  for n : node_t do
    if ins[n][h].valid then ins[n][h].p.live := false; endif;
    if qent[n][h].valid then qent[n][h].live := false; endif;
  endfor;
end;

-- ghost checks on the registers

procedure apply_write(n : node_t; h : host_t; r : req_t);
begin
  if applied[n][h][r] then error "write applied twice"; endif;
  if verdict[h][r] = V_NOT then error "write applied after completion said not applied"; endif;
  if verdict[h][r] = V_NONE then error "write of a request never issued"; endif;
  applied[n][h][r] := true;
  reg[n] := value_of(h, r);
end;

procedure complete(h : host_t; v : verdict_t);
var r : req_t;
begin
  r := ctl[h].next - 1;
  if verdict[h][r] != V_OPEN then error "request completed twice"; endif;
  for n : node_t do
    if v = V_DONE & must_apply(h, n) & !applied[n][h][r] then
      error "write reported done but not applied";
    endif;
    if v = V_NOT & applied[n][h][r] then error "write reported not applied but applied"; endif;
  endfor;
  verdict[h][r] := v;
  ctl[h].active := false;
  undefine ctl[h].kind;
  undefine ctl[h].grp;
  undefine ctl[h].phase;
  undefine ctl[h].target;
  undefine ctl[h].cur_seq;
  undefine ctl[h].expect;
end;

-- ----------------------------------------------------------------------------
-- Controller
-- ----------------------------------------------------------------------------

-- A broadcast first synchronizes every node in ring order, a unicast request
-- its own node (node 0).
procedure first_phase(h : host_t);
begin
  if ctl[h].kind = R_BCAST then
    if all_bsynced(h) then
      ctl[h].phase := P_BCAST;
      undefine ctl[h].target;
    else
      ctl[h].phase := P_SYNC;
      ctl[h].target := NODES - 1;
      for n : node_t do
        if !ctl[h].bsynced[NODES - 1 - n] then ctl[h].target := NODES - 1 - n; endif;
      endfor;
    endif;
  else
    ctl[h].target := 0;
    if !ctl[h].synced then ctl[h].phase := P_SYNC;
    elsif ctl[h].kind = R_WRITE then ctl[h].phase := P_WRITE;
    else ctl[h].phase := P_READ;
    endif;
  endif;
end;

procedure unsync_bcast(h : host_t);
begin
  for n : node_t do ctl[h].bsynced[n] := false; endfor;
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
  for n : node_t do ctl[h].acked[n] := false; endfor;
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
  if ctl[h].phase != P_BCAST then p.node := ctl[h].target; endif;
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
      p.grp := ctl[h].grp;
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

ruleset h : host_t; k : hreq_t; g : grp_t do
  rule "host issues a request"
    !ctl[h].active & ctl[h].next < reqs_of(h)
    & ((h = 0 & BCAST_ON & k = R_BCAST)
       | ((h != 0 | H0_UNICAST) & (k = R_WRITE | k = R_RMW) & g = 0))
  ==>
  begin
    ctl[h].active := true;
    ctl[h].kind := k;
    if k = R_BCAST then ctl[h].grp := g; endif;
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
          first_phase(h);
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
    ctl[h].active & ctl[h].has_tag & ctl[h].want_send & ring[0].n < CHAN
  ==>
  begin
    push(ring[0], build(h));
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
      if ctl[h].grp != 0 then complete(h, V_UNKNOWN); else complete(h, V_DONE); endif;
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
  ring[NODES].n > 0
==>
var p : pkt_t; h : host_t;
begin
  p := ring[NODES].p[0];
  remove(ring[NODES], 0);
  h := p.host;
  switch p.kind
    case K_REQ:
      error "unserved request returned from a node in SYNC";
    case K_BCAST:
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase = P_BCAST
         & ctl[h].cur_seq = p.seq & ctl[h].grp = 0 then
        if !p.live then error "returned broadcast of an earlier phase matched"; endif;
        end_tag(h, ctl[h].sent > 1);
        complete(h, V_DONE);
      endif;
    case K_ACK:
      -- accepted once for each node
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase = P_BCAST
         & ctl[h].cur_seq = p.seq & member(ctl[h].grp, p.node) & !ctl[h].acked[p.node] then
        if !p.live then error "acknowledgement of an earlier phase matched"; endif;
        if p.code = C_OK | !FIX_ACK_CODE then
          ctl[h].acked[p.node] := true;
          if all_acked(h) then
            end_tag(h, ctl[h].sent > 1);
            complete(h, V_DONE);
          endif;
        else
          end_tag(h, ctl[h].sent > 1);
          unsync_bcast(h);
          complete(h, V_UNKNOWN);               -- PARTIAL
        endif;
      endif;
    case K_FINAL:
      if ctl[h].active & ctl[h].has_tag & ctl[h].tag = p.tag & ctl[h].phase != P_BCAST
         & ctl[h].target = p.node & ctl[h].cur_seq = p.seq & op_of(ctl[h].phase) = p.op then
        if tags[h][p.tag] != T_WAIT then error "response matched a tag that is not waiting"; endif;
        if !p.live then error "late response matched a later phase"; endif;
        end_tag(h, ctl[h].sent > 1);
        if ctl[h].phase = P_SYNC then
          if p.code != C_OK | !p.rvalid then error "sync op answered without a valid record"; endif;
          if p.node = 0 then
            ctl[h].seq := p.rseq;
            ctl[h].synced := true;
          endif;
          ctl[h].bsynced[p.node] := true;
          if all_bsynced(h) then ctl[h].bcount := 0; endif;
          first_phase(h);
        else
          final_answer(h, p.code, p.data);
        endif;
      endif;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Nodes
-- ----------------------------------------------------------------------------

procedure set_rec(n : node_t; h : host_t; s : seq_t; o : op_t);
begin
  rec[n][h].valid := true;
  rec[n][h].seq := s;
  if FIX_REC_OP then rec[n][h].op := o; else undefine rec[n][h].op; endif;
  rec[n][h].done := false;
  undefine rec[n][h].code;
  undefine rec[n][h].data;
end;

procedure refuse(n : node_t; h : host_t; s : seq_t; o : op_t; c : code_t);
begin
  set_rec(n, h, s, o);
  if FIX_REFUSAL then rec[n][h].done := true; rec[n][h].code := c; rec[n][h].data := 0; endif;
end;

function answer(p : pkt_t; k : kind_t; c : code_t) : pkt_t;
var q : pkt_t;
begin
  q := p;
  q.kind := k;
  undefine q.w0;
  undefine q.w1;
  undefine q.bprop;
  undefine q.grp;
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

procedure enqueue(n : node_t; h : host_t; p : pkt_t);
begin
  qent[n][h].valid := true;
  qent[n][h].st := Q_WAIT;
  qent[n][h].bcast := p.kind = K_BCAST;
  qent[n][h].op := p.op;
  qent[n][h].seq := p.seq;
  qent[n][h].tag := p.tag;
  if p.op = OP_READ then undefine qent[n][h].w0; else qent[n][h].w0 := p.w0; endif;
  if p.op = OP_CAS then qent[n][h].w1 := p.w1; else undefine qent[n][h].w1; endif;
  qent[n][h].rid := p.rid;
  qent[n][h].live := p.live;
end;

-- PENDING answers are not carried back, because the controller only counts them.
procedure node_request(n : node_t; p : pkt_t);
var h : host_t; q : pkt_t;
begin
  h := p.host;
  if p.op = OP_SYNC & FIX_SYNC_BUSY & qent[n][h].valid then
    -- rule 1, PENDING
  elsif p.op = OP_SYNC then
    if FIX_SYNC_BUSY then
      undefine ins[n][h];
      ins[n][h].valid := false;
    endif;
    if !rec[n][h].valid then set_rec(n, h, p.seq, OP_SYNC); endif;
    brec[n][h].valid := true;
    brec[n][h].seq := p.bprop;
    brec[n][h].applied := false;
    q := answer(p, K_FINAL, C_OK);
    q.rvalid := rec[n][h].valid;
    q.rseq := rec[n][h].seq;
    push(ring[n + 1], q);
  elsif qent[n][h].valid & !qent[n][h].bcast & qent[n][h].seq = p.seq then
    -- rule 2, PENDING
    if !rec[n][h].valid then
      set_rec(n, h, p.seq, p.op);
    else
      rec[n][h].seq := p.seq;
      if FIX_REC_OP then rec[n][h].op := p.op; endif;
    endif;
  elsif p.retry & !rec[n][h].valid then
    push(ring[n + 1], answer(p, K_FINAL, C_NORECORD));
  elsif p.retry & rec[n][h].seq = p.seq & (!FIX_REC_OP | rec[n][h].op = p.op)
        & rec[n][h].done then
    push(ring[n + 1], replay(p, rec[n][h].code, rec[n][h].data));
  elsif qent[n][h].valid then
    refuse(n, h, p.seq, p.op, C_BUSY);
    push(ring[n + 1], answer(p, K_FINAL, C_BUSY));
  elsif stalled[n] then
    refuse(n, h, p.seq, p.op, C_STALLED);
    push(ring[n + 1], answer(p, K_FINAL, C_STALLED));
  else
    set_rec(n, h, p.seq, p.op);
    enqueue(n, h, p);
  endif;
end;

-- A member answers a broadcast by its acknowledgement. The last node drops a
-- broadcast that has members, because the controller ignores its return.
procedure node_broadcast(n : node_t; p : pkt_t);
var h : host_t; in_group : boolean;
begin
  h := p.host;
  in_group := member(p.grp, n);
  if p.retry & !brec[n][h].valid then
    if in_group & !ins[n][h].valid then
      ins[n][h].valid := true;
      ins[n][h].p := answer(p, K_ACK, C_NORECORD);
      ins[n][h].p.node := n;
    endif;
  elsif brec[n][h].valid & brec[n][h].seq = p.seq & brec[n][h].applied then
    if in_group & !ins[n][h].valid then
      ins[n][h].valid := true;
      ins[n][h].p := answer(p, K_ACK, C_OK);
      ins[n][h].p.node := n;
    endif;
  else
    brec[n][h].valid := true;
    brec[n][h].seq := p.seq;
    brec[n][h].applied := false;
    if in_group & !qent[n][h].valid then enqueue(n, h, p); endif;
  endif;
  if n < NODES - 1 | p.grp = 0 then push(ring[n + 1], p); endif;
end;

ruleset n : node_t do
  rule "node takes a packet"
    ring[n].n > 0 & ring[n + 1].n < CHAN
  ==>
  var p : pkt_t;
  begin
    p := ring[n].p[0];
    remove(ring[n], 0);
    switch p.kind
      case K_REQ:
        if p.node = n then node_request(n, p); else push(ring[n + 1], p); endif;
      case K_BCAST:
        node_broadcast(n, p);
    else
      -- answers of earlier nodes pass unchanged
      if n = 0 then error "node received an unexpected packet kind"; endif;
      push(ring[n + 1], p);
    endswitch;
  end;
endruleset;

ruleset n : node_t; h : host_t do
  rule "node inserts a response"
    ins[n][h].valid & ring[n + 1].n < CHAN
  ==>
  begin
    push(ring[n + 1], ins[n][h].p);
    undefine ins[n][h];
    ins[n][h].valid := false;
  end;

  rule "insertion limit drops a response"
    ins[n][h].valid & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    undefine ins[n][h];
    ins[n][h].valid := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Instrument bridges
-- ----------------------------------------------------------------------------

function bridge_busy(n : node_t) : boolean;
begin
  if orphan[n].valid then return true; endif;
  for h : host_t do
    if qent[n][h].valid & qent[n][h].st != Q_WAIT then return true; endif;
  endfor;
  return false;
end;

-- result crosses back to the ring side
procedure finish(n : node_t; h : host_t; c : code_t; d : val_t);
var p : pkt_t;
begin
  stalled[n] := false;
  undefine p;
  p.node := n;
  p.host := h;
  p.tag := qent[n][h].tag;
  p.op := qent[n][h].op;
  p.retry := false;
  p.seq := qent[n][h].seq;
  p.rid := qent[n][h].rid;
  p.live := qent[n][h].live;
  p.code := c;
  if qent[n][h].bcast then
    p.kind := K_ACK;
    if brec[n][h].valid & brec[n][h].seq = qent[n][h].seq & c = C_OK then
      brec[n][h].applied := true;
    endif;
    if c = C_OK then undefine ins[n][h]; ins[n][h].valid := true; ins[n][h].p := p; endif;
  else
    p.kind := K_FINAL;
    p.data := d;
    if rec[n][h].valid & (rec[n][h].seq = qent[n][h].seq | !FIX_DONE_SEQ) then
      rec[n][h].done := true;
      rec[n][h].code := c;
      rec[n][h].data := d;
    endif;
    undefine ins[n][h];
    ins[n][h].valid := true;
    ins[n][h].p := p;
  endif;
  undefine qent[n][h];
  qent[n][h].valid := false;
end;

ruleset n : node_t; h : host_t do
  rule "bridge takes an access"
    qent[n][h].valid & qent[n][h].st = Q_WAIT & !bridge_busy(n) & !stalled[n]
  ==>
  begin
    qent[n][h].st := Q_HANDED;
  end;

  rule "instrument raises the access"
    qent[n][h].valid & qent[n][h].st = Q_HANDED & !stalled[n]
  ==>
  begin
    qent[n][h].st := Q_RAISED;
  end;

  rule "instrument acknowledges"
    qent[n][h].valid & qent[n][h].st = Q_RAISED
  ==>
  var old : val_t;
  begin
    old := reg[n];
    switch qent[n][h].op
      case OP_READ:
        finish(n, h, C_OK, old);
      case OP_CAS:
        if reg[n] = qent[n][h].w0 then
          apply_write(n, h, qent[n][h].rid);
          finish(n, h, C_OK, old);
        else
          finish(n, h, C_MISMATCH, old);
        endif;
    else
      apply_write(n, h, qent[n][h].rid);
      finish(n, h, C_OK, 0);
    endswitch;
  end;

  rule "bridge timeout raises the abort"
    qent[n][h].valid & qent[n][h].st != Q_WAIT & !stalled[n]
  ==>
  begin
    stalled[n] := true;
  end;

  rule "abort confirmed before the access was raised"
    qent[n][h].valid & qent[n][h].st = Q_HANDED & stalled[n]
  ==>
  begin
    finish(n, h, C_BTIMEOUT, 0);
  end;
endruleset;

ruleset n : node_t do
  rule "instrument acknowledges the held access"
    orphan[n].valid
  ==>
  begin
    if orphan[n].op = OP_CAS then
      if reg[n] = orphan[n].w0 then apply_write(n, ohost[n], orphan[n].rid); endif;
    elsif orphan[n].op != OP_READ then
      apply_write(n, ohost[n], orphan[n].rid);
    endif;
    undefine orphan[n];
    orphan[n].valid := false;
    undefine ohost[n];
  end;

  rule "held access is never raised"
    orphan[n].valid & orphan[n].st = Q_HANDED
  ==>
  begin
    undefine orphan[n];
    orphan[n].valid := false;
    undefine ohost[n];
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Ring faults and resets
-- ----------------------------------------------------------------------------

ruleset l : link_t; i : 0..CHAN-1 do
  rule "packet lost"
    i < ring[l].n & losses < LOSSES
  ==>
  begin
    losses := losses + 1;
    remove(ring[l], i);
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
      undefine ctl[h].grp;
      undefine ctl[h].phase;
      undefine ctl[h].target;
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
      for n : node_t do
        ctl[h].bsynced[n] := false;
        ctl[h].acked[n] := false;
      endfor;
      for t : tag_t do tags[h][t] := T_FREE; endfor;
    endfor;
    rst_quar := FIX_RST_QUAR;
  end;
endruleset;

ruleset n : node_t do
  rule "node reset"
    nresets < NODE_RESETS
  ==>
  begin
    nresets := nresets + 1;
    for h : host_t do
      if qent[n][h].valid & qent[n][h].st != Q_WAIT then
        orphan[n] := qent[n][h];
        undefine orphan[n].live;
        ohost[n] := h;
      endif;
      undefine qent[n][h];
      qent[n][h].valid := false;
      undefine rec[n][h];
      rec[n][h].valid := false;
      undefine brec[n][h];
      brec[n][h].valid := false;
      undefine ins[n][h];
      ins[n][h].valid := false;
    endfor;
    stalled[n] := false;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Start and properties
-- ----------------------------------------------------------------------------

startstate
begin
  for l : link_t do
    undefine ring[l];
    ring[l].n := 0;
  endfor;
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
    for n : node_t do
      ctl[h].bsynced[n] := false;
      ctl[h].acked[n] := false;
    endfor;
    for t : tag_t do tags[h][t] := T_FREE; endfor;
    for r : req_t do
      verdict[h][r] := V_NONE;
    endfor;
  endfor;
  for n : node_t do
    for h : host_t do
      undefine rec[n][h];
      rec[n][h].valid := false;
      undefine brec[n][h];
      brec[n][h].valid := false;
      undefine qent[n][h];
      qent[n][h].valid := false;
      undefine ins[n][h];
      ins[n][h].valid := false;
      for r : req_t do
        applied[n][h][r] := false;
      endfor;
    endfor;
    undefine orphan[n];
    orphan[n].valid := false;
    undefine ohost[n];
    stalled[n] := false;
    reg[n] := 0;
  endfor;
  rst_quar := false;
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
