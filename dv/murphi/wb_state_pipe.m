-- =============================================================================
-- wb_state_pipe.m : state pipeline, cycle by cycle, two channels
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes and bounds
-- -----------------------------------------------------------------------------
-- One rule is one clock cycle. Select, state read and setup each hold one
-- visit, the issue stage issues one block a cycle, and the last block reaches
-- the write-back TAIL cycles after it issued (B1 to B5, then write-back). The
-- bounds are the longest waits the model allows, in cycles; each is the
-- smallest value that passes at these sizes.
const
  CHANNELS   : 2;
  VISIT_MAX  : 2;
  TAIL       : 6;
  WB_DEPTH   : 2;
  LOOP_CYCLES: 2;
  WAIT_MAX   : 1;
  STOP_MAX   : 11;
  APPLY_MAX  : 11;

type
  ch_t    : 0..CHANNELS - 1;
  own_t   : enum { INACTIVE, IDLE, INFLIGHT, APPLY };
  row_t   : enum { DYN, RATE, LOOP };
  loop_t  : enum { LOOP_NONE, LOOP_QUEUED, LOOP_READ, LOOP_CALC, LOOP_WRITE };
  cmd_t   : enum { CMD_NONE, CMD_ENABLE_HW, CMD_ENABLE_SW, CMD_DISABLE,
                   CMD_COMMIT_RATE, CMD_COMMIT_LOOP };

  age_t   : 0..2;
  wb_idx  : 0..WB_DEPTH - 1;
  wb_cnt  : 0..WB_DEPTH;
  q_cnt   : 0..CHANNELS;

  chan_t : record
    own      : own_t;
    stopping : boolean;
    pending  : boolean;
    hw_loop  : boolean;
    commit   : boolean;
    grp_rate : boolean;
    loop     : loop_t;
    bank     : array [row_t] of age_t;

    -- visit, valid from the state read to the write-back
    shadow   : boolean;
    dump     : boolean;
    tail     : 0..TAIL;

    -- progress counters
    wait     : 0..WAIT_MAX;
    stop_cyc : 0..STOP_MAX;
    apply_cyc: 0..APPLY_MAX;
  end;

  wb_entry_t : record
    ch   : ch_t;
    has  : array [row_t] of boolean;
    age  : array [row_t] of age_t;
    dump : boolean;
  end;

var
  chan      : array [ch_t] of chan_t;

  read      : boolean;
  read_ch   : ch_t;
  setup     : boolean;
  setup_ch  : ch_t;
  issue     : boolean;
  issue_ch  : ch_t;
  issued    : 0..VISIT_MAX;

  wb        : array [wb_idx] of wb_entry_t;
  wb_count  : wb_cnt;

  queue     : array [0..CHANNELS - 1] of ch_t;
  queue_len : q_cnt;
  loop_on   : boolean;
  loop_ch   : ch_t;
  loop_left : 0..LOOP_CYCLES;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
#include "wb_state_rows.m"

-- the engine holds the channel from select to write-back
function holds(c: ch_t): boolean;
begin
  return read & read_ch = c | setup & setup_ch = c | issue & issue_ch = c
         | chan[c].tail != 0;
end;

function eligible(c: ch_t): boolean;
begin
  return chan[c].own = IDLE & !chan[c].stopping & chan[c].pending;
end;

procedure clear_commit(c: ch_t);
begin
  chan[c].commit := false;
  undefine chan[c].grp_rate;
end;

