-- Spill protocol of atr_spill: fetch, install, evict, write-back, parking, host errors and reset.

-- SIZE
const
  IDS          : 3;                -- IDs 0 and 2 share slot 0, ID 1 owns slot 1
  SLOTS        : 2;
  FETCHES      : 2;
  PARKS        : 2;
  WRITES       : 2;                -- write-back buffer entries
  BACK_FETCHES : 1;                -- fetch entries a fetch-back may hold
  MAXE         : 2;                -- events per flow per lifetime
  MAXDB        : 2;                -- largest producer count
  RETRY_LIMIT  : 1;
  CHURN_ID     : 2;                -- the ID that commands destroy and create

-- BUDGET PER RUN
-- model/run.sh also runs an error set and a command and reset set.
  EVENT_BUDGET    : 3;
  DOORBELL_BUDGET : 2;
  COMMAND_BUDGET  : 0;
  ERROR_BUDGET    : 0;
  RESET_BUDGET    : 0;

-- DESIGN CHOICES
-- The checked configuration has all of them set. Clearing one gives the
-- reading whose counterexample doc/models.rst lists.
  FETCH_WAITS_FOR_WRITE  : true;   -- a fetch reads only once the flow's write-back has its response
  PARK_DURING_REPLAY     : true;   -- events of a flow with replays pending park behind them
  RESTORE_BEFORE_HELD    : true;   -- install writes the saved count, then applies the held one
  HELD_MERGE_LATEST      : true;   -- a held doorbell keeps the later of two counts
  WRITE_KEPT_UNTIL_OKAY  : true;   -- write-back data stays in its buffer until OKAY
  FAILURE_CANCELS_FETCH  : true;   -- a failed write-back cancels the flow's waiting fetch
  FAILURE_DROPS_PARKED   : true;   -- a failure drops and counts the flow's parked events
  RECORD_ON_EVICT        : true;   -- an evicted flow with work is recorded for fetch-back
  DESTROY_WAITS_FOR_FETCH: true;   -- a destroy waits until the flow's fetch has finished
  CREATE_WAITS_FOR_WRITE : true;   -- a create waits for the ID's write-back response
  RESET_CLEARS_CHANNELS  : true;   -- the host port is reset with the engine
  PORTS_WAIT_FOR_SWEEP   : true;   -- no port accepts a transfer before the init sweep ends
  TABLE_GATES_FETCH      : true;   -- only a live ID may start a fetch

type
  id_t      : 0..IDS-1;
  slot_t    : 0..SLOTS-1;
  fetch_t   : 0..FETCHES-1;
  park_t    : 0..PARKS-1;
  write_t   : 0..WRITES-1;
  version_t : 0..MAXE;
  seq_t     : 0..MAXE-1;
  count_t   : 0..MAXDB;
  retry_t   : 0..RETRY_LIMIT;
  state_t   : enum { ABSENT, LIVE, FAILED };
  fetch_state_t : enum { F_IDLE, F_WAIT, F_READ, F_DATA, F_REPLAY };
  command_t : enum { CREATE, DESTROY };

  -- flow record, as on chip and in host memory
  record_t : record
    lifetime : boolean;            -- toggles at every create, tells lifetimes of one ID apart
    version  : version_t;          -- events applied
    producer : count_t;            -- DOORBELL_COUNT
    granted  : count_t;            -- granted byte count
  end;

  slot_entry_t : record
    busy     : boolean;
    id       : id_t;
    data     : record_t;
  end;

  fetch_entry_t : record
    state    : fetch_state_t;
    id       : id_t;
    back     : boolean;            -- started by the fetch-back rotation
    held     : 0..MAXDB;           -- merged doorbell count, 0 for none
    retries  : retry_t;
    data     : record_t;
  end;

  park_entry_t : record
    valid    : boolean;
    id       : id_t;
    seq      : seq_t;
  end;

  write_entry_t : record
    valid    : boolean;
    id       : id_t;
    data     : record_t;
    retries  : retry_t;
  end;

  -- AXI channels, one outstanding transfer per fetch or write-back entry (its AXI ID)
  read_message_t : record
    valid    : boolean;
    id       : id_t;
  end;

  write_message_t : record
    valid    : boolean;
    id       : id_t;
    data     : record_t;
    landed   : boolean;            -- written to host memory, response not yet returned
  end;

  -- what the model knows of each flow
  ghost_t : record
    live     : boolean;
    lifetime : boolean;
    arrived  : version_t;          -- events accepted
    applied  : version_t;
    dropped  : version_t;
    producer : count_t;            -- latest doorbell count accepted
  end;

