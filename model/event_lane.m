-- Event-lane context pipeline, cycle by cycle, with forwarding, write buffers and issue-time replay.

-- SIZE AND STAGES
const
  NFLOW      : 3;                  -- flows 0 and 1 in bank 0, flow 2 in bank 1
  NPATH      : 2;
  NOPS       : 4;                  -- ops per run
  WB_ENTRIES : 2;

  ISSUE   : 0;
  READ    : 1;
  MODIFY  : 2;
  LATE    : 4;                     -- stage 3 only carries the op
  PUBLISH : 5;

-- DESIGN CHOICES
-- The checked configuration has all four set. Clearing one gives the
-- reading of the plan that the matching counterexample in doc/models.rst uses.
  PUBLISH_SNOOP      : true;       -- a publish refreshes younger ops on its row
  PATH_MATCH_BY_PATH : true;       -- path rows match on flow and path
  WB_CLAIM_AT_ISSUE  : true;       -- issue counts rows owed to the write buffer
  EPOCH_STALL        : true;       -- issue waits behind an unfinished epoch op

type
  flow_t   : 0..NFLOW-1;
  path_t   : 0..NPATH-1;
  bank_t   : 0..1;
  stage_t  : ISSUE..PUBLISH;
  source_t : -1..PUBLISH;
  count_t  : 0..NOPS;
  entry_t  : 0..WB_ENTRIES-1;
  slot_t   : -1..WB_ENTRIES-1;
  rows_t   : 0..NFLOW*NPATH+1;
  flags_t  : array [bank_t] of boolean;

  op_t : record
    valid       : boolean;
    flow        : flow_t;
    path        : path_t;
    epoch       : boolean;
    flow_seq    : count_t;         -- ghost: older ops on the flow row
    path_seq    : count_t;         -- ghost: older ops on the path row
    epoch_seq   : count_t;         -- ghost: older epoch ops on the path row
    flow_count  : count_t;         -- modified at MODIFY
    flow_rate   : count_t;         -- modified at LATE
    path_count  : count_t;         -- modified at MODIFY
    path_window : count_t;         -- modified at LATE by epoch ops, read at MODIFY
  end;

  flow_row_t : record
    count : count_t;
    rate  : count_t;
  end;

  path_row_t : record
    count  : count_t;
    window : count_t;
  end;

  flow_entry_t : record
    valid : boolean;
    flow  : flow_t;
    row   : flow_row_t;
  end;

  path_entry_t : record
    valid : boolean;
    flow  : flow_t;
    path  : path_t;
    row   : path_row_t;
  end;

var
  pipe          : array [stage_t] of op_t;
  flow_sram     : array [flow_t] of flow_row_t;
  path_sram     : array [flow_t] of array [path_t] of path_row_t;
  flow_wb       : array [bank_t] of array [entry_t] of flow_entry_t;
  path_wb       : array [bank_t] of array [entry_t] of path_entry_t;
  arrived       : count_t;
  flow_arrived  : array [flow_t] of count_t;
  path_arrived  : array [flow_t] of array [path_t] of count_t;
  epoch_arrived : array [flow_t] of array [path_t] of count_t;

-- HELPERS
function bank_of(f : flow_t) : bank_t;
begin
  if f = NFLOW - 1 then return 1; else return 0; endif;
end;

function same_flow(a : op_t; b : op_t) : boolean;
begin
  return a.valid & b.valid & a.flow = b.flow;
end;

function same_path(a : op_t; b : op_t) : boolean;
begin
  if PATH_MATCH_BY_PATH then
    return a.valid & b.valid & a.flow = b.flow & a.path = b.path;
  else
    return a.valid & b.valid & a.flow = b.flow;
  endif;
end;

procedure clear_op(var o : op_t);
begin
  o.valid := false;
  undefine o.flow;
  undefine o.path;
  undefine o.epoch;
  undefine o.flow_seq;
  undefine o.path_seq;
  undefine o.epoch_seq;
  undefine o.flow_count;
  undefine o.flow_rate;
  undefine o.path_count;
  undefine o.path_window;
end;

procedure clear_flow_entry(var e : flow_entry_t);
begin
  e.valid := false;
  undefine e.flow;
  undefine e.row;
end;