procedure try_finish(c: ch_t);
begin
  if chan[c].stopping & chan[c].own = IDLE & !buffered(c)
     & chan[c].loop = LOOP_NONE then
    chan[c].own := INACTIVE;
    chan[c].stopping := false;
    undefine chan[c].pending;
    undefine chan[c].hw_loop;
    chan[c].stop_cyc := 0;
  endif;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for c: ch_t do
    undefine chan[c];
    chan[c].own := INACTIVE;
    chan[c].stopping := false;
    chan[c].commit := false;
    chan[c].loop := LOOP_NONE;
    for r: row_t do chan[c].bank[r] := 0; endfor;
    chan[c].tail := 0;
    chan[c].wait := 0;
    chan[c].stop_cyc := 0;
    chan[c].apply_cyc := 0;
  endfor;
  read := false;
  undefine read_ch;
  setup := false;
  undefine setup_ch;
  issue := false;
  undefine issue_ch;
  undefine issued;
  undefine wb;
  wb_count := 0;
  undefine queue;
  queue_len := 0;
  loop_on := false;
  undefine loop_ch;
  undefine loop_left;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- Inputs: one host command, the ring head moving, whether the issued block
-- holds a tracking dump, whether it is the last complete block, and which of
-- two eligible channels has the older position.
ruleset cmd: cmd_t; cmd_ch: ch_t; head: boolean; dump: boolean;
        last: boolean; oldest: ch_t do
rule "cycle"
  (cmd != CMD_NONE | cmd_ch = 0)
  & (issue & !chan[issue_ch].stopping | (!dump & !last))
  & (eligible(0) & eligible(1) | oldest = 0)
==>
var
  rd_now     : boolean;
  drain_now  : boolean;
  drain_rl   : boolean;
  picked     : boolean;
  pick       : ch_t;
  ended      : boolean;
  e          : wb_entry_t;
  c          : ch_t;
  apply      : boolean;
  was_elig   : array [ch_t] of boolean;
  port       : array [row_t] of 0..3;
