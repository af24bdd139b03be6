-- Retry protocol at message level, halving-doubling in place inside one chunk

const
  EARLY_ONLY_HOST_PAIRS: true;
  EARLY_SEND_BIT: true;
  NRANKS: 3;
  CAP: 5;
  RCAP: 2;

type
  rank_t: 0..NRANKS-1;
  gen_t: 0..1;
  set_t: 0..7;
  line_t: 0..1;
  step_t: enum { FOLD, HALF, GATHER, POST };
  kind_t: enum { DATA, RETRY, ABORT };
  phase_t: enum { IDLE, RUN, DONE, ABORTED };
  entry_t: enum { EMPTY, PAIRED, EARLY };
  sched_t: 0..2;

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

  retry_t: record
    gen: gen_t;
    step: step_t;
  end;

  rchan_t: record
    len: 0..RCAP;
    q: array [0..RCAP-1] of retry_t;
  end;

  pool_t: record
    valid: boolean;
    m: msg_t;
  end;

var
  fold_gen: sched_t;
  ch: array [rank_t] of array [rank_t] of chan_t;
  rc: array [rank_t] of array [rank_t] of rchan_t;
  coll: array [rank_t] of gen_t;
  phase: array [rank_t] of phase_t;
  val: array [rank_t] of set_t;
  posted: array [rank_t] of array [step_t] of boolean;
  rcvd: array [rank_t] of array [step_t] of boolean;
  owed: array [rank_t] of array [step_t] of boolean;
  entry: array [rank_t] of entry_t;
  entry_step: array [rank_t] of step_t;
  entry_val: array [rank_t] of set_t;
  early_bit: array [rank_t] of boolean;
  bit_written: array [rank_t] of boolean;
  written: array [rank_t] of array [line_t] of boolean;
  pool: array [rank_t] of pool_t;
  abort_rec: array [rank_t] of array [gen_t] of boolean;
  aborted_in: array [rank_t] of array [gen_t] of boolean;
  owe: array [rank_t] of array [rank_t] of boolean;
  owe_gen: array [rank_t] of gen_t;
  armed: boolean;
  aborted_any: boolean;

-- schedules

-- schedule 2 folds in neither collective, which leaves rank 1 out
function folds(g: gen_t): boolean;
begin
  return g = fold_gen;
end;

function two_ranks(): boolean;
begin
  return fold_gen = 2;
end;

function bit(r: rank_t): set_t;
begin
  if r = 0 then return 1; elsif r = 1 then return 2; else return 4; endif;
end;

function full(g: gen_t): set_t;
begin
  if folds(g) then return 7; else return 5; endif;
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
  if s = FOLD | s = POST then
    if r = 0 then return 1; else return 0; endif;
  else
    if r = 0 then return 2; else return 0; endif;
  endif;
end;

-- block kept at halving step 0
function kept(r: rank_t): line_t;
begin
  if r = 0 then return 0; else return 1; endif;
end;

-- step-0 send before the pair's post
function early(g: gen_t; r: rank_t): boolean;
begin
  if folds(g) then
    return !EARLY_ONLY_HOST_PAIRS & r = 2;
  else
    return r != 1;
  endif;
end;

function host_sourced(g: gen_t; r: rank_t; s: step_t): boolean;
begin
  if folds(g) then
    return (r = 1 & s = FOLD) | (r = 2 & s = HALF);
  else
    return s = HALF;
  endif;
end;

-- A retry refusing these sends travels on a connection of its own, because
-- their answer must not depend on connection order. Every other retry shares
-- the connection of the refusing rank's data, which the stamp rule needs.
function own_connection(g: gen_t; r: rank_t; s: step_t): boolean;
begin
  return (folds(g) & r = 1 & s = FOLD) | (s = HALF & early(g, r));
end;

function partner_of(g: gen_t; r: rank_t; t: rank_t): boolean;
begin
  if folds(g) then
    return (r = 0 & t != 0) | (r != 0 & t = 0);
  else
    return (r = 0 & t = 2) | (r = 2 & t = 0);
  endif;
end;

-- chunk slot

-- the first post of a chunk writes the slot's early bit
procedure first_post(r: rank_t);
begin
  assert !bit_written[r] "early bit written twice in one chunk";
  bit_written[r] := true;
  early_bit[r] := early(coll[r], r);
end;

procedure write_entry(r: rank_t; e: entry_t; s: step_t; v: set_t);
begin
  assert entry[r] != PAIRED "post overwrites a send its pair still holds";
  entry[r] := e;
  entry_step[r] := s;
  entry_val[r] := v;
end;

procedure clear_entry(r: rank_t);
begin
  entry[r] := EMPTY;
  undefine entry_step[r];
  undefine entry_val[r];
end;

-- channels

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