procedure clear_path_entry(var e : path_entry_t);
begin
  e.valid := false;
  undefine e.flow;
  undefine e.path;
  undefine e.row;
end;

procedure reset_all();
begin
  for s : stage_t do clear_op(pipe[s]); end;
  for f : flow_t do
    flow_sram[f].count := 0;
    flow_sram[f].rate := 0;
    flow_arrived[f] := 0;
    for p : path_t do
      path_sram[f][p].count := 0;
      path_sram[f][p].window := 0;
      path_arrived[f][p] := 0;
      epoch_arrived[f][p] := 0;
    end;
  end;
  for b : bank_t do
    for e : entry_t do
      clear_flow_entry(flow_wb[b][e]);
      clear_path_entry(path_wb[b][e]);
    end;
  end;
  arrived := 0;
end;

-- FORWARDING SOURCES
-- youngest op older than stage s, at stage first or later, on the same row
function flow_source(s : stage_t; first : stage_t) : source_t;
var r : source_t;
begin
  r := -1;
  for t : stage_t do
    if r = -1 & t > s & t >= first & same_flow(pipe[t], pipe[s]) then r := t; endif;
  end;
  return r;
end;

function path_source(s : stage_t; first : stage_t) : source_t;
var r : source_t;
begin
  r := -1;
  for t : stage_t do
    if r = -1 & t > s & t >= first & same_path(pipe[t], pipe[s]) then r := t; endif;
  end;
  return r;
end;

function flow_wb_slot(f : flow_t) : slot_t;
var r : slot_t;
begin
  r := -1;
  for e : entry_t do
    if flow_wb[bank_of(f)][e].valid & flow_wb[bank_of(f)][e].flow = f then r := e; endif;
  end;
  return r;
end;

function path_wb_slot(f : flow_t; p : path_t) : slot_t;
var r : slot_t;
begin
  r := -1;
  for e : entry_t do
    if path_wb[bank_of(f)][e].valid & path_wb[bank_of(f)][e].flow = f
       & path_wb[bank_of(f)][e].path = p then
      r := e;
    endif;
  end;
  return r;
end;

-- READ DECISION
function reads_flow_macro(b : bank_t) : boolean;
begin
  return pipe[READ].valid & bank_of(pipe[READ].flow) = b
         & flow_source(READ, READ + 1) = -1 & flow_wb_slot(pipe[READ].flow) = -1;
end;

function reads_path_macro(b : bank_t) : boolean;
begin
  return pipe[READ].valid & bank_of(pipe[READ].flow) = b
         & path_source(READ, READ + 1) = -1
         & path_wb_slot(pipe[READ].flow, pipe[READ].path) = -1;
end;

function flow_wb_used(b : bank_t) : rows_t;
var n : rows_t;
begin
  n := 0;
  for e : entry_t do if flow_wb[b][e].valid then n := n + 1; endif; end;
  return n;
end;

function path_wb_used(b : bank_t) : rows_t;
var n : rows_t;
begin
  n := 0;
  for e : entry_t do if path_wb[b][e].valid then n := n + 1; endif; end;
  return n;
end;

-- ISSUE CHECKS
-- Rows a bank's buffer owes space to: rows waiting in it and rows of ops
-- between READ and PUBLISH. An op issues only if its own row keeps the
-- count within the buffer, so every publish finds its row or a free entry.
function flow_claim_ok(o : op_t) : boolean;
var n : rows_t; claimed : boolean;
begin
  n := 0;
  for f : flow_t do
    if bank_of(f) = bank_of(o.flow) then
      claimed := f = o.flow | flow_wb_slot(f) != -1;
      for t : stage_t do
        if t >= READ & pipe[t].valid & pipe[t].flow = f then claimed := true; endif;
      end;
      if claimed then n := n + 1; endif;
    endif;
  end;
  return n <= WB_ENTRIES;
end;

function path_claim_ok(o : op_t) : boolean;
var n : rows_t; claimed : boolean;
begin
  n := 0;
  for f : flow_t do
    for p : path_t do
      if bank_of(f) = bank_of(o.flow) then
        claimed := (f = o.flow & p = o.path) | path_wb_slot(f, p) != -1;
        for t : stage_t do
          if t >= READ & pipe[t].valid & pipe[t].flow = f & pipe[t].path = p then
            claimed := true;
          endif;
        end;
        if claimed then n := n + 1; endif;
      endif;
    end;
  end;
  return n <= WB_ENTRIES;