var
  slot_state  : array [id_t] of state_t;      -- on-chip ID state table
  recorded    : array [id_t] of boolean;      -- evicted with work, waiting for fetch-back
  slots       : array [slot_t] of slot_entry_t;
  stale_count : array [slot_t] of count_t;    -- DOORBELL_COUNT left by the previous occupant
  fetches     : array [fetch_t] of fetch_entry_t;
  parks       : array [park_t] of park_entry_t;
  writes      : array [write_t] of write_entry_t;
  read_bus    : array [fetch_t] of read_message_t;
  write_bus   : array [write_t] of write_message_t;
  host        : array [id_t] of record_t;
  init        : boolean;
  sweep       : 0..IDS;
  event_head  : read_message_t;               -- s_fb beat offered
  doorbell_head : record valid : boolean; id : id_t; count : count_t; end;
  command_head  : record valid : boolean; kind : command_t; id : id_t; end;
  ghost       : array [id_t] of ghost_t;
  events_left    : 0..EVENT_BUDGET;
  doorbells_left : 0..DOORBELL_BUDGET;
  commands_left  : 0..COMMAND_BUDGET;
  errors_left    : 0..ERROR_BUDGET;
  resets_left    : 0..RESET_BUDGET;

-- HELPERS
function slot_of(x : id_t) : slot_t;
begin
  return x % SLOTS;
end;

function resident(x : id_t) : boolean;
begin
  return slots[slot_of(x)].busy & slots[slot_of(x)].id = x;
end;

-- fetch entry of a flow, FETCHES for none
function fetch_of(x : id_t) : 0..FETCHES;
begin
  for f : fetch_t do
    if fetches[f].state != F_IDLE & fetches[f].id = x then return f; endif;
  end;
  return FETCHES;
end;

-- a fetch entry, of any ID, is bound to this slot
function slot_fetching(s : slot_t) : boolean;
begin
  for f : fetch_t do
    if fetches[f].state != F_IDLE & slot_of(fetches[f].id) = s then return true; endif;
  end;
  return false;
end;

function free_fetch() : 0..FETCHES;
begin
  for f : fetch_t do
    if fetches[f].state = F_IDLE then return f; endif;
  end;
  return FETCHES;
end;

function back_fetches() : 0..FETCHES;
var n : 0..FETCHES;
begin
  n := 0;
  for f : fetch_t do
    if fetches[f].state != F_IDLE & fetches[f].back then n := n + 1; endif;
  end;
  return n;
end;

function free_park() : 0..PARKS;
begin
  for p : park_t do
    if !parks[p].valid then return p; endif;
  end;
  return PARKS;
end;

function parked(x : id_t) : 0..PARKS;
var n : 0..PARKS;
begin
  n := 0;
  for p : park_t do
    if parks[p].valid & parks[p].id = x then n := n + 1; endif;
  end;
  return n;
end;

function free_write() : 0..WRITES;
begin
  for w : write_t do
    if !writes[w].valid then return w; endif;
  end;
  return WRITES;
end;

function write_pending(x : id_t) : boolean;
begin
  for w : write_t do
    if writes[w].valid & writes[w].id = x then return true; endif;
  end;
  return false;
end;

function has_work(r : record_t) : boolean;
begin
  return r.producer > r.granted;
end;

procedure clear_record(var r : record_t);
begin
  undefine r.lifetime;
  undefine r.version;
  undefine r.producer;
  undefine r.granted;
end;

procedure clear_slot(s : slot_t);
begin
  if slots[s].busy then stale_count[s] := slots[s].data.producer; endif;
  slots[s].busy := false;
  undefine slots[s].id;
  clear_record(slots[s].data);
end;

