-- Grant-lane run state, attention bitmap and idle or blocked decisions against doorbells and ACK publishes.

-- SIZE AND TIMING
const
  NFLOW  : 2;
  MAXDB  : 3;                      -- doorbells per flow per run, one budget each
  WINDOW : 1;                      -- budgets in flight that close the path
  READ   : 1;
  DECIDE : 3;

-- DESIGN CHOICES
-- The checked configuration has all seven set. Clearing one gives the
-- reading of the plan that the matching counterexample in doc/models.rst uses.
  ATTN_ALIGNED          : true;    -- wake sampled when the table write becomes readable
  DB_WAKES_IN_PIPELINE  : true;    -- a doorbell also wakes a flow inside the pipeline
  ACK_WAKES_IN_PIPELINE : true;    -- an ACK also wakes a flow inside the pipeline
  CANCEL_ON_ATTENTION   : true;    -- a set bit at the decision cancels idle or blocked
  SERVER_SKIPS_PIPELINE : true;    -- the attention server skips flows in the pipeline
  SET_WINS              : true;    -- a set and a clear in one cycle leave the bit set
  ATTN_OP_HOLDS_FLOW    : true;    -- an attention op holds the flow in the pipeline and settles it

type
  flow_t  : 0..NFLOW-1;
  stage_t : READ..DECIDE;
  count_t : 0..MAXDB;
  run_t   : enum { IDLE, SCHEDULED, IN_PIPELINE, BLOCKED };
  kind_t  : enum { GRANT, ATTENTION };

  op_t : record
    valid     : boolean;
    kind      : kind_t;
    flow      : flow_t;
    producer  : count_t;           -- producer count as read
    completed : count_t;           -- completed budgets as read
  end;

  write_t : record                 -- table write not yet readable
    valid : boolean;
    value : count_t;
  end;

var
  run             : array [flow_t] of run_t;
  attention       : array [flow_t] of boolean;
  producer        : array [flow_t] of count_t;   -- doorbell count sent
  producer_table  : array [flow_t] of count_t;   -- DOORBELL_COUNT as the grant lane reads it
  producer_write  : array [flow_t] of write_t;
  granted         : array [flow_t] of count_t;
  completed       : array [flow_t] of count_t;   -- C in the event lane
  completed_table : array [flow_t] of count_t;   -- PARAM_PATH C as the grant lane reads it
  completed_write : array [flow_t] of write_t;
  pipe            : array [stage_t] of op_t;

-- HELPERS
function eligible(p : count_t; c : count_t; g : count_t) : boolean;
begin
  return p > g & g - c < WINDOW;
end;

procedure clear_op(var o : op_t);
begin
  o.valid := false;
  undefine o.kind;
  undefine o.flow;
  undefine o.producer;
  undefine o.completed;
end;

procedure clear_write(var w : write_t);
begin
  w.valid := false;
  undefine w.value;
end;

procedure reset_all();
begin
  for f : flow_t do
    run[f] := IDLE;
    attention[f] := false;
    producer[f] := 0;
    producer_table[f] := 0;
    clear_write(producer_write[f]);
    granted[f] := 0;
    completed[f] := 0;
    completed_table[f] := 0;
    clear_write(completed_write[f]);
  end;
  for s : stage_t do clear_op(pipe[s]); end;
end;

-- ops that hold the flow in the pipeline
function holding(f : flow_t) : 0..DECIDE;
var n : 0..DECIDE;
begin
  n := 0;
  for s : stage_t do
    if pipe[s].valid & pipe[s].flow = f & (pipe[s].kind = GRANT | ATTN_OP_HOLDS_FLOW) then
      n := n + 1;
    endif;
  end;
  return n;
end;

function doorbell_wakes(r : run_t) : boolean;
begin
  return r = IDLE | (DB_WAKES_IN_PIPELINE & r = IN_PIPELINE);
end;

function ack_wakes(r : run_t) : boolean;
begin
  return r = BLOCKED | (ACK_WAKES_IN_PIPELINE & r = IN_PIPELINE);
end;

-- something already under way will bring the flow back to its ready list
function wake_pending(f : flow_t) : boolean;
begin
  if attention[f] then return true; endif;
  if producer_write[f].valid & run[f] = IDLE then return true; endif;
  if completed_write[f].valid & run[f] = BLOCKED then return true; endif;
  for s : stage_t do
    if pipe[s].valid & pipe[s].kind = ATTENTION & pipe[s].flow = f then
      if s = READ then return true; endif;
      if eligible(pipe[s].producer, pipe[s].completed, granted[f]) then return true; endif;
    endif;
  end;
  return false;
end;

function finished() : boolean;
begin
  for s : stage_t do if pipe[s].valid then return false; endif; end;
  for f : flow_t do
    if run[f] != IDLE | attention[f] | producer[f] != MAXDB | granted[f] != MAXDB
       | completed[f] != MAXDB | producer_write[f].valid | completed_write[f].valid then
      return false;
    endif;
  end;
  return true;
end;

-- CLOCK
-- doorbell, ack: 0 for none, else flow + 1
-- action: 0 none, 1 pop, 2 serve attention, for flow target
procedure clock(doorbell : 0..NFLOW; ack : 0..NFLOW; action : 0..2; target : flow_t);
var next_run : array [flow_t] of run_t;
    set_bit : array [flow_t] of boolean;
    clear_bit : array [flow_t] of boolean;
    o : op_t;
    f : flow_t;