end;

-- naive check: the buffer has room now, or already holds the row
function occupancy_ok(o : op_t) : boolean;
begin
  return (flow_wb_used(bank_of(o.flow)) < WB_ENTRIES | flow_wb_slot(o.flow) != -1)
       & (path_wb_used(bank_of(o.flow)) < WB_ENTRIES | path_wb_slot(o.flow, o.path) != -1);
end;

function epoch_clear(o : op_t) : boolean;
begin
  if !EPOCH_STALL then return true; endif;
  for t : stage_t do
    if t >= READ & t + MODIFY - ISSUE <= LATE & pipe[t].valid & pipe[t].epoch
       & pipe[t].flow = o.flow & pipe[t].path = o.path then
      return false;
    endif;
  end;
  return true;
end;

function issue_ok() : boolean;
begin
  if !pipe[ISSUE].valid then return false; endif;
  if !epoch_clear(pipe[ISSUE]) then return false; endif;
  if WB_CLAIM_AT_ISSUE then
    return flow_claim_ok(pipe[ISSUE]) & path_claim_ok(pipe[ISSUE]);
  else
    return occupancy_ok(pipe[ISSUE]);
  endif;
end;

-- a drain choice names a valid entry of a buffer that drains this cycle, else entry 0
function flow_drain_ok(b : bank_t; d : entry_t) : boolean;
begin
  if !reads_flow_macro(b) & flow_wb_used(b) > 0 then
    return flow_wb[b][d].valid;
  else
    return d = 0;
  endif;
end;

function path_drain_ok(b : bank_t; d : entry_t) : boolean;
begin
  if !reads_path_macro(b) & path_wb_used(b) > 0 then
    return path_wb[b][d].valid;
  else
    return d = 0;
  endif;
end;

function first_flow_entry(b : bank_t) : entry_t;
begin
  for e : entry_t do if flow_wb[b][e].valid then return e; endif; end;
  return 0;
end;

function quiet() : boolean;
begin
  for s : stage_t do if pipe[s].valid then return false; endif; end;
  return arrived = NOPS;
end;

function buffers_empty() : boolean;
begin
  for b : bank_t do
    if flow_wb_used(b) > 0 | path_wb_used(b) > 0 then return false; endif;
  end;
  return true;
end;

-- PIPELINE STAGES
procedure read_stage();
var src : source_t; slot : slot_t; f : flow_t; p : path_t;
begin
  if pipe[READ].valid then
    f := pipe[READ].flow;
    p := pipe[READ].path;

    src := flow_source(READ, READ + 1);
    slot := flow_wb_slot(f);
    if src != -1 then
      pipe[READ].flow_count := pipe[src].flow_count;
      pipe[READ].flow_rate := pipe[src].flow_rate;
    elsif slot != -1 then
      pipe[READ].flow_count := flow_wb[bank_of(f)][slot].row.count;
      pipe[READ].flow_rate := flow_wb[bank_of(f)][slot].row.rate;
    else
      pipe[READ].flow_count := flow_sram[f].count;
      pipe[READ].flow_rate := flow_sram[f].rate;
    endif;

    src := path_source(READ, READ + 1);
    slot := path_wb_slot(f, p);
    if src != -1 then
      pipe[READ].path_count := pipe[src].path_count;
      pipe[READ].path_window := pipe[src].path_window;
    elsif slot != -1 then
      pipe[READ].path_count := path_wb[bank_of(f)][slot].row.count;
      pipe[READ].path_window := path_wb[bank_of(f)][slot].row.window;
    else
      pipe[READ].path_count := path_sram[f][p].count;
      pipe[READ].path_window := path_sram[f][p].window;
    endif;
  endif;
end;