procedure clear_fetch(f : fetch_t);
begin
  fetches[f].state := F_IDLE;
  undefine fetches[f].id;
  undefine fetches[f].back;
  undefine fetches[f].held;
  undefine fetches[f].retries;
  clear_record(fetches[f].data);
end;

procedure clear_park(p : park_t);
begin
  parks[p].valid := false;
  undefine parks[p].id;
  undefine parks[p].seq;
end;

procedure clear_write(w : write_t);
begin
  writes[w].valid := false;
  undefine writes[w].id;
  undefine writes[w].retries;
  clear_record(writes[w].data);
end;

procedure clear_read_message(f : fetch_t);
begin
  read_bus[f].valid := false;
  undefine read_bus[f].id;
end;

procedure clear_write_message(w : write_t);
begin
  write_bus[w].valid := false;
  undefine write_bus[w].id;
  undefine write_bus[w].landed;
  clear_record(write_bus[w].data);
end;

procedure clear_heads();
begin
  event_head.valid := false;
  undefine event_head.id;
  doorbell_head.valid := false;
  undefine doorbell_head.id;
  undefine doorbell_head.count;
  command_head.valid := false;
  undefine command_head.kind;
  undefine command_head.id;
end;

procedure fresh_record(var r : record_t; lifetime : boolean);
begin
  r.lifetime := lifetime;
  r.version := 0;
  r.producer := 0;
  r.granted := 0;
end;

procedure end_ghost(x : id_t);
begin
  ghost[x].live := false;
  undefine ghost[x].arrived;
  undefine ghost[x].applied;
  undefine ghost[x].dropped;
  undefine ghost[x].producer;
end;

procedure new_ghost(x : id_t; lifetime : boolean);
begin
  ghost[x].live := true;
  ghost[x].lifetime := lifetime;
  ghost[x].arrived := 0;
  ghost[x].applied := 0;
  ghost[x].dropped := 0;
  ghost[x].producer := 0;
end;

-- IDs 0 and 1 on chip, ID 2 in host memory, all live and idle
procedure start();
begin
  for x : id_t do
    slot_state[x] := LIVE;
    recorded[x] := false;
    new_ghost(x, false);
    fresh_record(host[x], false);
  end;
  for s : slot_t do
    slots[s].busy := true;
    slots[s].id := s;
    fresh_record(slots[s].data, false);
    stale_count[s] := 0;
  end;
  for f : fetch_t do clear_fetch(f); clear_read_message(f); end;
  for p : park_t do clear_park(p); end;
  for w : write_t do clear_write(w); clear_write_message(w); end;
  init := false;
  sweep := IDS;
  clear_heads();
  events_left := EVENT_BUDGET;
  doorbells_left := DOORBELL_BUDGET;
  commands_left := COMMAND_BUDGET;
  errors_left := ERROR_BUDGET;
  resets_left := RESET_BUDGET;
end;

-- CONTEXT OPS
procedure apply_event(x : id_t; seq : seq_t);
var s : slot_t;
begin
  s := slot_of(x);
  assert ghost[x].live "event applied to a flow that is not live";
  assert seq = ghost[x].applied "event applied out of arrival order";
  assert slots[s].data.lifetime = ghost[x].lifetime & slots[s].data.version = ghost[x].applied
    "event applied to a stale context";
  slots[s].data.version := slots[s].data.version + 1;
  ghost[x].applied := ghost[x].applied + 1;
end;

procedure park(x : id_t; seq : seq_t);
var p : 0..PARKS;
begin
  p := free_park();
  parks[p].valid := true;
  parks[p].id := x;
  parks[p].seq := seq;
end;

procedure start_fetch(x : id_t; back : boolean);
var f : 0..FETCHES;
begin
  assert ghost[x].live "fetch started for a flow that is not live";
  f := free_fetch();
  fetches[f].state := F_WAIT;
  fetches[f].id := x;
  fetches[f].back := back;
  fetches[f].held := 0;
  fetches[f].retries := 0;
  recorded[x] := false;
end;

