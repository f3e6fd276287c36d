-- =============================================================================
-- wb_state_msg.m : channel ownership messages, two channels
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- The lag is kept relative to the band's head and the commit target and the
-- measurement index relative to the channel's position, so the model stays
-- finite while the head runs on. A lag of LAG_MAX blocks is the overrun point
-- (ring capacity less the margin), so a visit here is one block long.
const
  CHANNELS   : 2;
  LAG_MAX    : 2;
  AHEAD_MAX  : 2;
  VISIT_MAX  : 1;
  DUMP_MAX   : 2;
  TARGET_MAX : 1;
  MEAS_MAX   : 1;
  WB_DEPTH   : 2;

type
  ch_t    : scalarset(CHANNELS);
  own_t   : enum { INACTIVE, IDLE, INFLIGHT, APPLY };
  row_t   : enum { DYN, RATE, LOOP };
  loop_t  : enum { LOOP_NONE, LOOP_QUEUED, LOOP_BUSY };
  meas_t  : enum { MEAS_OFF, MEAS_ARMED, MEAS_DONE };

  -- version of a copy, counted back from the row's last write (0 is current)
  age_t   : 0..2;
  lag_t   : -AHEAD_MAX..LAG_MAX;
  to_tgt_t : 0..TARGET_MAX + LAG_MAX;
  to_meas_t : 0..MEAS_MAX + LAG_MAX;
  wb_idx  : 0..WB_DEPTH - 1;
  wb_cnt  : 0..WB_DEPTH;
  q_cnt   : 0..CHANNELS;

  -- scheduler flops and bank rows of one channel
  chan_t : record
    own        : own_t;
    stopping   : boolean;
    lag        : lag_t;
    dump_in    : 1..DUMP_MAX;
    hw_loop    : boolean;
    commit     : boolean;
    grp_rate   : boolean;
    grp_loop   : boolean;
    to_target  : to_tgt_t;
    applied    : boolean;
    meas       : meas_t;
    to_meas    : to_meas_t;
    loop       : loop_t;
    bank       : array [row_t] of age_t;
  end;

  -- engine side of a visit
  visit_t : record
    valid        : boolean;
    blocks       : 0..VISIT_MAX;
    dump         : boolean;
    due          : boolean;
    shadow       : boolean;
    shadow_stale : boolean;
  end;

  wb_entry_t : record
    ch   : ch_t;
    has  : array [row_t] of boolean;
    age  : array [row_t] of age_t;
    dump : boolean;
  end;

var
  chan       : array [ch_t] of chan_t;
  visit      : array [ch_t] of visit_t;
  wb         : array [wb_idx] of wb_entry_t;
  wb_count   : wb_cnt;
  queue      : array [0..CHANNELS - 1] of ch_t;
  queue_len  : q_cnt;
  loop_busy  : boolean;
  loop_ch    : ch_t;
  meas_armed : boolean;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
#include "wb_state_rows.m"

procedure clear_commit(c: ch_t);
begin
  chan[c].commit := false;
  undefine chan[c].grp_rate;
  undefine chan[c].grp_loop;
  undefine chan[c].to_target;
  undefine chan[c].applied;
end;

procedure meas_check();
begin
  if meas_armed & forall c: ch_t do chan[c].meas != MEAS_ARMED endforall then
    meas_armed := false;
    for c: ch_t do chan[c].meas := MEAS_OFF; endfor;
  endif;
end;

procedure try_finish(c: ch_t);
begin
  if chan[c].stopping & chan[c].own = IDLE & !buffered(c)
     & chan[c].loop = LOOP_NONE then
    chan[c].own := INACTIVE;
    chan[c].stopping := false;
    undefine chan[c].lag;
    undefine chan[c].dump_in;
    undefine chan[c].hw_loop;
  endif;
end;