procedure modify_stage();
var src : source_t; seen : count_t;
begin
  if pipe[MODIFY].valid then
    src := flow_source(MODIFY, MODIFY + 1);
    if src != -1 then seen := pipe[src].flow_count; else seen := pipe[MODIFY].flow_count; endif;
    assert seen = pipe[MODIFY].flow_seq "flow counter not left by the previous op on the flow";
    pipe[MODIFY].flow_count := seen + 1;

    src := path_source(MODIFY, MODIFY + 1);
    if src != -1 then seen := pipe[src].path_count; else seen := pipe[MODIFY].path_count; endif;
    assert seen = pipe[MODIFY].path_seq "path counter not left by the previous op on the path";
    pipe[MODIFY].path_count := seen + 1;

    -- early use of the late field: only ops past LATE carry its final value
    src := path_source(MODIFY, LATE + 1);
    if src != -1 then seen := pipe[src].path_window; else seen := pipe[MODIFY].path_window; endif;
    assert seen = pipe[MODIFY].epoch_seq "window read early is not final";
  endif;
end;

procedure late_stage();
var src : source_t; seen : count_t;
begin
  if pipe[LATE].valid then
    src := flow_source(LATE, LATE + 1);
    if src != -1 then seen := pipe[src].flow_rate; else seen := pipe[LATE].flow_rate; endif;
    assert seen = pipe[LATE].flow_seq "flow rate not left by the previous op on the flow";
    pipe[LATE].flow_rate := seen + 1;

    src := path_source(LATE, LATE + 1);
    if src != -1 then seen := pipe[src].path_window; else seen := pipe[LATE].path_window; endif;
    assert seen = pipe[LATE].epoch_seq "window not left by the previous op on the path";
    if pipe[LATE].epoch then
      pipe[LATE].path_window := seen + 1;
    else
      pipe[LATE].path_window := seen;
    endif;
  endif;
end;

-- drains use the buffers as they stand at the start of the cycle
procedure drain(flow_read : flags_t; path_read : flags_t;
                fd0 : entry_t; fd1 : entry_t; pd0 : entry_t; pd1 : entry_t);
var d : entry_t;
begin
  for b : bank_t do
    if b = 0 then d := fd0; else d := fd1; endif;
    if !flow_read[b] & flow_wb[b][d].valid then
      flow_sram[flow_wb[b][d].flow] := flow_wb[b][d].row;
      clear_flow_entry(flow_wb[b][d]);
    endif;
    if b = 0 then d := pd0; else d := pd1; endif;
    if !path_read[b] & path_wb[b][d].valid then
      path_sram[path_wb[b][d].flow][path_wb[b][d].path] := path_wb[b][d].row;
      clear_path_entry(path_wb[b][d]);
    endif;
  end;
end;

-- a row that drained this cycle takes a new entry
procedure publish_stage();
var o : op_t; b : bank_t; slot : slot_t;
begin
  o := pipe[PUBLISH];
  if o.valid then
    b := bank_of(o.flow);

    slot := flow_wb_slot(o.flow);
    if slot = -1 then
      for e : entry_t do
        if slot = -1 & !flow_wb[b][e].valid then slot := e; endif;
      end;
      assert slot != -1 "flow write buffer overflow";
    endif;
    flow_wb[b][slot].valid := true;
    flow_wb[b][slot].flow := o.flow;
    flow_wb[b][slot].row.count := o.flow_count;
    flow_wb[b][slot].row.rate := o.flow_rate;

    slot := path_wb_slot(o.flow, o.path);
    if slot = -1 then
      for e : entry_t do
        if slot = -1 & !path_wb[b][e].valid then slot := e; endif;
      end;
      assert slot != -1 "path write buffer overflow";
    endif;
    path_wb[b][slot].valid := true;
    path_wb[b][slot].flow := o.flow;
    path_wb[b][slot].path := o.path;
    path_wb[b][slot].row.count := o.path_count;
    path_wb[b][slot].row.window := o.path_window;

    -- refresh fields younger ops on the row have not reached yet
    if PUBLISH_SNOOP then
      for s : stage_t do
        if s >= READ & s < PUBLISH then
          if same_flow(pipe[s], o) then
            if s < MODIFY then pipe[s].flow_count := o.flow_count; endif;
            if s < LATE then pipe[s].flow_rate := o.flow_rate; endif;
          endif;
          if same_path(pipe[s], o) then
            if s < MODIFY then pipe[s].path_count := o.path_count; endif;
            if s < LATE then pipe[s].path_window := o.path_window; endif;
          endif;
        endif;
      end;
    endif;
  endif;
