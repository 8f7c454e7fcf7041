const
  RAYS: 3;
  LINES: 3;
  REGS: 2;
  BEATS: 2;
  LOOKUPS: 2;                     -- lookups per ray before it retires
  MAX_WAYS: 2;
  BUFFERS: 2;                     -- replay line buffers
  RECORDS: 0;                     -- 1: rays also look up instance records as one half
  MOTIONS: 0;                     -- 1: rays also look up motion records as the whole line

type
  ray_t: scalarset(RAYS);
  line_t: scalarset(LINES);
  reg_t: 0..REGS-1;
  beat_t: 0..BEATS-1;
  way_t: 0..MAX_WAYS-1;
  ways_t: 1..MAX_WAYS;
  list_t: 0..RAYS;
  position_t: 0..RAYS-1;
  buffer_t: scalarset(BUFFERS);

  row_t: array [beat_t] of line_t;  -- one beat carries the line it was read from

  ray_state_t: enum { RAY_IDLE, RAY_READY, RAY_WAITING, RAY_PARKED, RAY_HANDOFF, RAY_DONE,
                      RAY_FAILED };
  reg_state_t: enum { REG_FREE, REG_FETCH, REG_QUEUED, REG_WALK };

  ray_rec: record
    state: ray_state_t;
    line: line_t;
    left: 0..LOOKUPS;
    reg: reg_t;
    buffer: buffer_t;             -- delivery still reading its line buffer
    is_record: boolean;           -- asks for one half of the line, as an instance record
    is_motion: boolean;           -- asks for the whole line, as a motion record
    half: beat_t;
  end;

  miss_rec: record
    state: reg_state_t;
    line: line_t;
    is_record: boolean;           -- reads one half and never installs
    is_motion: boolean;           -- reads the whole line and never installs
    half: beat_t;
    beats: 0..BEATS;
    faulted: boolean;
    row: row_t;                   -- fill buffer row
    waiter: array [ray_t] of boolean;
    loaded: boolean;              -- row read into a line buffer
    buffer: buffer_t;
    way: way_t;                   -- installed way, read by later deliveries
  end;

  line_buffer_rec: record
    held: boolean;                -- loaded for a register not yet freed
    row: row_t;
  end;

  burst_rec: record               -- memory side of one ARID
    active: boolean;
    line: line_t;
    sent: 0..BEATS;
  end;

var
  ways: ways_t;
  ray: array [ray_t] of ray_rec;
  miss: array [reg_t] of miss_rec;
  burst: array [reg_t] of burst_rec;
  tag: array [way_t] of line_t;   -- undefined when the way is invalid
  data: array [way_t] of row_t;
  lru: way_t;                     -- next victim of the 2-way tree
  overflow: array [position_t] of ray_t;
  overflow_count: list_t;
  line_buffer: array [buffer_t] of line_buffer_rec;

-- HELPERS

function taking_waiters(m: reg_t): boolean;
begin
  return miss[m].state = REG_FETCH | miss[m].state = REG_QUEUED;
end;

-- A record register is keyed by line and half, a whole-line register by line
-- and by whether it reads a motion record.
function same_key(m: reg_t; r: ray_t): boolean;
begin
  if miss[m].line != ray[r].line | miss[m].is_record != ray[r].is_record |
     miss[m].is_motion != ray[r].is_motion then
    return false;
  end;
  if miss[m].is_record then
    return miss[m].half = ray[r].half;
  end;
  return true;
end;

function bypass(m: reg_t): boolean;
begin
  return miss[m].is_record | miss[m].is_motion;
end;

function tag_match(w: way_t; l: line_t): boolean;
begin
  return w < ways & !isundefined(tag[w]) & tag[w] = l;
end;

function register_busy(): boolean;
begin
  return exists m: reg_t do miss[m].state != REG_FREE endexists;
end;

procedure finish_lookup(r: ray_t);
begin
  if ray[r].left > 0 then
    ray[r].state := RAY_IDLE;
  else
    ray[r].state := RAY_DONE;
  end;
  undefine ray[r].line;
  undefine ray[r].reg;
  undefine ray[r].buffer;