-- disable and overrun halt take the same steps
procedure stop(c: ch_t);
begin
  chan[c].stopping := true;

  -- unstarted loop request
  if chan[c].loop = LOOP_QUEUED then
    dequeue(c);
    chan[c].loop := LOOP_NONE;
    chan[c].own := IDLE;
  endif;

  clear_commit(c);

  -- missed measurement record
  if chan[c].meas = MEAS_ARMED then
    chan[c].meas := MEAS_DONE;
    undefine chan[c].to_meas;
    meas_check();
  endif;

  try_finish(c);
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "all channels inactive"
begin
  for c: ch_t do
    undefine chan[c];
    chan[c].own := INACTIVE;
    chan[c].stopping := false;
    chan[c].commit := false;
    chan[c].meas := MEAS_OFF;
    chan[c].loop := LOOP_NONE;
    for r: row_t do chan[c].bank[r] := 0; endfor;
    undefine visit[c];
    visit[c].valid := false;
  endfor;
  undefine wb;
  wb_count := 0;
  undefine queue;
  queue_len := 0;
  loop_busy := false;
  undefine loop_ch;
  meas_armed := false;
end;

-- -----------------------------------------------------------------------------
-- Host commands
-- -----------------------------------------------------------------------------
ruleset c: ch_t do

  ruleset start: -AHEAD_MAX..LAG_MAX - 1; dump_in: 1..DUMP_MAX; hw: boolean do
    rule "host enable"
      chan[c].own = INACTIVE
    ==>
    begin
      assert !chan[c].stopping & !buffered(c) & chan[c].loop = LOOP_NONE
        & !visit[c].valid "enable of a channel that still has work";
      chan[c].own := IDLE;
      chan[c].lag := start;
      chan[c].dump_in := dump_in;
      chan[c].hw_loop := hw;
    end;
  end;

  -- config, rate, dynamic, loop and secondary rows; refused unless INACTIVE
  ruleset r: row_t do
    rule "host row write"
      chan[c].own = INACTIVE
    ==>
    begin
      assert !buffered(c) & chan[c].loop = LOOP_NONE & !visit[c].valid
        "host write to a row that another unit still holds";
      chan[c].bank[r] := 0;
    end;
  end;

  rule "host disable"
    chan[c].own != INACTIVE & !chan[c].stopping
  ==>
  begin
    stop(c);
  end;

  -- refused while a commit is pending
  rule "host shadow write"
    !chan[c].commit
  ==>
  begin
    if visit[c].valid & visit[c].shadow then
      visit[c].shadow_stale := true;
    endif;
  end;

  -- One group per commit: the rate group, or the loop group with a change of
  -- loop mode. Commits are not explored while a measurement is armed.
  ruleset rate: boolean; target: 1..TARGET_MAX do
    rule "host commit"
      chan[c].own != INACTIVE & !chan[c].stopping & !chan[c].commit
      & !meas_armed
    ==>
    begin
      chan[c].commit := true;
      chan[c].grp_rate := rate;
      chan[c].grp_loop := !rate;
      -- a target before a future start block is reached at the first block
      if target + chan[c].lag < 0 then
        chan[c].to_target := 0;
      else
        chan[c].to_target := target + chan[c].lag;
      endif;
      chan[c].applied := false;
    end;
  end;

end;

-- A channel whose start block lies after the index can never latch at it, so
-- arming writes its record as missed at once.
ruleset m: 1..MEAS_MAX do
  rule "host arm measurement"
    !meas_armed & forall c: ch_t do !chan[c].commit endforall
  ==>
  begin
    meas_armed := true;
    for c: ch_t do
      if chan[c].own != INACTIVE & !chan[c].stopping then
        if m + chan[c].lag < 0 then
          chan[c].meas := MEAS_DONE;
        else
          assert m + chan[c].lag >= 0 "armed channel already past the index";
          chan[c].meas := MEAS_ARMED;
          chan[c].to_meas := m + chan[c].lag;
        endif;
      endif;
    endfor;
    meas_check();
  end;
end;