begin
  for g : flow_t do
    next_run[g] := run[g];
    set_bit[g] := false;
    clear_bit[g] := false;
  end;

  -- decision stage
  o := pipe[DECIDE];
  if o.valid then
    f := o.flow;
    if o.kind = GRANT then
      if o.producer = granted[f] then
        next_run[f] := IDLE;
      elsif granted[f] - o.completed >= WINDOW then
        next_run[f] := BLOCKED;
      else
        granted[f] := granted[f] + 1;
        next_run[f] := SCHEDULED;
      endif;
      if CANCEL_ON_ATTENTION & attention[f] & next_run[f] != SCHEDULED then
        next_run[f] := SCHEDULED;
      endif;
      clear_bit[f] := true;
    elsif ATTN_OP_HOLDS_FLOW then
      if eligible(o.producer, o.completed, granted[f]) then
        next_run[f] := SCHEDULED;
      elsif o.producer != granted[f] then
        next_run[f] := BLOCKED;
      else
        next_run[f] := IDLE;
      endif;
      if CANCEL_ON_ATTENTION & attention[f] & next_run[f] != SCHEDULED then
        next_run[f] := SCHEDULED;
      endif;
      clear_bit[f] := true;
    else
      if (run[f] = IDLE | run[f] = BLOCKED) & eligible(o.producer, o.completed, granted[f]) then
        next_run[f] := SCHEDULED;
      endif;
    endif;
  endif;

  -- read stage
  if pipe[READ].valid then
    f := pipe[READ].flow;
    pipe[READ].producer := producer_table[f];
    pipe[READ].completed := completed_table[f];
  endif;

  -- table writes land one cycle after the write
  for g : flow_t do
    if producer_write[g].valid then
      producer_table[g] := producer_write[g].value;
      if ATTN_ALIGNED & doorbell_wakes(run[g]) then set_bit[g] := true; endif;
      clear_write(producer_write[g]);
    endif;
    if completed_write[g].valid then
      completed_table[g] := completed_write[g].value;
      if ATTN_ALIGNED & ack_wakes(run[g]) then set_bit[g] := true; endif;
      clear_write(completed_write[g]);
    endif;
  end;

  -- doorbell path and event-lane publish
  if doorbell != 0 then
    f := doorbell - 1;
    producer[f] := producer[f] + 1;
    producer_write[f].valid := true;
    producer_write[f].value := producer[f];
    if !ATTN_ALIGNED & doorbell_wakes(run[f]) then set_bit[f] := true; endif;
  endif;
  if ack != 0 then
    f := ack - 1;
    completed[f] := completed[f] + 1;
    completed_write[f].valid := true;
    completed_write[f].value := completed[f];
    if !ATTN_ALIGNED & ack_wakes(run[f]) then set_bit[f] := true; endif;
  endif;

  -- shift
  pipe[DECIDE] := pipe[DECIDE - 1];
  pipe[READ + 1] := pipe[READ];
  clear_op(pipe[READ]);

  -- issue slot
  if action = 1 then
    assert run[target] = SCHEDULED "pop of a flow that is not scheduled";
    next_run[target] := IN_PIPELINE;
    pipe[READ].valid := true;
    pipe[READ].kind := GRANT;
    pipe[READ].flow := target;
  elsif action = 2 then
    -- a scheduled flow will read its state at its pop, so its bit is only cleared
    clear_bit[target] := true;
    if !ATTN_OP_HOLDS_FLOW | run[target] = IDLE | run[target] = BLOCKED then
      if ATTN_OP_HOLDS_FLOW then next_run[target] := IN_PIPELINE; endif;
      pipe[READ].valid := true;
      pipe[READ].kind := ATTENTION;
      pipe[READ].flow := target;
    endif;
  endif;

  -- attention bitmap
  for g : flow_t do
    if SET_WINS then
      if set_bit[g] then
        attention[g] := true;
      elsif clear_bit[g] then
        attention[g] := false;
      endif;
    else
      if clear_bit[g] then
        attention[g] := false;
      elsif set_bit[g] then
        attention[g] := true;
      endif;
    endif;
    run[g] := next_run[g];
  end;
end;

-- RULES
startstate "reset"
begin
  reset_all();
end;

ruleset doorbell : 0..NFLOW; ack : 0..NFLOW; action : 0..2; target : flow_t do
  rule "clock"
    (doorbell != 0 -> producer[doorbell - 1] < MAXDB)
    & (ack != 0 -> completed[ack - 1] < granted[ack - 1])
    & (action = 0 -> target = 0)
    & (action = 1 -> run[target] = SCHEDULED)
    & (action = 2 -> (attention[target]
                      & (!SERVER_SKIPS_PIPELINE | run[target] != IN_PIPELINE)))
    & !finished()
  ==>
  begin
    clock(doorbell, ack, action, target);
  end;
end;

rule "next run"
  finished()
==>
begin
  reset_all();
end;

-- PROPERTIES
invariant "no lost wakeup"
  forall f : flow_t do
    ((run[f] = IDLE | run[f] = BLOCKED) & eligible(producer[f], completed[f], granted[f]))
    -> wake_pending(f)
  end;

invariant "a flow is in the pipeline exactly while its run state says so"
  forall f : flow_t do
    (run[f] = IN_PIPELINE) = (holding(f) > 0)
  end;

invariant "at most one op holds a flow"
  forall f : flow_t do
    holding(f) <= 1
  end;

invariant "grants stay within backlog and window"
  forall f : flow_t do
    granted[f] <= producer[f] & granted[f] - completed[f] <= WINDOW
  end;