-- host failure: mark the ID failed, drop and count its parked events
procedure fail_flow(x : id_t; cancel : boolean);
var f : 0..FETCHES;
begin
  slot_state[x] := FAILED;
  recorded[x] := false;
  if FAILURE_DROPS_PARKED then
    for p : park_t do
      if parks[p].valid & parks[p].id = x then
        ghost[x].dropped := ghost[x].dropped + 1;
        clear_park(p);
      endif;
    end;
  endif;
  f := fetch_of(x);
  if cancel & f != FETCHES then clear_fetch(f); endif;
end;

-- ACCEPT CONDITIONS
-- An event or doorbell that cannot be taken yet holds its stream.
function id_live(x : id_t) : boolean;
begin
  return !TABLE_GATES_FETCH | slot_state[x] = LIVE;
end;

function event_ready(x : id_t) : boolean;
var f : 0..FETCHES;
begin
  if PORTS_WAIT_FOR_SWEEP & init then return false; endif;
  if !id_live(x) then return true; endif;
  f := fetch_of(x);
  if resident(x) & f = FETCHES then return true; endif;
  if resident(x) & !PARK_DURING_REPLAY & fetches[f].state = F_REPLAY then return true; endif;
  if f != FETCHES then return free_park() != PARKS; endif;
  return free_park() != PARKS & free_fetch() != FETCHES & !slot_fetching(slot_of(x));
end;

function doorbell_ready(x : id_t) : boolean;
var f : 0..FETCHES;
begin
  if PORTS_WAIT_FOR_SWEEP & init then return false; endif;
  if !id_live(x) then return true; endif;
  f := fetch_of(x);
  if resident(x) & (f = FETCHES | fetches[f].state = F_REPLAY) then return true; endif;
  if f != FETCHES then return true; endif;
  return free_fetch() != FETCHES & !slot_fetching(slot_of(x));
end;

function command_ready(k : command_t; x : id_t) : boolean;
var s : slot_t;
begin
  if init then return false; endif;
  s := slot_of(x);
  if k = DESTROY then return !DESTROY_WAITS_FOR_FETCH | fetch_of(x) = FETCHES; endif;
  return slot_state[x] != ABSENT
         | (!slots[s].busy & !slot_fetching(s) & (CREATE_WAITS_FOR_WRITE -> !write_pending(x)));
end;

-- a fetch or create for another ID waits for this slot's occupant to leave
function slot_wanted(s : slot_t) : boolean;
begin
  for f : fetch_t do
    if fetches[f].state != F_IDLE & slot_of(fetches[f].id) = s
       & fetches[f].id != slots[s].id then
      return true;
    endif;
  end;
  return command_head.valid & command_head.kind = CREATE & slot_of(command_head.id) = s
         & command_head.id != slots[s].id & slot_state[command_head.id] = ABSENT;
end;

function finished() : boolean;
begin
  if init | event_head.valid | doorbell_head.valid | command_head.valid then return false; endif;
  for f : fetch_t do
    if fetches[f].state != F_IDLE | read_bus[f].valid then return false; endif;
  end;
  for p : park_t do if parks[p].valid then return false; endif; end;
  for w : write_t do
    if writes[w].valid | write_bus[w].valid then return false; endif;
  end;
  for x : id_t do if recorded[x] then return false; endif; end;
  for s : slot_t do
    if slots[s].busy & has_work(slots[s].data) then return false; endif;
  end;
  return true;
end;

-- RULES
startstate "start"
begin
  start();
end;

rule "next run"
  finished()
==>
begin
  start();
end;

-- STREAM INPUTS
-- A beat that cannot be taken yet stays at the head of its stream and holds it.
procedure take_event(x : id_t);
var seq : seq_t;
begin
  if id_live(x) then
    assert ghost[x].live "an ID that is not live passed the ID table";
    seq := ghost[x].arrived;
    ghost[x].arrived := ghost[x].arrived + 1;
    if resident(x) & (fetch_of(x) = FETCHES | !PARK_DURING_REPLAY) then
      apply_event(x, seq);
    else
      if fetch_of(x) = FETCHES then start_fetch(x, false); endif;
      park(x, seq);
    endif;
  endif;
end;

procedure take_doorbell(x : id_t; c : count_t);
var f : 0..FETCHES;
    s : slot_t;
