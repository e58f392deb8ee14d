-- Install order of one slot across the lanes: install ops, replays, timer checks and grant decisions.

-- SIZE
const
  EVENT_OPS : 2;                   -- install micro-ops of the event lane, the last one writes PARAM_FLOW
  DUE_AT_INSTALL : true;           -- the last install op may re-arm a path that is already due

-- DESIGN CHOICES
-- The checked configuration has all four set. Clearing them gives the
-- orders whose counterexamples doc/models.rst lists.
  GRANT_WAITS_FOR_PUBLISH : true;  -- the grant lane's install op issues after the event lane's last install op has published
  SLOT_FENCE              : true;  -- other event-lane ops of the slot wait until the grant lane's install has retired
  REPLAY_AFTER_INSTALL    : true;  -- the spill unit starts the replays once the grant lane's install has retired
  INSTALL_AFTER_EVICT     : true;  -- the record's beats go out once the grant lane has returned the evicted record

type
  owner_t : enum { PREVIOUS, INSTALLED };
  run_t   : enum { IDLE, SCHEDULED, IN_PIPELINE };
  kind_t  : enum { POP, WAKE, INSTALL };
  micro_t : 0..EVENT_OPS;

  -- the one grant-lane op of the slot
  op_t : record
    valid : boolean;
    kind  : kind_t;
    found : run_t;                 -- run state at issue
    live  : boolean;               -- PACE as read at issue
    owner : owner_t;               -- the flow PACE held, when live
    read  : boolean;               -- PARAM read
    path  : owner_t;               -- PARAM_PATH as read
    flow  : owner_t;               -- PARAM_FLOW as read
    hit   : boolean;               -- attention set after the read
  end;

var
  -- spill unit and doorbell path
  beats       : boolean;           -- the last record beat has reached the three lanes
  replay      : boolean;           -- a parked ACK waits to replay
  unit_attn   : boolean;           -- the unit's attention request after the replays
  doorbell    : boolean;           -- a doorbell of the installed flow waits

  -- event lane
  issued      : micro_t;           -- install micro-ops issued
  published   : micro_t;           -- install micro-ops published, in issue order
  param_path  : owner_t;
  param_flow  : owner_t;
  timer_due   : boolean;           -- re-armed by the last install op with a path already due
  fence       : boolean;

  -- grant lane
  prev_live   : boolean;           -- PACE still holds the previous flow, whose evict waits
  pace_live   : boolean;           -- PACE holds the installed flow
  granted_row : owner_t;           -- GRANTED as the event lane reads it
  installed   : boolean;           -- the grant lane's install op has retired
  run         : run_t;
  node        : boolean;           -- a wheel node of the slot
  attention   : boolean;
  backlog     : boolean;
  op          : op_t;

-- HELPERS
procedure clear_op();
begin
  op.valid := false;
  undefine op.kind;
  undefine op.found;
  undefine op.live;
  undefine op.owner;
  undefine op.read;
  undefine op.path;
  undefine op.flow;
  undefine op.hit;
end;

procedure start(kind : kind_t);
begin
  op.valid := true;
  op.kind := kind;
  op.found := run;
  op.live := pace_live | prev_live;
  op.owner := prev_live ? PREVIOUS : INSTALLED;
  op.read := false;
  op.hit := false;
  run := IN_PIPELINE;
end;

-- The previous flow has been evicted from the event lane and the doorbell path. The grant
-- lane may still hold its evict, behind a stalled grant port, with the flow backlogged in the
-- wheel. Otherwise its wheel node may still wait, its attention bit may still be set, and the
-- installed flow may bring backlog, a parked ACK and a doorbell that arrives after the install.
procedure reset(kept_node : boolean; stale_attn : boolean; held : boolean; parked : boolean;
                late_db : boolean; evict_waits : boolean);
begin
  prev_live := evict_waits;
  beats := false;
  replay := parked;
  unit_attn := false;
  doorbell := late_db;
  issued := 0;
  published := 0;
  param_path := PREVIOUS;
  param_flow := PREVIOUS;
  timer_due := false;
  fence := false;
  pace_live := false;
  granted_row := PREVIOUS;
  installed := false;
  node := kept_node | evict_waits;
  run := (kept_node | evict_waits) ? SCHEDULED : IDLE;
  attention := stale_attn;
  backlog := held;
  clear_op();
end;

-- any attention set while the op runs is seen by its decision
procedure set_attention();
begin
  attention := true;
  if op.valid & op.kind != INSTALL then op.hit := true; endif;
end;