end;

procedure deliver(r: ray_t; row: row_t);
begin
  for b: beat_t do
    if ray[r].is_record then
      if ray[r].half = b then
        assert row[b] = ray[r].line "ray got data of another line";
      end;
    else
      assert row[b] = ray[r].line "ray got data of another line";
    end;
  end;
  undefine ray[r].is_record;
  undefine ray[r].is_motion;
  undefine ray[r].half;
  finish_lookup(r);
end;

procedure touch(w: way_t);
begin
  if ways = 2 then
    lru := 1 - w;
  end;
end;

procedure free_register(m: reg_t);
begin
  miss[m].state := REG_FREE;
  undefine miss[m].line;
  undefine miss[m].is_record;
  undefine miss[m].is_motion;
  undefine miss[m].half;
  undefine miss[m].beats;
  undefine miss[m].faulted;
  undefine miss[m].row;
  for r: ray_t do
    miss[m].waiter[r] := false;
  end;
  miss[m].loaded := false;
  undefine miss[m].buffer;
  undefine miss[m].way;
end;

function walk_active(): boolean;
begin
  return exists m: reg_t do miss[m].state = REG_WALK endexists;
end;

function buffer_read_pending(b: buffer_t): boolean;
begin
  return exists r: ray_t do ray[r].state = RAY_HANDOFF & ray[r].buffer = b endexists;
end;

-- LOOKUP

procedure lookup(r: ray_t);
var
  l: line_t;
  done: boolean;
begin
  l := ray[r].line;
  done := false;

  for w: way_t do
    if !done & tag_match(w, l) then
      touch(w);
      deliver(r, data[w]);
      done := true;
    end;
  end;

  for m: reg_t do
    if !done & taking_waiters(m) then
      if same_key(m, r) then
        miss[m].waiter[r] := true;
        ray[r].state := RAY_WAITING;
        ray[r].reg := m;
        done := true;
      end;
    end;
  end;

  for m: reg_t do
    if !done & miss[m].state = REG_FREE then
      assert !burst[m].active "register reused while beats of its old burst are due";
      miss[m].state := REG_FETCH;
      miss[m].line := l;
      miss[m].is_record := ray[r].is_record;
      miss[m].is_motion := ray[r].is_motion;
      if ray[r].is_record then
        miss[m].half := ray[r].half;
      else
        undefine miss[m].half;
      end;
      miss[m].beats := 0;
      miss[m].faulted := false;
      miss[m].waiter[r] := true;
      burst[m].active := true;
      burst[m].line := l;
      burst[m].sent := 0;
      ray[r].state := RAY_WAITING;
      ray[r].reg := m;
      done := true;
    end;
  end;

  if !done then
    overflow[overflow_count] := r;
    overflow_count := overflow_count + 1;
    ray[r].state := RAY_PARKED;
  end;
end;

-- RAYS

-- A part below BEATS is a record half, BEATS the line and BEATS + 1 the
-- motion record of the line.
ruleset r: ray_t; l: line_t; part: 0..BEATS+1 do
  rule "issue lookup"
    ray[r].state = RAY_IDLE & ray[r].left > 0 & (part >= BEATS | RECORDS = 1) &
    (part <= BEATS | MOTIONS = 1)
  ==>
  begin
    ray[r].line := l;
    ray[r].is_record := part < BEATS;
    ray[r].is_motion := part > BEATS;
    if part < BEATS then
      ray[r].half := part;
    end;
    ray[r].left := ray[r].left - 1;
    lookup(r);
  end;
end;

ruleset r: ray_t do
  rule "reissue after overflow"
    ray[r].state = RAY_READY
  ==>
  begin
    lookup(r);
  end;
end;

rule "release from overflow"
  overflow_count > 0 & exists m: reg_t do miss[m].state = REG_FREE endexists
==>
var
  r: ray_t;