begin
  for i: ch_t do was_elig[i] := eligible(i); endfor;
  for r: row_t do port[r] := 0; endfor;

  -- --- bank port use this cycle ----------------------------------------------
  -- The state read has every bank port first. A buffered write-back lands in
  -- a cycle without a state read. The loop assist takes what is left.
  rd_now := read;
  drain_now := wb_count > 0 & !rd_now;
  drain_rl := drain_now & (wb[0].has[RATE] | wb[0].has[LOOP]);

  -- --- issue stage ------------------------------------------------------------
  ended := false;
  if issue then
    c := issue_ch;
    if chan[c].stopping then
      ended := true;
    else
      issued := issued + 1;
      if dump then chan[c].dump := true; endif;
      if last then chan[c].pending := false; endif;
      ended := dump | last | issued = VISIT_MAX;
    endif;
    if ended then
      chan[c].tail := TAIL;
      issue := false;
      undefine issue_ch;
      undefine issued;
    endif;
  endif;

  -- --- front end: select, state read, setup ---------------------------------
  -- Each stage holds its own visit. A state read that cannot move on to setup
  -- is issued again in the next cycle.
  if setup & !issue then
    issue := true;
    issue_ch := setup_ch;
    issued := 0;
    setup := false;
    undefine setup_ch;
  endif;

  if read then
    c := read_ch;
    assert chan[c].own = INFLIGHT "state read of a channel not in flight";
    assert chan[c].loop = LOOP_NONE "state read while the loop owns rows";
    assert read_age(c, DYN) = 0 "state read got a stale dynamic row";
    assert read_age(c, RATE) = 0 "state read got a stale rate row";
    chan[c].shadow := chan[c].commit;
    port[DYN] := port[DYN] + 1;
    port[RATE] := port[RATE] + 1;
    if chan[c].commit then
      assert read_age(c, LOOP) = 0 "state read got a stale loop row";
      port[LOOP] := port[LOOP] + 1;
    endif;
    if !setup then
      setup := true;
      setup_ch := c;
      read := false;
      undefine read_ch;
    endif;
  endif;

  picked := false;
  if !read then
    if was_elig[oldest] then
      pick := oldest;
      picked := true;
    else
      for i: ch_t do
        if !picked & was_elig[i] then pick := i; picked := true; endif;
      endfor;
    endif;
    if picked then
      chan[pick].own := INFLIGHT;
      chan[pick].dump := false;
      read := true;
      read_ch := pick;
    endif;
  endif;

  -- --- buffered write-back lands ------------------------------------------
  if drain_now then
    e := wb[0];
    c := e.ch;
    assert chan[c].own != INACTIVE "write-back of an inactive channel";
    if e.has[RATE] | e.has[LOOP] then
      assert chan[c].loop = LOOP_NONE "engine and loop both write a row";
    endif;
    for r: row_t do
      if e.has[r] then
        assert e.age[r] <= chan[c].bank[r] "older row overwrites a newer one";
        chan[c].bank[r] := e.age[r];
        port[r] := port[r] + 1;
      endif;
    endfor;
    pop_write_back();

    if e.dump then
      assert chan[c].own = APPLY "dump write-back landed outside APPLY";
      if chan[c].stopping then
        chan[c].own := IDLE;
      else
        chan[c].loop := LOOP_QUEUED;
        queue[queue_len] := c;
        queue_len := queue_len + 1;
      endif;
    endif;
  endif;

  -- --- loop assist --------------------------------------------------------
  if loop_on then
    c := loop_ch;
    switch chan[c].loop
    case LOOP_READ:
      if !rd_now & !drain_rl then
        assert chan[c].own = APPLY "loop read of a channel not in APPLY";
        assert !buffered(c) "loop read before the write-back landed";
        assert chan[c].bank[RATE] = 0 & chan[c].bank[LOOP] = 0
          "loop read a stale rate or loop row";
        chan[c].loop := LOOP_CALC;
        loop_left := LOOP_CYCLES;
        port[RATE] := port[RATE] + 1;
        port[LOOP] := port[LOOP] + 1;
      endif;
    case LOOP_CALC:
      loop_left := loop_left - 1;
      if loop_left = 0 then
        chan[c].loop := LOOP_WRITE;
        undefine loop_left;
      endif;
    case LOOP_WRITE:
      if !rd_now & !drain_rl then
        assert chan[c].own = APPLY "loop write to a channel not in APPLY";
        assert !buffered_row(c, RATE) & !buffered_row(c, LOOP)
          "loop write while the engine holds the rate row";
        new_version(c, RATE);
        chan[c].bank[RATE] := 0;
        new_version(c, LOOP);
        chan[c].bank[LOOP] := 0;
        port[RATE] := port[RATE] + 1;
        port[LOOP] := port[LOOP] + 1;
        chan[c].loop := LOOP_NONE;
        chan[c].own := IDLE;
        loop_on := false;
        undefine loop_ch;
      endif;
    else
      error "loop unit busy with a channel that has no loop work";
    endswitch;
  elsif queue_len > 0 then
    pop_queue(c);
    assert chan[c].loop = LOOP_QUEUED "loop request without loop work";
    chan[c].loop := LOOP_READ;
    loop_on := true;
    loop_ch := c;
  endif;

  for r: row_t do
    assert port[r] <= 1 "two accesses to a single-port bank in one cycle";
  endfor;

  -- --- write-back into the buffer -----------------------------------------
  -- The commit is read live here, so a disable after the state read cancels
  -- it. The shadow copy was read only if the commit was pending then.
  for i: ch_t do
    if chan[i].tail = 1 then
      assert chan[i].own = INFLIGHT "write-back of a channel not in flight";
      assert wb_count < WB_DEPTH "write-back buffer overflow";
      apply := chan[i].dump & chan[i].commit & chan[i].shadow;

      undefine e;
      e.ch := i;
      for r: row_t do e.has[r] := false; endfor;
      new_version(i, DYN);
      e.has[DYN] := true;
      e.age[DYN] := 0;
      if apply then
        if chan[i].grp_rate then
          new_version(i, RATE);
          e.has[RATE] := true;
          e.age[RATE] := 0;
        else
          new_version(i, LOOP);
          e.has[LOOP] := true;
          e.age[LOOP] := 0;
          chan[i].hw_loop := !chan[i].hw_loop;
        endif;
        clear_commit(i);
      endif;
      e.dump := chan[i].dump & chan[i].hw_loop & !chan[i].stopping;
      wb[wb_count] := e;
      wb_count := wb_count + 1;

      if e.dump then chan[i].own := APPLY; else chan[i].own := IDLE; endif;
      chan[i].tail := 0;
      undefine chan[i].shadow;
      undefine chan[i].dump;
    elsif chan[i].tail > 1 then
      chan[i].tail := chan[i].tail - 1;
    endif;
  endfor;

  -- --- ring head ----------------------------------------------------------
  if head then
    for i: ch_t do
      if chan[i].own != INACTIVE then chan[i].pending := true; endif;
    endfor;
  endif;

  -- --- host command -------------------------------------------------------
  c := cmd_ch;
  switch cmd
  case CMD_NONE:
  case CMD_ENABLE_HW, CMD_ENABLE_SW:
    if chan[c].own = INACTIVE then
      assert !chan[c].stopping & !buffered(c) & chan[c].loop = LOOP_NONE
        "enable of a channel that still has work";
      chan[c].own := IDLE;
      chan[c].pending := false;
      chan[c].hw_loop := cmd = CMD_ENABLE_HW;
    endif;
  case CMD_DISABLE:
    if chan[c].own != INACTIVE & !chan[c].stopping then
      chan[c].stopping := true;
      if chan[c].loop = LOOP_QUEUED then
        dequeue(c);
        chan[c].loop := LOOP_NONE;
        chan[c].own := IDLE;
      endif;
      clear_commit(c);
    endif;
  case CMD_COMMIT_RATE, CMD_COMMIT_LOOP:
    if chan[c].own != INACTIVE & !chan[c].stopping & !chan[c].commit then
      chan[c].commit := true;
      chan[c].grp_rate := cmd = CMD_COMMIT_RATE;
    endif;
  endswitch;

  for i: ch_t do try_finish(i); endfor;

  -- --- progress counters --------------------------------------------------
  -- An eligible channel that lost the deadline comparison to the other one
  -- starts its count again, so the count is the time the front end gave
  -- to nobody.
  for i: ch_t do
    if was_elig[i] & eligible(i) & !picked then
      assert chan[i].wait < WAIT_MAX "eligible channel not selected in time";
      chan[i].wait := chan[i].wait + 1;
    else
      chan[i].wait := 0;
    endif;
    if chan[i].stopping then
      assert chan[i].stop_cyc < STOP_MAX "disable not completed in time";
      chan[i].stop_cyc := chan[i].stop_cyc + 1;
    endif;
    if chan[i].own = APPLY then
      assert chan[i].apply_cyc < APPLY_MAX "APPLY not left in time";
      chan[i].apply_cyc := chan[i].apply_cyc + 1;
    else
      chan[i].apply_cyc := 0;
    endif;
  endfor;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
ruleset c: ch_t do

  invariant "inactive channel holds nothing"
    chan[c].own = INACTIVE ->
      (!chan[c].stopping & !chan[c].commit & chan[c].loop = LOOP_NONE
       & !buffered(c) & chan[c].tail = 0
       & !holds(c));

  invariant "one visit per channel"
    !((read & read_ch = c) & (setup & setup_ch = c))
    & !((read & read_ch = c | setup & setup_ch = c) & (issue & issue_ch = c))
    & !((read & read_ch = c | setup & setup_ch = c | issue & issue_ch = c)
        & chan[c].tail != 0);

  invariant "in flight exactly while the engine holds the channel"
    (chan[c].own = INFLIGHT) =
      holds(c);

  invariant "loop works only on APPLY channels"
    chan[c].loop != LOOP_NONE -> chan[c].own = APPLY;

  invariant "APPLY has loop work or a dump write-back outstanding"
    chan[c].own = APPLY -> (chan[c].loop != LOOP_NONE | buffered(c));

  invariant "banks at rest hold the last write"
    ((chan[c].own = IDLE | chan[c].own = INACTIVE) & !buffered(c)) ->
      forall r: row_t do chan[c].bank[r] = 0 endforall;

end;