function finished() : boolean;
begin
  return beats & published = EVENT_OPS & installed & !prev_live & !replay & !unit_attn & !doorbell
         & !timer_due & !op.valid & !backlog & !attention & !node & run = IDLE;
end;

ruleset kept_node : boolean; stale_attn : boolean; held : boolean; parked : boolean;
        late_db : boolean; evict_waits : boolean do
  startstate "evicted slot"
  begin
    reset(kept_node, stale_attn, held, parked, late_db, evict_waits);
  end;

  rule "next run"
    finished()
  ==>
  begin
    reset(kept_node, stale_attn, held, parked, late_db, evict_waits);
  end;
end;

-- SPILL UNIT
-- The beats reach the event lane, the grant lane and the doorbell path together, and the
-- doorbell path has written DOORBELL_COUNT with the held count.
rule "last beat"
  !beats & (!INSTALL_AFTER_EVICT | !prev_live)
==>
begin
  beats := true;
end;

rule "doorbell"
  beats & doorbell
==>
begin
  doorbell := false;
  backlog := true;
  if run = IDLE | run = IN_PIPELINE then set_attention(); endif;
end;

rule "unit attention"
  unit_attn
==>
begin
  unit_attn := false;
  set_attention();
end;

-- EVENT LANE
-- Spill ops issue ahead of replays and timer checks, so the install micro-ops come first.
rule "event install issue"
  beats & issued < EVENT_OPS
==>
begin
  issued := issued + 1;
  if issued = EVENT_OPS & SLOT_FENCE & !installed then fence := true; endif;
end;

rule "event install publish"
  published < issued
==>
begin
  published := published + 1;
  param_path := INSTALLED;
  if published = EVENT_OPS then
    param_flow := INSTALLED;
    timer_due := DUE_AT_INSTALL;
  endif;
end;

rule "replay"
  beats & replay & issued = EVENT_OPS & !fence & (!REPLAY_AFTER_INSTALL | installed)
==>
begin
  if granted_row != INSTALLED then
    error "a parked ACK read GRANTED before the grant lane restored it";
  endif;
  replay := false;
  unit_attn := true;
end;

rule "timer check"
  timer_due & !fence
==>
begin
  if granted_row != INSTALLED then
    error "a timer check read GRANTED before the grant lane restored it";
  endif;
  timer_due := false;
end;

-- GRANT LANE
-- The evict is a command op, alone on the slot. It returns the record and clears live in
-- PACE, and leaves the node to pop. The install is behind it in the command queue.
rule "evict"
  prev_live & !op.valid
==>
begin
  prev_live := false;
end;

rule "install issue"
  beats & !installed & !prev_live & !op.valid & (!GRANT_WAITS_FOR_PUBLISH | published = EVENT_OPS)
==>
begin
  start(INSTALL);
end;

rule "install retire"
  op.valid & op.kind = INSTALL
==>
begin
  pace_live := true;
  granted_row := INSTALLED;
  installed := true;
  fence := false;
  run := (op.found = SCHEDULED) ? SCHEDULED : IDLE;
  attention := true;
  clear_op();
end;

rule "pop"
  node & !op.valid
==>
begin
  node := false;
  start(POP);
end;

rule "attention op"
  attention & run = IDLE & !op.valid
==>
begin
  attention := false;
  start(WAKE);
end;

rule "parameter read"
  op.valid & op.kind != INSTALL & !op.read
==>
begin
  op.read := true;
  op.path := param_path;
  op.flow := param_flow;
end;

rule "decision"
  op.valid & op.kind != INSTALL & op.read
==>
begin
  if !op.live then
    run := IDLE;
    attention := false;
  elsif op.owner = PREVIOUS then
    if op.path != PREVIOUS | op.flow != PREVIOUS then
      error "a grant of the previous flow was decided on the installed flow's PARAM";
    endif;
    node := true;
    run := SCHEDULED;
  elsif backlog then
    if op.path != INSTALLED | op.flow != INSTALLED then
      error "a grant of the installed flow was decided on the previous flow's PARAM";
    endif;
    backlog := false;
    node := true;
    run := SCHEDULED;
    attention := false;
  elsif op.hit then
    node := true;
    run := SCHEDULED;
    attention := false;
  else
    run := IDLE;
    attention := false;
  endif;
  clear_op();
end;

-- PROPERTIES
invariant "no lost wakeup"
  (pace_live & backlog & run = IDLE) -> (attention | unit_attn | doorbell);

invariant "a node exactly while scheduled or held by the install"
  node = (run = SCHEDULED | (op.valid & op.kind = INSTALL & op.found = SCHEDULED));

invariant "in the pipeline exactly while an op holds the slot"
  op.valid = (run = IN_PIPELINE);