begin
  r := overflow[0];
  assert ray[r].state = RAY_PARKED "overflow list holds a ray that is not parked";
  for i: 0..RAYS-2 do
    if i + 1 < overflow_count then
      overflow[i] := overflow[i + 1];
    end;
  end;
  overflow_count := overflow_count - 1;
  undefine overflow[overflow_count];
  ray[r].state := RAY_READY;
end;

-- AXI READ DATA

ruleset m: reg_t; bad: boolean do
  rule "R beat"
    burst[m].active
  ==>
  begin
    if miss[m].state != REG_FETCH | miss[m].line != burst[m].line then
      error "R beat for a register that does not expect it";
    end;
    if miss[m].is_record then
      miss[m].row[miss[m].half] := burst[m].line;
    else
      miss[m].row[burst[m].sent] := burst[m].line;
    end;
    miss[m].beats := miss[m].beats + 1;
    if bad then
      miss[m].faulted := true;
    end;
    burst[m].sent := burst[m].sent + 1;

    if burst[m].sent = BEATS | miss[m].is_record then
      burst[m].active := false;
      undefine burst[m].line;
      undefine burst[m].sent;
      miss[m].state := REG_QUEUED;
    end;
  end;
end;

-- REPLAY
-- A complete register has its fill-buffer row read into a free line buffer
-- before its walk starts, so the next walk can be loaded while one delivers.
-- One register walks at a time. The first delivery of a whole line installs
-- it and hands the buffer to the pipes later, later deliveries read the
-- installed way, and an error walk ends every waiter. Every delivery of a
-- record register (a half or a motion record) is handed the line buffer, and
-- nothing is installed.

ruleset m: reg_t; b: buffer_t do
  rule "line buffer load"
    miss[m].state = REG_QUEUED & !miss[m].loaded &
    !line_buffer[b].held & !buffer_read_pending(b)
  ==>
  begin
    line_buffer[b].held := true;
    line_buffer[b].row := miss[m].row;
    miss[m].loaded := true;
    miss[m].buffer := b;
  end;
end;

procedure release_register(m: reg_t);
var
  b: buffer_t;
begin
  b := miss[m].buffer;
  line_buffer[b].held := false;
  free_register(m);
end;

ruleset m: reg_t; r: ray_t do
  rule "replay delivery"
    ((miss[m].state = REG_QUEUED & miss[m].loaded & !walk_active()) | miss[m].state = REG_WALK) &
    miss[m].waiter[r]
  ==>
  var
    victim: way_t;
    first: boolean;
  begin
    if ray[r].state != RAY_WAITING | ray[r].reg != m then
      error "replay delivery to a ray that is not waiting on this register";
    end;
    first := miss[m].state = REG_QUEUED;

    -- Install at the first delivery of a whole line only
    if first then
      if !miss[m].faulted & !bypass(m) then
        for w: way_t do
          assert !tag_match(w, miss[m].line) "line installed twice";
        end;
        if ways = 1 then
          victim := 0;
        elsif isundefined(tag[0]) then
          victim := 0;
        elsif isundefined(tag[1]) then
          victim := 1;
        else
          victim := lru;
        end;
        tag[victim] := miss[m].line;
        data[victim] := line_buffer[miss[m].buffer].row;
        touch(victim);
        miss[m].way := victim;
      end;
      miss[m].state := REG_WALK;
    end;

    miss[m].waiter[r] := false;
    if miss[m].faulted then
      ray[r].state := RAY_FAILED;
      undefine ray[r].line;
      undefine ray[r].reg;
      undefine ray[r].left;
      undefine ray[r].is_record;
      undefine ray[r].is_motion;
      undefine ray[r].half;
    elsif first | bypass(m) then
      ray[r].state := RAY_HANDOFF;
      ray[r].buffer := miss[m].buffer;
      undefine ray[r].reg;
    else
      deliver(r, data[miss[m].way]);
    end;

    if !exists x: ray_t do miss[m].waiter[x] endexists then
      release_register(m);
    end;
  end;
end;

ruleset r: ray_t do
  rule "line buffer hand-off"
    ray[r].state = RAY_HANDOFF
  ==>
  begin
    deliver(r, line_buffer[ray[r].buffer].row);
  end;
end;

