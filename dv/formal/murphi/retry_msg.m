-- Retry protocol at message level: three ranks (fold, one doubling step,
-- post-fold), two collectives on generations 0 and 1, commit in between,
-- pool or retry for every unexpected packet, and one destroy or watchdog
-- abort of either collective in the runs that arm it. Abort packets leave
-- from a queue of notices at any time after the abort, also after the rank
-- has gone on to its next collective. Channels are in order per connection.

const
  NRANKS: 3;
  CAP: 5;

type
  rank_t: 0..NRANKS-1;
  gen_t: 0..1;
  set_t: 0..7;
  step_t: enum { FOLD, DBL, POST };
  kind_t: enum { DATA, RETRY, ABORT };
  phase_t: enum { IDLE, RUN, DONE, ABORTED };

  msg_t: record
    kind: kind_t;
    gen: gen_t;
    step: step_t;
    val: set_t;
  end;

  chan_t: record
    len: 0..CAP;
    q: array [0..CAP-1] of msg_t;
  end;

  pool_t: record
    valid: boolean;
    src: rank_t;
    m: msg_t;
  end;

var
  ch: array [rank_t] of array [rank_t] of chan_t;
  coll: array [rank_t] of gen_t;
  phase: array [rank_t] of phase_t;
  val: array [rank_t] of set_t;
  posted: array [rank_t] of array [step_t] of boolean;
  rcvd: array [rank_t] of array [step_t] of boolean;
  held: array [rank_t] of array [step_t] of boolean;
  sent: array [rank_t] of array [step_t] of set_t;
  owed: array [rank_t] of array [step_t] of boolean;
  pool: array [rank_t] of pool_t;
  early: array [rank_t] of array [gen_t] of boolean;
  owe: array [rank_t] of array [rank_t] of boolean;
  owe_gen: array [rank_t] of gen_t;
  armed: boolean;
  aborted_any: boolean;

-- bit of a rank in a contribution set
function bit(r: rank_t): set_t;
begin
  if r = 0 then return 1; elsif r = 1 then return 2; else return 4; endif;
end;

function overlap(a: set_t; b: set_t): boolean;
var x: set_t; y: set_t; i: 0..2;
begin
  x := a; y := b;
  for i := 0 to 2 do
    if (x % 2 = 1) & (y % 2 = 1) then return true; endif;
    x := x / 2; y := y / 2;
  endfor;
  return false;
end;

function partner(r: rank_t; s: step_t): rank_t;
begin
  if s = DBL then
    if r = 0 then return 2; else return 0; endif;
  else
    if r = 0 then return 1; else return 0; endif;
  endif;
end;

procedure send(src: rank_t; dst: rank_t; k: kind_t; g: gen_t; s: step_t; v: set_t);
begin
  assert ch[src][dst].len < CAP "channel overflow";
  ch[src][dst].q[ch[src][dst].len].kind := k;
  ch[src][dst].q[ch[src][dst].len].gen := g;
  ch[src][dst].q[ch[src][dst].len].step := s;
  ch[src][dst].q[ch[src][dst].len].val := v;
  ch[src][dst].len := ch[src][dst].len + 1;
end;

procedure pop(src: rank_t; dst: rank_t);
var i: 0..CAP-1;
begin
  for i := 0 to CAP-2 do
    if i + 1 < ch[src][dst].len then
      ch[src][dst].q[i] := ch[src][dst].q[i+1];
    endif;
  endfor;
  ch[src][dst].len := ch[src][dst].len - 1;
  undefine ch[src][dst].q[ch[src][dst].len];
end;

procedure clear_pair_state(r: rank_t);
var s: step_t;
begin
  for s: step_t do
    posted[r][s] := false;
    rcvd[r][s] := false;
    held[r][s] := false;
    owed[r][s] := false;
    undefine sent[r][s];
  endfor;
end;

-- receive of a data packet for a posted pair: combine, never twice
procedure combine(r: rank_t; s: step_t; v: set_t);
begin
  if s = POST then
    val[r] := v;
  else
    assert !overlap(val[r], v) "contribution combined twice";
    val[r] := val[r] + v;
  endif;
  rcvd[r][s] := true;
end;