procedure send_retry(src: rank_t; dst: rank_t; g: gen_t; s: step_t);
begin
  if own_connection(g, dst, s) then
    assert rc[src][dst].len < RCAP "retry channel overflow";
    rc[src][dst].q[rc[src][dst].len].gen := g;
    rc[src][dst].q[rc[src][dst].len].step := s;
    rc[src][dst].len := rc[src][dst].len + 1;
  else
    send(src, dst, RETRY, g, s, 0);
  endif;
end;

procedure pop_retry(src: rank_t; dst: rank_t);
var i: 0..RCAP-1;
begin
  for i := 0 to RCAP-2 do
    if i + 1 < rc[src][dst].len then
      rc[src][dst].q[i] := rc[src][dst].q[i+1];
    endif;
  endfor;
  rc[src][dst].len := rc[src][dst].len - 1;
  undefine rc[src][dst].q[rc[src][dst].len];
end;

-- pairs

procedure clear_pair_state(r: rank_t);
var s: step_t;
begin
  for s: step_t do
    posted[r][s] := false;
    rcvd[r][s] := false;
    owed[r][s] := false;
  endfor;
  for l: line_t do
    written[r][l] := false;
  endfor;
  clear_entry(r);
  early_bit[r] := false;
  bit_written[r] := false;
end;

procedure free_pool(r: rank_t);
begin
  pool[r].valid := false;
  undefine pool[r].m;
end;

-- a destination write, which in place overwrites the source line
procedure write_line(r: rank_t; l: line_t; v: set_t);
begin
  assert v = full(coll[r]) "result misses a contribution";
  written[r][l] := true;
end;

-- receive for a posted pair
procedure deliver(r: rank_t; s: step_t; v: set_t);
begin
  switch s
  case FOLD, HALF:
    assert !overlap(val[r], v) "contribution combined twice";
    val[r] := val[r] + v;
  case GATHER:
    write_line(r, 1 - kept(r), v);
  case POST:
    write_line(r, 0, v);
    write_line(r, 1, v);
  endswitch;
  rcvd[r][s] := true;
end;

-- post, with replay from the pool
procedure post_recv(r: rank_t; s: step_t);
begin
  posted[r][s] := true;
  if pool[r].valid & pool[r].m.gen = coll[r] & pool[r].m.step = s then
    deliver(r, s, pool[r].m.val);
    free_pool(r);
  endif;
end;

-- send released with its pair
procedure post_send(r: rank_t; s: step_t);
begin
  write_entry(r, PAIRED, s, val[r]);
  send(r, partner(r, s), DATA, coll[r], s, val[r]);
end;

-- The early send is written to the send table like any send, but belongs to
-- no pair, so nothing holds it there and the next send of the chunk
-- overwrites it.
procedure early_send(r: rank_t);
begin
  write_entry(r, EARLY, HALF, val[r]);
  send(r, partner(r, HALF), DATA, coll[r], HALF, val[r]);
end;

procedure abort_rank(r: rank_t);
begin
  phase[r] := ABORTED;
  aborted_any := true;
  aborted_in[r][coll[r]] := true;
  clear_pair_state(r);
  undefine val[r];
  if pool[r].valid & pool[r].m.gen = coll[r] then
    free_pool(r);
  endif;
  owe_gen[r] := coll[r];
  for t: rank_t do
    if partner_of(coll[r], r, t) then
      owe[r][t] := true;
    endif;
  endfor;
end;

-- retry at the sending rank
procedure take_retry(q: rank_t; r: rank_t; g: gen_t; s: step_t);
begin
  if phase[r] = RUN & g = coll[r] then
    if EARLY_SEND_BIT & s = HALF & early_bit[r] then
      assert early(g, r) "early bit set on a chunk that sent no early send";
      cover "retry for an early send before its receive is posted" !posted[r][HALF];
      cover "retry for an early send after the partner's step-0 data"
        rcvd[r][HALF] & !posted[r][GATHER];
      cover "retry for an early send after the next send took the slot"
        rcvd[r][HALF] & posted[r][GATHER] & entry[r] = PAIRED & entry_step[r] = GATHER;
      cover "late retry for an early send on two ranks"
        two_ranks() & posted[r][GATHER] & entry[r] = PAIRED;
      assert !rcvd[r][GATHER] "retry for an early send after the partner's last data";
      assert !owed[r][s] "second retry before the resend";
      owed[r][s] := true;
    elsif entry[r] != EMPTY & entry_step[r] = s then
      -- send table, by step
      cover "retry for the fold survivor's step-0 send" r = 0 & s = HALF & folds(g);
      assert !owed[r][s] "second retry before the resend";
      owed[r][s] := true;
    -- The engine drops a retry that finds no entry. Only an early send can
    -- get here, and only with the bit rule switched off.
    elsif !(s = HALF & early(g, r)) then
      assert false "retry finds its source released";
    endif;
  else
    assert !((coll[r] > g | phase[r] = DONE) & !aborted_in[r][g] &
             (coll[q] < g | (coll[q] = g & (phase[q] = IDLE |
               (phase[q] = RUN & !rcvd[q][s])))))
      "retry for a completed context that needed an answer";
    assert aborted_any | g > coll[r] "retry for an ended collective";
  endif;
