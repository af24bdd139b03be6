-- Match pipeline at cycle level: one pair between rank A and this rank B.
-- B's pipeline has a read stage and a decide-and-write stage. A table write
-- bypasses to a read in the same cycle and is forwarded to the operation that
-- moves from the read stage into the decide stage, a post releases its send at the
-- decide stage stamped with the retries decided so far, and a decided retry
-- reaches the control queue two cycles later. The packet builder sends control
-- packets first and a data packet only once its stamp is covered. Rank A and
-- both links run asynchronously to B's clock.

const
  FORWARD: true;
  SEND_AT_COMMIT: true;
  STAMP_RULE: true;
  POST_AFTER_LOAD: true;
  CAP: 3;
  MAXR: 3;

type
  op_t: enum { NONE, ARRIVE, POST };
  pkt_t: enum { DATA, RETRY };
  count_t: 0..MAXR;

  stage_t: record
    op: op_t;
    seen_posted: boolean;
    seen_pool: boolean;
  end;

  link_t: record
    len: 0..CAP;
    q: array [0..CAP-1] of pkt_t;
  end;

var
  s1: stage_t;
  s2: stage_t;
  posted: boolean;
  pool_valid: boolean;
  pool_room: boolean;
  combined: 0..2;
  loaded: boolean;
  seq_posted: boolean;
  retries_decided: count_t;
  retries_sent: count_t;
  retry_pending: boolean;
  retry_format: boolean;
  ctl_queue: 0..MAXR;
  data_valid: boolean;
  data_stamp: count_t;
  b_sent: boolean;
  link_ab: link_t;
  link_ba: link_t;
  a_sent: boolean;
  a_held: boolean;
  a_owed: boolean;
  a_got: boolean;

procedure push(var l: link_t; p: pkt_t);
begin
  assert l.len < CAP "link overflow";
  l.q[l.len] := p;
  l.len := l.len + 1;
end;

procedure pop(var l: link_t);
var i: 0..CAP-1;
begin
  for i := 0 to CAP-2 do
    if i + 1 < l.len then
      l.q[i] := l.q[i+1];
    endif;
  endfor;
  l.len := l.len - 1;
  undefine l.q[l.len];
end;

procedure clear_stage(var s: stage_t);
begin
  s.op := NONE;
  undefine s.seen_posted;
  undefine s.seen_pool;
end;

ruleset room: boolean do
  startstate
  begin
    clear_stage(s1);
    clear_stage(s2);
    posted := false;
    pool_valid := false;
    pool_room := room;
    combined := 0;
    loaded := false;
    seq_posted := false;
    retries_decided := 0;
    retries_sent := 0;
    retry_pending := false;
    retry_format := false;
    ctl_queue := 0;
    data_valid := false;
    undefine data_stamp;
    b_sent := false;
    link_ab.len := 0;
    link_ba.len := 0;
    for i: 0..CAP-1 do
      undefine link_ab.q[i];
      undefine link_ba.q[i];
    endfor;
    a_sent := false;
    a_held := false;
    a_owed := false;
    a_got := false;
  end;
endruleset;

-- one clock cycle of rank B
ruleset enter: op_t do
  rule "B clock"
    -- bound on refusals before B posts, to keep the state space finite
    (enter != ARRIVE | (link_ab.len > 0 & (retries_decided < MAXR | seq_posted))) &
    (enter != POST | (!seq_posted & (loaded | !POST_AFTER_LOAD)))
  ==>
  var
    new_posted: boolean;
    new_pool: boolean;
  begin
    -- packet builder works on the queues as they stood at the clock edge
    if ctl_queue > 0 then
      push(link_ba, RETRY);
      ctl_queue := ctl_queue - 1;
      retries_sent := retries_sent + 1;
    elsif data_valid & (!STAMP_RULE | retries_sent >= data_stamp) then
      push(link_ba, DATA);
      data_valid := false;
      undefine data_stamp;
      b_sent := true;
    endif;

    -- a decided retry is formatted, then enters the control queue
    if retry_format then
      ctl_queue := ctl_queue + 1;
    endif;
    retry_format := retry_pending;
    retry_pending := false;

    -- decide stage
    new_posted := posted;
    new_pool := pool_valid;
    switch s2.op
    case ARRIVE:
      if s2.seen_posted then
        assert combined = 0 "pair combined twice";
        assert loaded "combine before the own operand landed";
        combined := combined + 1;
      elsif pool_room & !s2.seen_pool then
        new_pool := true;
      else
        assert retries_decided < MAXR "refusal after the post";
        retries_decided := retries_decided + 1;
        retry_pending := true;
      endif;
    case POST:
      new_posted := true;
      if s2.seen_pool then
        assert combined = 0 "pair combined twice";
        assert loaded "replay before the own operand landed";
        combined := combined + 1;
        new_pool := false;
      endif;
      if SEND_AT_COMMIT then
        data_valid := true;
        data_stamp := retries_decided;
      endif;
    else
    endswitch;
    posted := new_posted;
    pool_valid := new_pool;

    -- read stage moves on; its table read missed the write just made
    s2 := s1;
    if FORWARD & s2.op != NONE then
      s2.seen_posted := new_posted;
      s2.seen_pool := new_pool;
    endif;
    clear_stage(s1);
    if enter != NONE then
      s1.op := enter;
      if FORWARD then
        s1.seen_posted := new_posted;
        s1.seen_pool := new_pool;
      else
        s1.seen_posted := posted;
        s1.seen_pool := pool_valid;
      endif;
    endif;
    if enter = ARRIVE then
      pop(link_ab);
    endif;
    if enter = POST then
      seq_posted := true;
      if !SEND_AT_COMMIT then
        data_valid := true;
        data_stamp := retries_decided;
      endif;
    endif;
  end;
endruleset;

rule "B own operand lands"
  !loaded
==>
begin
  loaded := true;
end;

rule "A sends"
  !a_sent
==>
begin
  a_sent := true;
  a_held := true;
  push(link_ab, DATA);
end;

rule "A receives"
  link_ba.len > 0
==>
begin
  if link_ba.q[0] = RETRY then
    assert a_held "retry reaches A after it freed its source";
    a_owed := true;
  else
    assert !a_got "B's data twice";
    a_got := true;
  endif;
  pop(link_ba);
end;

rule "A resends"
  a_owed
==>
begin
  a_owed := false;
  push(link_ab, DATA);
end;

rule "A frees its source"
  a_held & a_got & !a_owed
==>
begin
  a_held := false;
end;

invariant "at most one combine"
  combined <= 1;

-- the pair can always still finish, so no chunk is lost
liveness "the pair can finish"
  combined = 1 & b_sent & a_got & !a_held & !pool_valid &
  link_ab.len = 0 & link_ba.len = 0 & s1.op = NONE & s2.op = NONE;
