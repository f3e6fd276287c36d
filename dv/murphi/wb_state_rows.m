-- =============================================================================
-- wb_state_rows.m : row versions, write-back buffer and loop queue
-- =============================================================================
-- Both models include this after their own declarations of ch_t, row_t,
-- age_t, wb_idx, q_cnt, chan, wb, wb_count, queue and queue_len.

function older(a: age_t): age_t;
begin
  if a < 2 then return a + 1; else return 2; endif;
end;

function buffered(c: ch_t): boolean;
begin
  for i: wb_idx do
    if i < wb_count & wb[i].ch = c then return true; endif;
  endfor;
  return false;
end;

function buffered_row(c: ch_t; r: row_t): boolean;
begin
  for i: wb_idx do
    if i < wb_count & wb[i].ch = c & wb[i].has[r] then return true; endif;
  endfor;
  return false;
end;

-- a state read takes the youngest buffered copy, else the bank
function read_age(c: ch_t; r: row_t): age_t;
var a: age_t;
begin
  a := chan[c].bank[r];
  for i: wb_idx do
    if i < wb_count & wb[i].ch = c & wb[i].has[r] then
      a := wb[i].age[r];
    endif;
  endfor;
  return a;
end;

-- a new value of row r exists, so every other copy is one version older
procedure new_version(c: ch_t; r: row_t);
begin
  chan[c].bank[r] := older(chan[c].bank[r]);
  for i: wb_idx do
    if i < wb_count & wb[i].ch = c & wb[i].has[r] then
      wb[i].age[r] := older(wb[i].age[r]);
    endif;
  endfor;
end;

-- oldest write-back leaves the buffer
procedure pop_write_back();
begin
  for i: wb_idx do
    if i + 1 < wb_count then wb[i] := wb[i + 1]; endif;
  endfor;
  wb_count := wb_count - 1;
  undefine wb[wb_count];
end;

-- loop assist takes the oldest request
procedure pop_queue(var c: ch_t);
begin
  c := queue[0];
  for i: 0..CHANNELS - 1 do
    if i + 1 < queue_len then queue[i] := queue[i + 1]; endif;
  endfor;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

-- a stopping channel's request leaves the queue
procedure dequeue(c: ch_t);
var j: q_cnt;
begin
  j := 0;
  for i: 0..CHANNELS - 1 do
    if i < queue_len & queue[i] != c then
      queue[j] := queue[i];
      j := j + 1;
    endif;
  endfor;
  queue_len := j;
  for i: 0..CHANNELS - 1 do
    if i >= queue_len then undefine queue[i]; endif;
  endfor;
end;