begin
  if id_live(x) then
    assert ghost[x].live "an ID that is not live passed the ID table";
    if c > ghost[x].producer then ghost[x].producer := c; endif;
    f := fetch_of(x);
    s := slot_of(x);
    if resident(x) & (f = FETCHES | fetches[f].state = F_REPLAY) then
      if c > slots[s].data.producer then slots[s].data.producer := c; endif;
    else
      if f = FETCHES then
        start_fetch(x, false);
        f := fetch_of(x);
      endif;
      if !HELD_MERGE_LATEST | c > fetches[f].held then fetches[f].held := c; endif;
    endif;
  endif;
end;

ruleset x : id_t do
  rule "event"
    !event_head.valid & events_left > 0 & (ghost[x].live -> ghost[x].arrived < MAXE)
  ==>
  begin
    events_left := events_left - 1;
    if event_ready(x) then
      take_event(x);
    else
      event_head.valid := true;
      event_head.id := x;
    endif;
  end;
end;

rule "event at head"
  event_head.valid & event_ready(event_head.id)
==>
begin
  take_event(event_head.id);
  event_head.valid := false;
  undefine event_head.id;
end;

ruleset x : id_t; c : 1..MAXDB do
  rule "doorbell"
    !doorbell_head.valid & doorbells_left > 0
  ==>
  begin
    doorbells_left := doorbells_left - 1;
    if doorbell_ready(x) then
      take_doorbell(x, c);
    else
      doorbell_head.valid := true;
      doorbell_head.id := x;
      doorbell_head.count := c;
    endif;
  end;
end;

rule "doorbell at head"
  doorbell_head.valid & doorbell_ready(doorbell_head.id)
==>
begin
  take_doorbell(doorbell_head.id, doorbell_head.count);
  doorbell_head.valid := false;
  undefine doorbell_head.id;
  undefine doorbell_head.count;
end;

-- COMMANDS
procedure run_command(k : command_t; x : id_t);
var s : slot_t;
begin
  s := slot_of(x);
  if k = CREATE & slot_state[x] = ABSENT then
    new_ghost(x, !ghost[x].lifetime);
    slot_state[x] := LIVE;
    slots[s].busy := true;
    slots[s].id := x;
    fresh_record(slots[s].data, ghost[x].lifetime);
  elsif k = DESTROY & slot_state[x] != ABSENT then
    assert ghost[x].arrived = ghost[x].applied + ghost[x].dropped
      "destroy leaves an accepted event neither applied nor counted as dropped";
    if resident(x) then clear_slot(s); endif;
    slot_state[x] := ABSENT;
    recorded[x] := false;
    end_ghost(x);
  endif;
end;

-- commands name the aliasing ID only
ruleset k : command_t do
  rule "command"
    !command_head.valid & commands_left > 0
  ==>
  begin
    commands_left := commands_left - 1;
    if command_ready(k, CHURN_ID) then
      run_command(k, CHURN_ID);
    else
      command_head.valid := true;
      command_head.kind := k;
      command_head.id := CHURN_ID;
    endif;
  end;
end;

rule "command at head"
  command_head.valid & command_ready(command_head.kind, command_head.id)
==>
begin
  run_command(command_head.kind, command_head.id);
  command_head.valid := false;
  undefine command_head.kind;
  undefine command_head.id;
end;

-- GRANT LANE
ruleset s : slot_t do
  rule "grant backlog"
    slots[s].busy & has_work(slots[s].data)
  ==>
  begin
    slots[s].data.granted := slots[s].data.producer;
  end;
end;

-- FETCH
ruleset x : id_t do
  rule "fetch back"
    recorded[x] & !init & fetch_of(x) = FETCHES & free_fetch() != FETCHES
    & !slot_fetching(slot_of(x)) & back_fetches() < BACK_FETCHES
  ==>
  begin
    start_fetch(x, true);
  end;
end;

ruleset f : fetch_t do
  rule "issue read"
    fetches[f].state = F_WAIT & (FETCH_WAITS_FOR_WRITE -> !write_pending(fetches[f].id))
  ==>
  begin
    fetches[f].state := F_READ;
    read_bus[f].valid := true;
    read_bus[f].id := fetches[f].id;
  end;
end;