end;

ruleset a: boolean; f: sched_t do
  startstate
  begin
    fold_gen := f;
    for r: rank_t do
      for t: rank_t do
        ch[r][t].len := 0;
        for i: 0..CAP-1 do
          undefine ch[r][t].q[i];
        endfor;
        rc[r][t].len := 0;
        for i: 0..RCAP-1 do
          undefine rc[r][t].q[i];
        endfor;
        owe[r][t] := false;
      endfor;
      coll[r] := 0;
      phase[r] := IDLE;
      undefine val[r];
      clear_pair_state(r);
      free_pool(r);
      for g: gen_t do
        abort_rec[r][g] := false;
        aborted_in[r][g] := false;
      endfor;
      undefine owe_gen[r];
    endfor;
    if two_ranks() then
      coll[1] := 1;
      phase[1] := DONE;
    endif;
    armed := a;
    aborted_any := false;
  end;
endruleset;

-- admission and the first posts
ruleset r: rank_t do
  rule "admit"
    phase[r] = IDLE
  ==>
  begin
    phase[r] := RUN;
    val[r] := bit(r);
    -- slot cleared at admission
    clear_entry(r);
    early_bit[r] := false;
    bit_written[r] := false;
    if abort_rec[r][coll[r]] then
      abort_rec[r][coll[r]] := false;
      abort_rank(r);
    elsif !folds(coll[r]) & r = 1 then
      phase[r] := DONE;
      undefine val[r];
    elsif early(coll[r], r) then
      first_post(r);
      early_send(r);
    elsif r = 0 then
      first_post(0);
      post_recv(0, FOLD);
    elsif r = 1 then
      first_post(1);
      post_send(1, FOLD);
      post_recv(1, POST);
    else
      first_post(2);
      post_send(2, HALF);
      post_recv(2, HALF);
    endif;
  end;
endruleset;

-- load of the kept half done
ruleset r: rank_t do
  rule "post step-0 receive after the load"
    phase[r] = RUN & early(coll[r], r) & !posted[r][HALF]
  ==>
  begin
    post_recv(r, HALF);
  end;
endruleset;

-- survivor's step 0 from the fold buffer
rule "survivor step-0 post"
  phase[0] = RUN & folds(coll[0]) & rcvd[0][FOLD] & !posted[0][HALF]
==>
begin
  post_send(0, HALF);
  post_recv(0, HALF);
end;

-- pair done
ruleset r: rank_t do
  rule "release source"
    phase[r] = RUN & entry[r] = PAIRED & !owed[r][entry_step[r]] &
    (rcvd[r][entry_step[r]] | (r = 1 & entry_step[r] = FOLD & rcvd[1][POST]))
  ==>
  begin
    clear_entry(r);
  end;
endruleset;

-- own block written back, last allgather step posted
ruleset r: rank_t do
  rule "allgather post"
    phase[r] = RUN & r != 1 & rcvd[r][HALF] & entry[r] != PAIRED &
    !posted[r][GATHER]
  ==>
  begin
    write_line(r, kept(r), val[r]);
    post_send(r, GATHER);
    post_recv(r, GATHER);
  end;
endruleset;

-- post-fold send, released once it has left
rule "post-fold send"
  phase[0] = RUN & folds(coll[0]) & rcvd[0][GATHER] & entry[0] != PAIRED &
  !posted[0][POST]
==>
begin
  posted[0][POST] := true;
  send(0, 1, DATA, coll[0], POST, val[0]);
end;

ruleset r: rank_t do
  rule "complete"
    phase[r] = RUN &
    ((r = 0 & folds(coll[0]) & posted[0][POST]) |
     (r = 1 & rcvd[1][POST] & entry[1] != PAIRED) |
     (r != 1 & !(r = 0 & folds(coll[0])) & rcvd[r][GATHER] &
      entry[r] != PAIRED & !owed[r][HALF]))
  ==>
  begin
    assert written[r][0] & written[r][1] "destination not written";
    phase[r] := DONE;
    clear_pair_state(r);
    undefine val[r];
  end;
endruleset;