end;

procedure clock(arrive : boolean; f : flow_t; p : path_t; e : boolean;
                fd0 : entry_t; fd1 : entry_t; pd0 : entry_t; pd1 : entry_t);
var flow_read : flags_t;
    path_read : flags_t;
    advance : boolean;
begin
  for b : bank_t do
    flow_read[b] := reads_flow_macro(b);
    path_read[b] := reads_path_macro(b);
  end;
  advance := issue_ok();

  -- youngest stage first, so every source is as it stood at the clock edge
  read_stage();
  modify_stage();
  late_stage();
  drain(flow_read, path_read, fd0, fd1, pd0, pd1);
  publish_stage();

  -- shift
  for s := PUBLISH to READ + 1 by -1 do
    pipe[s] := pipe[s - 1];
  end;
  if advance then
    pipe[READ] := pipe[ISSUE];
    clear_op(pipe[ISSUE]);
  else
    clear_op(pipe[READ]);
  endif;

  -- new input
  if arrive then
    pipe[ISSUE].valid := true;
    pipe[ISSUE].flow := f;
    pipe[ISSUE].path := p;
    pipe[ISSUE].epoch := e;
    pipe[ISSUE].flow_seq := flow_arrived[f];
    pipe[ISSUE].path_seq := path_arrived[f][p];
    pipe[ISSUE].epoch_seq := epoch_arrived[f][p];
    flow_arrived[f] := flow_arrived[f] + 1;
    path_arrived[f][p] := path_arrived[f][p] + 1;
    if e then epoch_arrived[f][p] := epoch_arrived[f][p] + 1; endif;
    arrived := arrived + 1;
  endif;
end;

-- RULES
startstate "reset"
begin
  reset_all();
end;

-- Flow 2 is alone in bank 1, so its flow buffer holds one row and needs no drain choice.
ruleset arrive : boolean; f : flow_t; p : path_t; e : boolean;
        fd0 : entry_t; pd0 : entry_t; pd1 : entry_t do
  rule "clock"
    (arrive -> (arrived < NOPS & (!pipe[ISSUE].valid | issue_ok())))
    & (!arrive -> (f = 0 & p = 0 & !e))
    & flow_drain_ok(0, fd0)
    & path_drain_ok(0, pd0) & path_drain_ok(1, pd1)
    & !(quiet() & buffers_empty())
  ==>
  begin
    clock(arrive, f, p, e, fd0, first_flow_entry(1), pd0, pd1);
  end;
end;

rule "next run"
  quiet() & buffers_empty()
==>
begin
  reset_all();
end;

-- PROPERTIES
invariant "every update applied exactly once"
  quiet() ->
  forall f : flow_t do
    (flow_wb_slot(f) != -1 ->
       (flow_wb[bank_of(f)][flow_wb_slot(f)].row.count = flow_arrived[f]
        & flow_wb[bank_of(f)][flow_wb_slot(f)].row.rate = flow_arrived[f]))
    & (flow_wb_slot(f) = -1 ->
       (flow_sram[f].count = flow_arrived[f] & flow_sram[f].rate = flow_arrived[f]))
  end
  & forall f : flow_t do forall p : path_t do
    (path_wb_slot(f, p) != -1 ->
       (path_wb[bank_of(f)][path_wb_slot(f, p)].row.count = path_arrived[f][p]
        & path_wb[bank_of(f)][path_wb_slot(f, p)].row.window = epoch_arrived[f][p]))
    & (path_wb_slot(f, p) = -1 ->
       (path_sram[f][p].count = path_arrived[f][p]
        & path_sram[f][p].window = epoch_arrived[f][p]))
  end end;

invariant "a row waits in its buffer at most once"
  forall b : bank_t do forall x : entry_t do forall y : entry_t do
    x < y ->
    (!(flow_wb[b][x].valid & flow_wb[b][y].valid & flow_wb[b][x].flow = flow_wb[b][y].flow)
     & !(path_wb[b][x].valid & path_wb[b][y].valid & path_wb[b][x].flow = path_wb[b][y].flow
         & path_wb[b][x].path = path_wb[b][y].path))
  end end end;