-- -----------------------------------------------------------------------------
-- Ring head
-- -----------------------------------------------------------------------------
rule "head advance"
  true
==>
begin
  for c: ch_t do
    if chan[c].own != INACTIVE then
      if chan[c].lag < LAG_MAX then
        chan[c].lag := chan[c].lag + 1;
      endif;
      if chan[c].lag = LAG_MAX & !chan[c].stopping then
        stop(c);
      endif;
    endif;
  endfor;
end;

-- -----------------------------------------------------------------------------
-- Engine
-- -----------------------------------------------------------------------------
ruleset c: ch_t do

  rule "select and state read"
    chan[c].own = IDLE & !chan[c].stopping & chan[c].lag >= 1
  ==>
  begin
    assert !visit[c].valid "second visit of one channel";
    assert chan[c].loop = LOOP_NONE "state read while the loop owns the rows";
    assert read_age(c, DYN) = 0 "state read got a stale dynamic row";
    assert read_age(c, RATE) = 0 "state read got a stale rate row";

    chan[c].own := INFLIGHT;
    visit[c].valid := true;
    visit[c].blocks := 0;
    visit[c].dump := false;
    visit[c].due := false;
    visit[c].shadow := chan[c].commit;
    if chan[c].commit then
      assert read_age(c, LOOP) = 0 "state read got a stale loop row";
      visit[c].shadow_stale := false;
    endif;
  end;

  ruleset next_dump: 1..DUMP_MAX do
    rule "block"
      visit[c].valid & !chan[c].stopping & !visit[c].dump
      & visit[c].blocks < VISIT_MAX & chan[c].lag >= 1
    ==>
    begin
      assert chan[c].own = INFLIGHT "block of a channel that is not in flight";

      if chan[c].meas = MEAS_ARMED then
        if chan[c].to_meas = 0 then
          chan[c].meas := MEAS_DONE;
          undefine chan[c].to_meas;
          meas_check();
        else
          chan[c].to_meas := chan[c].to_meas - 1;
        endif;
      endif;

      if chan[c].dump_in = 1 then
        visit[c].dump := true;
        visit[c].due := chan[c].commit & chan[c].to_target = 0;
        chan[c].dump_in := next_dump;
      else
        chan[c].dump_in := chan[c].dump_in - 1;
      endif;

      if chan[c].commit & chan[c].to_target > 0 then
        chan[c].to_target := chan[c].to_target - 1;
      endif;
      chan[c].lag := chan[c].lag - 1;
      visit[c].blocks := visit[c].blocks + 1;
    end;
  end;

  -- The commit is read live at the write-back, because a disable may have
  -- cancelled it after the state read.
  rule "visit end"
    visit[c].valid & wb_count < WB_DEPTH
    & (visit[c].blocks = VISIT_MAX | chan[c].lag = 0 | visit[c].dump
       | chan[c].stopping)
  ==>
  var apply: boolean; e: wb_entry_t;
  begin
    assert chan[c].own = INFLIGHT "write-back of a channel not in flight";

    apply := visit[c].dump & visit[c].due & chan[c].commit;
    undefine e;
    e.ch := c;
    for r: row_t do e.has[r] := false; endfor;

    new_version(c, DYN);
    e.has[DYN] := true;
    e.age[DYN] := 0;

    if apply then
      assert !chan[c].applied "commit applied twice";
      assert visit[c].shadow & !visit[c].shadow_stale
        "apply without a current shadow copy";
      if chan[c].grp_rate then
        new_version(c, RATE);
        e.has[RATE] := true;
        e.age[RATE] := 0;
      endif;
      if chan[c].grp_loop then
        new_version(c, LOOP);
        e.has[LOOP] := true;
        e.age[LOOP] := 0;
        chan[c].hw_loop := !chan[c].hw_loop;
      endif;
      chan[c].applied := true;
      clear_commit(c);
    endif;

    e.dump := visit[c].dump & chan[c].hw_loop & !chan[c].stopping;
    if e.dump then
      chan[c].own := APPLY;
    else
      chan[c].own := IDLE;
    endif;

    wb[wb_count] := e;
    wb_count := wb_count + 1;
    undefine visit[c];
    visit[c].valid := false;
  end;