-- The host returns the record as it is in memory, or an error.
ruleset f : fetch_t; failed : boolean do
  rule "read response"
    read_bus[f].valid & (failed -> errors_left > 0)
  ==>
  var x : id_t;
  begin
    x := read_bus[f].id;
    assert fetches[f].state = F_READ & fetches[f].id = x "read data that no fetch waits for";
    if failed then
      errors_left := errors_left - 1;
      if fetches[f].retries < RETRY_LIMIT then
        fetches[f].retries := fetches[f].retries + 1;
      else
        clear_read_message(f);
        fail_flow(x, true);
      endif;
    else
      clear_read_message(f);
      fetches[f].state := F_DATA;
      fetches[f].data := host[x];
    endif;
  end;

  rule "install"
    fetches[f].state = F_DATA & !slots[slot_of(fetches[f].id)].busy
  ==>
  var x : id_t;
      s : slot_t;
  begin
    x := fetches[f].id;
    s := slot_of(x);
    assert ghost[x].live & slot_state[x] = LIVE "install of a flow that is not live";
    assert fetches[f].data.lifetime = ghost[x].lifetime
           & fetches[f].data.version = ghost[x].applied
      "install of a record older than the last write-back";
    slots[s].busy := true;
    slots[s].id := x;
    slots[s].data := fetches[f].data;

    -- doorbell path: saved count, then the held count if it is ahead
    if RESTORE_BEFORE_HELD then
      slots[s].data.producer := fetches[f].data.producer;
      if fetches[f].held > slots[s].data.producer then
        slots[s].data.producer := fetches[f].held;
      endif;
    else
      slots[s].data.producer := stale_count[s];
      if fetches[f].held > slots[s].data.producer then
        slots[s].data.producer := fetches[f].held;
      endif;
      slots[s].data.producer := fetches[f].data.producer;
    endif;

    if parked(x) > 0 then
      fetches[f].state := F_REPLAY;
      undefine fetches[f].back;
      undefine fetches[f].held;
      undefine fetches[f].retries;
      clear_record(fetches[f].data);
    else
      clear_fetch(f);
    endif;
  end;

  -- oldest parked event of the flow first
  rule "replay"
    fetches[f].state = F_REPLAY
  ==>
  var x : id_t;
      oldest : 0..PARKS;
  begin
    x := fetches[f].id;
    oldest := PARKS;
    for p : park_t do
      if parks[p].valid & parks[p].id = x then
        if oldest = PARKS then
          oldest := p;
        elsif parks[p].seq < parks[oldest].seq then
          oldest := p;
        endif;
      endif;
    end;
    if oldest != PARKS then
      apply_event(x, parks[oldest].seq);
      clear_park(oldest);
    endif;
    if parked(x) = 0 then clear_fetch(f); endif;
  end;
end;

-- EVICT AND WRITE-BACK
-- The evict op reads the context in order behind the flow's earlier ops.
ruleset s : slot_t do
  rule "evict"
    slots[s].busy & !init & slot_wanted(s) & free_write() != WRITES
    & fetch_of(slots[s].id) = FETCHES
  ==>
  var x : id_t;
      w : 0..WRITES;
  begin
    x := slots[s].id;
    w := free_write();
    writes[w].valid := true;
    writes[w].id := x;
    writes[w].data := slots[s].data;
    writes[w].retries := 0;
    write_bus[w].valid := true;
    write_bus[w].id := x;
    write_bus[w].data := slots[s].data;
    write_bus[w].landed := false;
    if RECORD_ON_EVICT & has_work(slots[s].data) then recorded[x] := true; endif;
    clear_slot(s);
  end;
end;

ruleset w : write_t do
  rule "write lands"
    write_bus[w].valid & !write_bus[w].landed
  ==>
  begin
    host[write_bus[w].id] := write_bus[w].data;
    write_bus[w].landed := true;
  end;
end;