-- commit: no live context will claim a pool entry of the older generation
ruleset r: rank_t do
  rule "commit"
    coll[r] = 0 & (phase[r] = DONE | phase[r] = ABORTED)
  ==>
  begin
    coll[r] := 1;
    phase[r] := IDLE;
    abort_rec[r][0] := false;
    if pool[r].valid & pool[r].m.gen = 0 then
      free_pool(r);
    endif;
  end;
endruleset;

-- destroy or watchdog, once in armed runs
ruleset r: rank_t do
  rule "destroy"
    armed & !aborted_any & phase[r] = RUN
  ==>
  begin
    abort_rank(r);
  end;
endruleset;

-- owed abort packets
ruleset r: rank_t; t: rank_t do
  rule "abort packet sent"
    owe[r][t] & ch[r][t].len < CAP
  ==>
  begin
    owe[r][t] := false;
    send(r, t, ABORT, owe_gen[r], FOLD, 0);
    if forall u: rank_t do !owe[r][u] endforall then
      undefine owe_gen[r];
    endif;
  end;
endruleset;

-- resend, a refetch for host-sourced sends
ruleset r: rank_t; s: step_t do
  rule "resend"
    phase[r] = RUN & owed[r][s]
  ==>
  var v: set_t;
  begin
    -- An early send is read again from the source, which still holds the
    -- rank's own contribution. Every other resend repeats its table entry.
    if s = HALF & early(coll[r], r) then
      v := bit(r);
    else
      assert entry[r] = PAIRED & entry_step[r] = s "resend of a send no longer held";
      v := entry_val[r];
    endif;
    if host_sourced(coll[r], r, s) then
      cover "refetch after the own block's write-back" s = HALF & written[r][kept(r)];
      if s = FOLD then
        assert !written[r][0] & !written[r][1] "refetch reads an overwritten source line";
      else
        assert !written[r][1 - kept(r)] "refetch reads an overwritten source line";
      endif;
    endif;
    owed[r][s] := false;
    send(r, partner(r, s), DATA, coll[r], s, v);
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
    deliver(dst, m.step, m.val);
    pop(src, dst);
  end;

  rule "unexpected data pooled"
    c.len > 0 & m.kind = DATA & !pool[dst].valid &
    (m.gen > coll[dst] | (m.gen = coll[dst] & (phase[dst] = IDLE |
      (phase[dst] = RUN & !posted[dst][m.step]))))
  ==>
  begin
    pool[dst].valid := true;
    pool[dst].m := m;
    pop(src, dst);
  end;

  rule "unexpected data refused"
    c.len > 0 & m.kind = DATA &
    (m.gen > coll[dst] | (m.gen = coll[dst] & (phase[dst] = IDLE |
      (phase[dst] = RUN & !posted[dst][m.step]))))
  ==>
  begin
    cover "early send refused by a rank still on the older collective"
      m.gen > coll[dst] & m.step = HALF;
    send_retry(dst, src, m.gen, m.step);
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
    take_retry(src, dst, m.gen, m.step);
    pop(src, dst);
  end;

  rule "abort packet"
    c.len > 0 & m.kind = ABORT
  ==>
  begin
    if m.gen = coll[dst] & phase[dst] = RUN then
      abort_rank(dst);
    elsif m.gen > coll[dst] | (m.gen = coll[dst] & phase[dst] = IDLE) then
      abort_rec[dst][m.gen] := true;
    endif;
    pop(src, dst);
  end;

  endalias;

  rule "retry on its own connection"
    rc[src][dst].len > 0
  ==>
  begin
    take_retry(src, dst, rc[src][dst].q[0].gen, rc[src][dst].q[0].step);
    pop_retry(src, dst);
  end;
endruleset;

-- end of the run
rule "quiet"
  forall r: rank_t do coll[r] = 1 & (phase[r] = DONE | phase[r] = ABORTED) endforall &
  forall r: rank_t do forall t: rank_t do
    ch[r][t].len = 0 & rc[r][t].len = 0 & !owe[r][t]
  endforall endforall
==>
begin
  for r: rank_t do
    assert !pool[r].valid "pool entry left behind";
  endfor;
end;

cover "partner's step-0 chunk waits in the fold survivor's pool"
  pool[0].valid & folds(pool[0].m.gen) & pool[0].m.step = HALF;

invariant "no pool entry of an older generation"
  forall r: rank_t do pool[r].valid -> pool[r].m.gen >= coll[r] endforall;

invariant "early bit only on a chunk that sent early"
  forall r: rank_t do
    early_bit[r] -> (phase[r] = RUN & early(coll[r], r) & bit_written[r])
  endforall;

liveness "the run can end"
  forall r: rank_t do coll[r] = 1 & (phase[r] = DONE | phase[r] = ABORTED) endforall &
  forall r: rank_t do forall t: rank_t do
    ch[r][t].len = 0 & rc[r][t].len = 0 & !owe[r][t]
  endforall endforall;