end;

rule "write-back lands"
  wb_count > 0
==>
var e: wb_entry_t; c: ch_t;
begin
  e := wb[0];
  c := e.ch;
  assert chan[c].own != INACTIVE "write-back of an inactive channel";
  if e.has[RATE] | e.has[LOOP] then
    assert chan[c].loop = LOOP_NONE "engine and loop both write the rate row";
  endif;

  for r: row_t do
    if e.has[r] then
      assert e.age[r] <= chan[c].bank[r] "older row overwrites a newer one";
      chan[c].bank[r] := e.age[r];
    endif;
  endfor;

  pop_write_back();

  if e.dump then
    switch chan[c].own
    case APPLY:
      if chan[c].stopping then
        chan[c].own := IDLE;
      else
        chan[c].loop := LOOP_QUEUED;
        queue[queue_len] := c;
        queue_len := queue_len + 1;
      endif;
    case INACTIVE, IDLE, INFLIGHT:
      error "dump write-back landed outside APPLY";
    endswitch;
  endif;

  try_finish(c);
end;

-- -----------------------------------------------------------------------------
-- Loop assist, one computation at a time in arrival order
-- -----------------------------------------------------------------------------
rule "loop read"
  !loop_busy & queue_len > 0
==>
var c: ch_t;
begin
  pop_queue(c);

  assert chan[c].own = APPLY & chan[c].loop = LOOP_QUEUED
    "loop request of a channel not in APPLY";
  assert !buffered(c) "loop read before the write-back landed";
  assert chan[c].bank[RATE] = 0 & chan[c].bank[LOOP] = 0
    "loop read a stale rate or loop row";

  loop_busy := true;
  loop_ch := c;
  chan[c].loop := LOOP_BUSY;
end;

rule "loop rate write"
  loop_busy
==>
var c: ch_t;
begin
  c := loop_ch;
  assert chan[c].own = APPLY & chan[c].loop = LOOP_BUSY
    "loop write to a channel not in APPLY";
  assert !buffered_row(c, RATE) & !buffered_row(c, LOOP)
    "loop write while the engine holds the rate row";

  new_version(c, RATE);
  chan[c].bank[RATE] := 0;
  new_version(c, LOOP);
  chan[c].bank[LOOP] := 0;

  chan[c].loop := LOOP_NONE;
  chan[c].own := IDLE;
  loop_busy := false;
  undefine loop_ch;
  try_finish(c);
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
ruleset c: ch_t do

  invariant "inactive channel holds nothing"
    chan[c].own = INACTIVE ->
      (!chan[c].stopping & !chan[c].commit & chan[c].loop = LOOP_NONE
       & !buffered(c) & !visit[c].valid);

  invariant "engine holds exactly the in-flight channels"
    visit[c].valid = (chan[c].own = INFLIGHT);

  invariant "loop works only on APPLY channels"
    chan[c].loop != LOOP_NONE -> chan[c].own = APPLY;

  invariant "APPLY has loop work or a dump write-back outstanding"
    chan[c].own = APPLY -> (chan[c].loop != LOOP_NONE | buffered(c));

  invariant "banks at rest hold the last write"
    ((chan[c].own = IDLE | chan[c].own = INACTIVE) & !buffered(c)) ->
      forall r: row_t do chan[c].bank[r] = 0 endforall;

  invariant "armed channel is active"
    chan[c].meas = MEAS_ARMED -> (chan[c].own != INACTIVE & !chan[c].stopping);

  liveness "disable completes"
    !chan[c].stopping;

  liveness "loop work completes"
    chan[c].own != APPLY;

end;

liveness "measurement completes"
  !meas_armed;