-- post of a receive: a matching pool entry is replayed at once
procedure post_recv(r: rank_t; s: step_t);
begin
  posted[r][s] := true;
  if pool[r].valid & pool[r].m.gen = coll[r] & pool[r].m.step = s then
    combine(r, s, pool[r].m.val);
    pool[r].valid := false;
    undefine pool[r].src;
    undefine pool[r].m;
  endif;
end;

procedure post_send(r: rank_t; s: step_t; host_source: boolean);
begin
  sent[r][s] := val[r];
  held[r][s] := true;
  send(r, partner(r, s), DATA, coll[r], s, val[r]);
end;

procedure abort_rank(r: rank_t);
begin
  phase[r] := ABORTED;
  aborted_any := true;
  clear_pair_state(r);
  undefine val[r];
  if pool[r].valid & pool[r].m.gen = coll[r] then
    pool[r].valid := false;
    undefine pool[r].src;
    undefine pool[r].m;
  endif;
  owe_gen[r] := coll[r];
  if r = 0 then
    owe[0][1] := true;
    owe[0][2] := true;
  else
    owe[r][0] := true;
  endif;
end;

ruleset a: boolean do
  startstate
  begin
    for r: rank_t do
      for t: rank_t do
        ch[r][t].len := 0;
        for i: 0..CAP-1 do
          undefine ch[r][t].q[i];
        endfor;
      endfor;
      coll[r] := 0;
      phase[r] := IDLE;
      undefine val[r];
      clear_pair_state(r);
      pool[r].valid := false;
      undefine pool[r].src;
      undefine pool[r].m;
      for g: gen_t do
        early[r][g] := false;
      endfor;
      for t: rank_t do
        owe[r][t] := false;
      endfor;
      owe_gen[r] := 0;
    endfor;
    armed := a;
    aborted_any := false;
  end;
endruleset;

-- admission and the first post of each rank's schedule
ruleset r: rank_t do
  rule "admit"
    phase[r] = IDLE
  ==>
  begin
    phase[r] := RUN;
    val[r] := bit(r);
    if early[r][coll[r]] then
      early[r][coll[r]] := false;
      abort_rank(r);
    elsif r = 0 then
      post_recv(0, FOLD);
    elsif r = 1 then
      post_send(1, FOLD, true);
      post_recv(1, POST);
    else
      post_send(2, DBL, false);
      post_recv(2, DBL);
    endif;
  end;
endruleset;

-- rank 0 moves on when the fold has been combined
rule "rank 0 doubling post"
  phase[0] = RUN & rcvd[0][FOLD] & !posted[0][DBL]
==>
begin
  post_send(0, DBL, false);
  post_recv(0, DBL);
end;

-- a pair is done when its receive is in and no resend is owed
ruleset r: rank_t; s: step_t do
  rule "release source"
    phase[r] = RUN & held[r][s] & !owed[r][s] &
    (rcvd[r][s] | (r = 0 & s = POST) | (r = 1 & s = FOLD & rcvd[1][POST]))
  ==>
  begin
    held[r][s] := false;
  end;
endruleset;

rule "rank 0 post-fold send"
  phase[0] = RUN & rcvd[0][DBL] & !held[0][DBL] & !posted[0][POST]
==>
begin
  posted[0][POST] := true;
  post_send(0, POST, false);
end;

ruleset r: rank_t do
  rule "complete"
    phase[r] = RUN &
    ((r = 0 & posted[0][POST] & !held[0][POST]) |
     (r = 1 & rcvd[1][POST] & !held[1][FOLD]) |
     (r = 2 & rcvd[2][DBL] & !held[2][DBL]))
  ==>
  begin
    assert val[r] = 7 "result misses a contribution";
    phase[r] := DONE;
    clear_pair_state(r);
    undefine val[r];
  end;
endruleset;

-- commit between the two collectives: early records of other generations
-- and pool entries of older ones go. The rank's own collective of the older
-- generation has ended, so no live context will claim such an entry.
ruleset r: rank_t do
  rule "commit"
    coll[r] = 0 & (phase[r] = DONE | phase[r] = ABORTED)
  ==>
  begin
    coll[r] := 1;
    phase[r] := IDLE;
    early[r][0] := false;
    if pool[r].valid & pool[r].m.gen = 0 then
      pool[r].valid := false;
      undefine pool[r].src;
      undefine pool[r].m;
    endif;
  end;
endruleset;

-- destroy or watchdog on either collective, once, in armed runs
ruleset r: rank_t do
  rule "destroy"
    armed & !aborted_any & phase[r] = RUN
  ==>
  begin
    abort_rank(r);
  end;