-- OKAY only once the write has landed; an error may come with or without it
ruleset w : write_t; failed : boolean do
  rule "write response"
    write_bus[w].valid & (failed -> errors_left > 0) & (!failed -> write_bus[w].landed)
  ==>
  var x : id_t;
  begin
    x := write_bus[w].id;
    assert writes[w].valid & writes[w].id = x "write response that no write-back waits for";
    if failed then
      errors_left := errors_left - 1;
      if !WRITE_KEPT_UNTIL_OKAY then
        clear_write_message(w);
        clear_write(w);
      elsif writes[w].retries < RETRY_LIMIT then
        writes[w].retries := writes[w].retries + 1;
        write_bus[w].landed := false;
      else
        clear_write_message(w);
        clear_write(w);
        if slot_state[x] = LIVE then fail_flow(x, FAILURE_CANCELS_FETCH); endif;
      endif;
    else
      clear_write_message(w);
      clear_write(w);
    endif;
  end;
end;

-- RESET
-- The ID table and the record bitmap are RAMs, so they keep their contents
-- until the sweep clears them. Each write-back in flight lands or not
-- (bit w of landing).
ruleset landing : 0..3 do
  rule "reset"
    resets_left > 0
  ==>
  begin
    resets_left := resets_left - 1;
    for w : write_t do
      if write_bus[w].valid & !write_bus[w].landed & (landing / (w + 1)) % 2 = 1 then
        host[write_bus[w].id] := write_bus[w].data;
      endif;
      clear_write(w);
      if RESET_CLEARS_CHANNELS then clear_write_message(w); endif;
    end;
    for f : fetch_t do
      clear_fetch(f);
      if RESET_CLEARS_CHANNELS then clear_read_message(f); endif;
    end;
    for s : slot_t do clear_slot(s); end;
    for p : park_t do clear_park(p); end;
    for x : id_t do end_ghost(x); end;
    clear_heads();
    init := true;
    sweep := 0;
  end;
end;

rule "init sweep"
  init
==>
begin
  slot_state[sweep] := ABSENT;
  recorded[sweep] := false;
  sweep := sweep + 1;
  if sweep = IDS then init := false; endif;
end;

-- PROPERTIES
-- copies of a live flow that can take or carry its updates
function copies(x : id_t) : 0..SLOTS + WRITES;
var n : 0..SLOTS + WRITES;
begin
  n := 0;
  for s : slot_t do
    if slots[s].busy & slots[s].id = x then n := n + 1; endif;
  end;
  for w : write_t do
    if writes[w].valid & writes[w].id = x then n := n + 1; endif;
  end;
  return n;
end;

function latest(r : record_t; x : id_t) : boolean;
begin
  return r.lifetime = ghost[x].lifetime & r.version = ghost[x].applied;
end;

invariant "exactly one authoritative copy of a live flow, holding its latest data"
  forall x : id_t do
    (ghost[x].live & slot_state[x] = LIVE)
    -> (copies(x) <= 1
        & (copies(x) = 0 -> latest(host[x], x))
        & forall s : slot_t do (slots[s].busy & slots[s].id = x) -> latest(slots[s].data, x) end
        & forall w : write_t do (writes[w].valid & writes[w].id = x) -> latest(writes[w].data, x) end)
  end;

invariant "an installed flow holds its latest producer count"
  forall s : slot_t do
    (slots[s].busy & ghost[slots[s].id].live & slot_state[slots[s].id] = LIVE)
    -> slots[s].data.producer = ghost[slots[s].id].producer
  end;

-- work is backlog in the authoritative copy, or a held doorbell
invariant "a live flow with work off chip is being fetched or is recorded"
  forall x : id_t do
    (ghost[x].live & slot_state[x] = LIVE & !resident(x) & fetch_of(x) = FETCHES
     & ((copies(x) = 0 & has_work(host[x]))
        | exists w : write_t do writes[w].valid & writes[w].id = x & has_work(writes[w].data) end))
    -> recorded[x]
  end;

invariant "a parked event belongs to a flow being fetched"
  forall p : park_t do
    parks[p].valid -> fetch_of(parks[p].id) != FETCHES
  end;

invariant "every accepted event is applied or counted as dropped"
  finished() -> forall x : id_t do
    ghost[x].live -> ghost[x].arrived = ghost[x].applied + ghost[x].dropped
  end;

invariant "nothing is in flight during the init sweep"
  init -> (forall f : fetch_t do fetches[f].state = F_IDLE end
           & forall w : write_t do !writes[w].valid end
           & forall s : slot_t do !slots[s].busy end)