-- INVALIDATE

rule "invalidate while idle"
  !register_busy() & overflow_count = 0 &
  forall r: ray_t do
    ray[r].state != RAY_WAITING & ray[r].state != RAY_READY & ray[r].state != RAY_HANDOFF
  endforall
==>
begin
  undefine tag;
  undefine data;
  lru := 0;
end;

-- RESET

ruleset w: ways_t do
  startstate "reset"
  begin
    ways := w;
    for r: ray_t do
      ray[r].state := RAY_IDLE;
      ray[r].left := LOOKUPS;
      undefine ray[r].line;
      undefine ray[r].reg;
      undefine ray[r].buffer;
    end;
    for m: reg_t do
      free_register(m);
      burst[m].active := false;
      undefine burst[m].line;
      undefine burst[m].sent;
    end;
    undefine tag;
    undefine data;
    lru := 0;
    undefine overflow;
    overflow_count := 0;
    for b: buffer_t do
      line_buffer[b].held := false;
      undefine line_buffer[b].row;
    end;
  end;
end;

-- INVARIANTS

invariant "a line is installed in one way at most"
  forall a: way_t do forall b: way_t do
    a < b -> !(a < ways & b < ways & !isundefined(tag[a]) & !isundefined(tag[b]) & tag[a] = tag[b])
  endforall endforall;

invariant "one register takes waiters for a key"
  forall a: reg_t do forall b: reg_t do
    a < b & taking_waiters(a) & taking_waiters(b) & miss[a].line = miss[b].line ->
      (miss[a].is_record != miss[b].is_record | miss[a].is_motion != miss[b].is_motion |
       (miss[a].is_record & miss[b].is_record & miss[a].half != miss[b].half))
  endforall endforall;

invariant "a register serves only lookups of its own read shape"
  forall m: reg_t do forall r: ray_t do
    miss[m].waiter[r] ->
      (ray[r].line = miss[m].line & ray[r].is_record = miss[m].is_record &
       ray[r].is_motion = miss[m].is_motion &
       (miss[m].is_record -> ray[r].half = miss[m].half))
  endforall endforall;

invariant "a line is installed or pending as a whole line, never both"
  forall m: reg_t do forall w: way_t do
    (taking_waiters(m) & !bypass(m)) -> !tag_match(w, miss[m].line)
  endforall endforall;

invariant "a waiting ray is on the list of a busy register"
  forall r: ray_t do
    ray[r].state = RAY_WAITING -> (miss[ray[r].reg].state != REG_FREE & miss[ray[r].reg].waiter[r])
  endforall;

invariant "a listed waiter is waiting on that register"
  forall m: reg_t do forall r: ray_t do
    miss[m].waiter[r] -> (ray[r].state = RAY_WAITING & ray[r].reg = m)
  endforall endforall;

invariant "a burst in flight belongs to a fetching register"
  forall m: reg_t do
    burst[m].active -> (miss[m].state = REG_FETCH & miss[m].line = burst[m].line)
  endforall;

invariant "a fetching register has its burst in flight"
  forall m: reg_t do
    miss[m].state = REG_FETCH -> burst[m].active
  endforall;

invariant "a busy register has a waiter"
  forall m: reg_t do
    miss[m].state != REG_FREE -> exists r: ray_t do miss[m].waiter[r] endexists
  endforall;

invariant "parked rays are exactly the overflow list"
  forall r: ray_t do
    (ray[r].state = RAY_PARKED) =
      (exists i: position_t do i < overflow_count & overflow[i] = r endexists)
  endforall;

invariant "a held line buffer belongs to one loaded register"
  forall b: buffer_t do
    line_buffer[b].held =
      (exists m: reg_t do miss[m].state != REG_FREE & miss[m].loaded & miss[m].buffer = b endexists)
  endforall;

invariant "a walking register is loaded"
  forall m: reg_t do
    miss[m].state = REG_WALK -> miss[m].loaded
  endforall;

liveness "every ray completes"
  forall r: ray_t do ray[r].state = RAY_DONE | ray[r].state = RAY_FAILED endforall;