endruleset;

-- an abort packet owed to a partner leaves when the link takes it
ruleset r: rank_t; t: rank_t do
  rule "abort packet sent"
    owe[r][t] & ch[r][t].len < CAP
  ==>
  begin
    owe[r][t] := false;
    send(r, t, ABORT, owe_gen[r], FOLD, 0);
  end;
endruleset;

-- resend owed after a retry
ruleset r: rank_t; s: step_t do
  rule "resend"
    phase[r] = RUN & owed[r][s]
  ==>
  begin
    owed[r][s] := false;
    send(r, partner(r, s), DATA, coll[r], s, sent[r][s]);
  end;
endruleset;

-- arrivals
ruleset src: rank_t; dst: rank_t do
  alias c: ch[src][dst]; m: ch[src][dst].q[0] do

  rule "data to a posted pair"
    c.len > 0 & m.kind = DATA & m.gen = coll[dst] & phase[dst] = RUN &
    posted[dst][m.step] & !rcvd[dst][m.step]
  ==>
  begin
    combine(dst, m.step, m.val);
    pop(src, dst);
  end;

  rule "unexpected data pooled"
    c.len > 0 & m.kind = DATA & !pool[dst].valid &
    (m.gen > coll[dst] | (m.gen = coll[dst] & (phase[dst] = IDLE |
      (phase[dst] = RUN & !posted[dst][m.step]))))
  ==>
  begin
    pool[dst].valid := true;
    pool[dst].src := src;
    pool[dst].m := m;
    pop(src, dst);
  end;

  rule "unexpected data refused"
    c.len > 0 & m.kind = DATA &
    (m.gen > coll[dst] | (m.gen = coll[dst] & (phase[dst] = IDLE |
      (phase[dst] = RUN & !posted[dst][m.step]))))
  ==>
  begin
    send(dst, src, RETRY, m.gen, m.step, 0);
    pop(src, dst);
  end;

  rule "data of a finished or older collective"
    c.len > 0 & m.kind = DATA &
    (m.gen < coll[dst] | (m.gen = coll[dst] & (phase[dst] = DONE | phase[dst] = ABORTED)))
  ==>
  begin
    assert aborted_any "data after its collective ended";
    if m.gen = coll[dst] then
      send(dst, src, ABORT, m.gen, m.step, 0);
    endif;
    pop(src, dst);
  end;

  rule "duplicate data"
    c.len > 0 & m.kind = DATA & m.gen = coll[dst] & phase[dst] = RUN & rcvd[dst][m.step]
  ==>
  begin
    assert false "duplicate data";
  end;

  rule "retry"
    c.len > 0 & m.kind = RETRY
  ==>
  begin
    if phase[dst] = RUN & m.gen = coll[dst] then
      assert held[dst][m.step] "retry finds its source released";
      owed[dst][m.step] := true;
    else
      assert aborted_any | m.gen > coll[dst] "retry for an ended collective";
    endif;
    pop(src, dst);
  end;

  rule "abort packet"
    c.len > 0 & m.kind = ABORT
  ==>
  begin
    if m.gen = coll[dst] & phase[dst] = RUN then
      abort_rank(dst);
    elsif m.gen > coll[dst] | (m.gen = coll[dst] & phase[dst] = IDLE) then
      early[dst][m.gen] := true;
    endif;
    pop(src, dst);
  end;

  endalias;
endruleset;

-- every rank has ended the second collective, no abort packet is owed and
-- the links are empty
rule "quiet"
  forall r: rank_t do coll[r] = 1 & (phase[r] = DONE | phase[r] = ABORTED) endforall &
  forall r: rank_t do forall t: rank_t do ch[r][t].len = 0 & !owe[r][t] endforall endforall
==>
begin
  for r: rank_t do
    assert !pool[r].valid "pool entry left behind";
  endfor;
end;

invariant "no pool entry of an older generation"
  forall r: rank_t do pool[r].valid -> pool[r].m.gen >= coll[r] endforall;

-- from every state the run can still end with every link empty
liveness "the run can end"
  forall r: rank_t do coll[r] = 1 & (phase[r] = DONE | phase[r] = ABORTED) endforall &
  forall r: rank_t do forall t: rank_t do ch[r][t].len = 0 & !owe[r][t] endforall endforall;
