const
  RAYS: 3;
  LINES: 2;
  REGS: 2;
  BEATS: 2;
  LOOKUPS: 2;
  MAX_WAYS: 2;
  STEAL_WAIT: 4;                  -- unstalled cycles a delivery waits before it holds S1
  RECORDS: 0;                     -- 1: rays also look up instance records as one half
  WHOLES: 1;                      -- 0: rays look up records only
  MOTIONS: 0;                     -- 1: rays also look up motion records as the whole line
  COMPLETION: 1;                  -- 0: the completion property holds trivially

type
  ray_t: scalarset(RAYS);
  line_t: scalarset(LINES);
  reg_t: 0..REGS-1;
  beat_choice_t: 0..REGS;         -- REGS means no beat
  beat_t: 0..BEATS-1;
  way_t: 0..MAX_WAYS-1;
  ways_t: 1..MAX_WAYS;
  buffer_t: 0..1;
  count_t: 0..RAYS;
  position_t: 0..RAYS-1;
  part_t: 0..BEATS+1;             -- BEATS: the line, BEATS + 1: its motion record, else a record half

  row_t: array [beat_t] of line_t;
  column_mask_t: array [beat_t] of boolean;

  ray_state_t: enum { RAY_IDLE, RAY_PIPE, RAY_WAITING, RAY_PARKED, RAY_DONE, RAY_FAILED };
  -- TAKEN: the walk or the pending walk holds the register, which still
  -- matches in the CAM until its first delivery is selected (WALKING).
  reg_state_t: enum { REG_FREE, REG_FETCH, REG_QUEUED, REG_TAKEN, REG_WALKING };
  append_kind_t: enum { APPEND_LIST, APPEND_ALLOC, APPEND_OVERFLOW };
  s2_kind_t: enum { S2_NONE, S2_HIT, S2_REPLAY };

  ray_rec: record
    state: ray_state_t;
    line: line_t;
    is_record: boolean;           -- one half of the line, as an instance record
    is_motion: boolean;           -- the whole line, as a motion record
    half: beat_t;
    left: 0..LOOKUPS;
  end;

  miss_rec: record
    state: reg_state_t;
    line: line_t;
    is_record: boolean;           -- reads one half, delivers from the line buffer, never installs
    is_motion: boolean;           -- reads the whole line, delivers from the line buffer, never installs
    half: beat_t;
    faulted: boolean;
    row: row_t;                   -- fill buffer row
    waiters: array [position_t] of ray_t;   -- head first
    count: count_t;
  end;

  burst_rec: record
    active: boolean;
    line: line_t;
    sent: 0..BEATS;
  end;

  s1_rec: record
    valid: boolean;
    ray: ray_t;
    line: line_t;
  end;

  append_rec: record
    valid: boolean;
    kind: append_kind_t;
    ray: ray_t;
    reg: reg_t;
  end;

  s2_rec: record
    kind: s2_kind_t;
    ray: ray_t;
    line: line_t;
    way: way_t;                   -- hit way
    first: boolean;
    bypass: boolean;              -- record delivery, served from the line buffer
    failed: boolean;
    buffer: buffer_t;
  end;

  s3_rec: record                  -- deliveries from a line buffer read it here
    valid: boolean;
    ray: ray_t;
    buffer: buffer_t;
  end;

  walk_rec: record
    valid: boolean;
    reg: reg_t;
    line: line_t;
    first: boolean;
    bypass: boolean;
    failed: boolean;
    wait: 0..STEAL_WAIT;
  end;

  pending_rec: record
    valid: boolean;
    reg: reg_t;
  end;

  landing_rec: record
    column: column_mask_t;
    value: row_t;
    buffer: buffer_t;
  end;

var
  ways: ways_t;
  ray: array [ray_t] of ray_rec;
  miss: array [reg_t] of miss_rec;
  burst: array [reg_t] of burst_rec;
  tag: array [way_t] of line_t;
  data: array [way_t] of row_t;
  lru: way_t;
  s1: s1_rec;
  append: append_rec;
  s2: s2_rec;
  s3: s3_rec;
  walk: walk_rec;
  walk_buffer: buffer_t;
  walk_way: way_t;
  pending: pending_rec;
  issued: column_mask_t;
  landing: landing_rec;
  line_buffer: array [buffer_t] of row_t;
  overflow: array [position_t] of ray_t;
  overflow_count: count_t;

-- HELPERS

function tag_match(w: way_t; l: line_t): boolean;
begin
  return w < ways & !isundefined(tag[w]) & tag[w] = l;
end;

-- A record register is keyed by line and half, a whole-line register by line
-- and by whether it reads a motion record.
function cam_match(m: reg_t; r: ray_t): boolean;
begin
  if !(miss[m].state = REG_FETCH | miss[m].state = REG_QUEUED | miss[m].state = REG_TAKEN) then
    return false;
  end;
  if miss[m].line != ray[r].line | miss[m].is_record != ray[r].is_record |
     miss[m].is_motion != ray[r].is_motion then
    return false;
  end;
  if miss[m].is_record then
    return miss[m].half = ray[r].half;
  end;
  return true;
end;

function beat_column(m: reg_t): beat_t;
begin
  if miss[m].is_record then
    return miss[m].half;
  end;
  return burst[m].sent;
end;

function all_issued(): boolean;
begin
  return forall c: beat_t do issued[c] endforall;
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
  undefine miss[m].faulted;
  undefine miss[m].is_record;
  undefine miss[m].is_motion;
  undefine miss[m].half;
  undefine miss[m].row;
  undefine miss[m].waiters;
  miss[m].count := 0;
end;

procedure complete(r: ray_t; row: row_t);
begin
  assert ray[r].state = RAY_PIPE "completion of a ray that is not in the pipe";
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
  if ray[r].left > 0 then
    ray[r].state := RAY_IDLE;
  else
    ray[r].state := RAY_DONE;
  end;
  undefine ray[r].line;
end;

procedure fail(r: ray_t);
begin
  assert ray[r].state = RAY_PIPE "failure of a ray that is not in the pipe";
  ray[r].state := RAY_FAILED;
  undefine ray[r].line;
  undefine ray[r].is_record;
  undefine ray[r].is_motion;
  undefine ray[r].half;
  undefine ray[r].left;
end;

-- CLOCK
-- One rule firing is one clock edge. The inputs are the scheduler pick and
-- the line a fresh ray asks for, one R beat with OKAY or an error, whether S2
-- is refused (no pipe credit or an error hand-off held at S3), and which
-- complete register the replay start takes when several are queued.

procedure clock(take: boolean; var pick: ray_t; var l: line_t; part: part_t;
                beat: beat_choice_t; bad: boolean; stall: boolean; choice: reg_t);
var
  s2_go: boolean;
  advance: boolean;
  install: boolean;
  victim: way_t;
  start_valid: boolean;
  data_busy: boolean;
  start_walk: boolean;
  start_pending: boolean;
  start_take: boolean;
  deliver_valid: boolean;
  same_line: boolean;
  urgent: boolean;
  hit: boolean;
  hit_way: way_t;
  s1_to_s2: boolean;
  s1_fire: boolean;
  deliver_take: boolean;
  s1_load: boolean;
  cam_hit: boolean;
  cam_reg: reg_t;
  free_count: count_t;
  free_index: reg_t;
  release_ok: boolean;
  overflow_take: boolean;
  pick_fire: boolean;
  list_append: boolean;
  append_here: boolean;
  walk_last: boolean;
  walk_end: boolean;
  walk_load: boolean;
  head: ray_t;
  fill_row: reg_t;
  want: column_mask_t;
  read: column_mask_t;
  read_buffer: buffer_t;
  read_value: row_t;
  column: beat_t;
  next_s1: s1_rec;
  next_append: append_rec;
  next_s2: s2_rec;
  next_s3: s3_rec;
  next_walk: walk_rec;
  next_pending: pending_rec;
  new_reg: reg_t;
  released: ray_t;
begin
  -- Combinational decisions, all from the state at the start of the cycle

  s2_go := s2.kind != S2_NONE & !stall;
  advance := s2.kind = S2_NONE | s2_go;
  install := s2_go & s2.kind = S2_REPLAY & s2.first & !s2.bypass & !s2.failed;
  if ways = 1 then
    victim := 0;
  elsif isundefined(tag[0]) then
    victim := 0;
  elsif isundefined(tag[1]) then
    victim := 1;
  else
    victim := lru;
  end;

  start_valid := exists m: reg_t do miss[m].state = REG_QUEUED endexists;
  data_busy := s2.kind = S2_REPLAY & (s2.first | s2.bypass) & !s2.failed & !s2_go;
  start_walk := !walk.valid & !pending.valid & start_valid & !data_busy;
  start_pending := walk.valid & !pending.valid & start_valid & !data_busy;
  if start_pending & walk.first then
    start_pending := all_issued();
  end;
  start_take := start_walk | start_pending;

  deliver_valid := false;
  same_line := false;
  if walk.valid then
    deliver_valid := !walk.first | walk.failed | pending.valid;
    if !deliver_valid then
      deliver_valid := all_issued();
    end;
    same_line := walk.first & s1.valid;
    if same_line then
      same_line := s1.line = walk.line;
    end;
  end;
  urgent := false;
  if deliver_valid then
    urgent := walk.wait = STEAL_WAIT | same_line;
  end;

  -- S1 tags against the install at S2 in this cycle
  hit := false;
  undefine hit_way;
  cam_hit := false;
  undefine cam_reg;
  if s1.valid then
    for w: way_t do
      if tag_match(w, s1.line) then
        hit := true;
        hit_way := w;
      end;
    end;
    if hit & install then
      if hit_way = victim then
        hit := false;
      end;
    end;
    if install then
      if s2.line = s1.line then
        assert !hit "line hit in the tags while it is being installed";
        hit := true;
        hit_way := victim;
      end;
    end;
    for m: reg_t do
      if cam_match(m, s1.ray) then
        assert !cam_hit "two miss registers match one line";
        cam_hit := true;
        cam_reg := m;
      end;
    end;
    -- A record of either kind can be pending while its line is installed as
    -- a node line. The tags win, so only a node lookup must not see both.
    if !ray[s1.ray].is_record & !ray[s1.ray].is_motion then
      assert !(hit & cam_hit) "line seen both in the tags and in a miss register";
    end;
  end;
  s1_to_s2 := s1.valid & hit;

  -- A miss needs no S2 slot and goes to the append stage beside an urgent
  -- delivery, unless it asks for the line whose first delivery is offered.
  s1_fire := advance & s1.valid & !(urgent & (s1_to_s2 | same_line));
  deliver_take := advance & deliver_valid & (urgent | !s1_to_s2);
  s1_load := advance & (!s1.valid | !urgent);

  free_count := 0;
  undefine free_index;
  for m: reg_t do
    if miss[m].state = REG_FREE then
      if free_count = 0 then
        free_index := m;
      end;
      free_count := free_count + 1;
    end;
  end;
  release_ok := free_count > 1 | (free_count != 0 & !s1.valid);
  overflow_take := s1_load & overflow_count > 0 & release_ok;
  pick_fire := take & s1_load & !(overflow_count > 0 & free_count > 0);

  -- Walk selection, with the append of this cycle forwarded
  list_append := append.valid & append.kind != APPEND_OVERFLOW;
  append_here := false;
  walk_last := false;
  undefine head;
  if walk.valid then
    append_here := list_append & append.kind = APPEND_LIST & append.reg = walk.reg;
    if deliver_valid then
      assert miss[walk.reg].count > 0 | append_here "walk with no waiter";
      walk_last := miss[walk.reg].count = 1 & !append_here;
      if miss[walk.reg].count > 0 then
        head := miss[walk.reg].waiters[0];
      else
        head := append.ray;
      end;
    end;
  end;
  walk_end := deliver_take & walk_last;
  walk_load := pending.valid & (!walk.valid | walk_end);

  -- Fill buffer row read
  if start_take then
    fill_row := choice;
  elsif pending.valid then
    fill_row := pending.reg;
  elsif walk.valid then
    fill_row := walk.reg;
  else
    undefine fill_row;
  end;
  for c: beat_t do
    if start_take then
      want[c] := true;
    elsif pending.valid | (walk.valid & walk.first) then
      want[c] := !issued[c];
    else
      want[c] := false;
    end;
  end;
  undefine column;
  if beat != REGS then
    column := beat_column(beat);
  end;
  undefine read_value;
  for c: beat_t do
    read[c] := want[c];
    if beat != REGS then
      if column = c then
        read[c] := false;
      end;
    end;
    -- A half read leaves the other column as it was, possibly never
    -- written. It is copied as undefined, so only a read of it is an error.
    if read[c] then
      if isundefined(miss[fill_row].row[c]) then
        undefine read_value[c];
      else
        read_value[c] := miss[fill_row].row[c];
      end;
    end;
  end;
  if start_take | pending.valid then
    read_buffer := 1 - walk_buffer;
  else
    read_buffer := walk_buffer;
  end;

  -- Edge: S3 hand-off of a first delivery, before this edge's buffer write
  if s3.valid then
    complete(s3.ray, line_buffer[s3.buffer]);
  end;
  next_s3.valid := false;
  undefine next_s3.ray;
  undefine next_s3.buffer;

  -- Edge: S2, the data RAM read, or the install of a first delivery
  if s2_go then
    if s2.kind = S2_HIT then
      complete(s2.ray, data[s2.way]);
    elsif s2.failed then
      fail(s2.ray);
    elsif s2.bypass then
      next_s3.valid := true;
      next_s3.ray := s2.ray;
      next_s3.buffer := s2.buffer;
    elsif s2.first then
      tag[victim] := s2.line;
      data[victim] := line_buffer[s2.buffer];
      touch(victim);
      walk_way := victim;
      next_s3.valid := true;
      next_s3.ray := s2.ray;
      next_s3.buffer := s2.buffer;
    else
      complete(s2.ray, data[walk_way]);
    end;
  end;
  if s1_fire & hit then
    touch(hit_way);
  end;

  -- Edge: append stage
  if append.valid then
    assert ray[append.ray].state = RAY_PIPE "append of a ray that is not in the pipe";
    if append.kind = APPEND_OVERFLOW then
      overflow[overflow_count] := append.ray;
      overflow_count := overflow_count + 1;
      ray[append.ray].state := RAY_PARKED;
    else
      if miss[append.reg].state = REG_FREE then
        error "waiter appended to a free miss register";
      end;
      if walk.valid & !walk.first & walk.reg = append.reg then
        error "waiter appended after the first delivery";
      end;
      miss[append.reg].waiters[miss[append.reg].count] := append.ray;
      miss[append.reg].count := miss[append.reg].count + 1;
      ray[append.ray].state := RAY_WAITING;
    end;
  end;

  -- Edge: replay delivery into S2
  next_s2 := s2;
  if advance then
    next_s2.kind := S2_NONE;
    undefine next_s2.ray;
    undefine next_s2.line;
    undefine next_s2.way;
    undefine next_s2.first;
    undefine next_s2.bypass;
    undefine next_s2.failed;
    undefine next_s2.buffer;
  end;
  if deliver_take then
    assert ray[head].state = RAY_WAITING "replay delivery to a ray that is not waiting";
    assert miss[walk.reg].waiters[0] = head "replay delivery out of list order";
    ray[head].state := RAY_PIPE;
    next_s2.kind := S2_REPLAY;
    next_s2.ray := head;
    next_s2.line := walk.line;
    next_s2.first := walk.first;
    next_s2.bypass := walk.bypass;
    next_s2.failed := walk.failed;
    if !walk.failed & (walk.first | walk.bypass) then
      next_s2.buffer := walk_buffer;
    else
      undefine next_s2.buffer;
    end;
    for i: position_t do
      if i + 1 < miss[walk.reg].count then
        miss[walk.reg].waiters[i] := miss[walk.reg].waiters[i + 1];
      end;
    end;
    miss[walk.reg].count := miss[walk.reg].count - 1;
    undefine miss[walk.reg].waiters[miss[walk.reg].count];
    if walk.first then
      miss[walk.reg].state := REG_WALKING;
    end;
    if walk_last then
      assert !burst[walk.reg].active "register freed while beats of its burst are due";
      free_register(walk.reg);
    end;
  end;

  -- Edge: S1 to S2 or to the append stage, and allocation
  next_append.valid := false;
  undefine next_append.kind;
  undefine next_append.ray;
  undefine next_append.reg;
  if s1_fire then
    if hit then
      next_s2.kind := S2_HIT;
      next_s2.ray := s1.ray;
      next_s2.line := s1.line;
      next_s2.way := hit_way;
      undefine next_s2.first;
      undefine next_s2.bypass;
      undefine next_s2.failed;
      undefine next_s2.buffer;
    else
      next_append.valid := true;
      next_append.ray := s1.ray;
      if cam_hit then
        next_append.kind := APPEND_LIST;
        next_append.reg := cam_reg;
      elsif free_count > 0 then
        new_reg := free_index;
        assert !burst[new_reg].active "register reused while beats of its old burst are due";
        miss[new_reg].state := REG_FETCH;
        miss[new_reg].line := s1.line;
        miss[new_reg].faulted := false;
        undefine miss[new_reg].row;
        miss[new_reg].is_record := ray[s1.ray].is_record;
        miss[new_reg].is_motion := ray[s1.ray].is_motion;
        if ray[s1.ray].is_record then
          miss[new_reg].half := ray[s1.ray].half;
        else
          undefine miss[new_reg].half;
        end;
        burst[new_reg].active := true;
        burst[new_reg].line := s1.line;
        burst[new_reg].sent := 0;
        next_append.kind := APPEND_ALLOC;
        next_append.reg := new_reg;
      else
        next_append.kind := APPEND_OVERFLOW;
      end;
    end;
  end;

  -- Edge: S1 load, released rays ahead of picks
  next_s1 := s1;
  if s1_load then
    next_s1.valid := false;
    undefine next_s1.ray;
    undefine next_s1.line;
    if overflow_take then
      released := overflow[0];
      assert ray[released].state = RAY_PARKED "overflow list holds a ray that is not parked";
      for i: position_t do
        if i + 1 < overflow_count then
          overflow[i] := overflow[i + 1];
        end;
      end;
      overflow_count := overflow_count - 1;
      undefine overflow[overflow_count];
      ray[released].state := RAY_PIPE;
      next_s1.valid := true;
      next_s1.ray := released;
      next_s1.line := ray[released].line;
    elsif pick_fire then
      ray[pick].line := l;
      ray[pick].is_record := part < BEATS;
      ray[pick].is_motion := part > BEATS;
      if part < BEATS then
        ray[pick].half := part;
      end;
      ray[pick].left := ray[pick].left - 1;
      ray[pick].state := RAY_PIPE;
      next_s1.valid := true;
      next_s1.ray := pick;
      next_s1.line := l;
    end;
  elsif s1_fire then
    next_s1.valid := false;
    undefine next_s1.ray;
    undefine next_s1.line;
  end;

  -- Edge: walk, pending walk and their row reads
  next_walk := walk;
  next_pending := pending;
  if start_walk | walk_load then
    next_walk.valid := true;
    next_walk.first := true;
    next_walk.wait := 0;
    if start_walk then
      next_walk.reg := choice;
    else
      next_walk.reg := pending.reg;
    end;
    next_walk.line := miss[next_walk.reg].line;
    next_walk.failed := miss[next_walk.reg].faulted;
    next_walk.bypass := miss[next_walk.reg].is_record | miss[next_walk.reg].is_motion;
    walk_buffer := 1 - walk_buffer;
  elsif deliver_take then
    next_walk.first := false;
    next_walk.wait := 0;
    if walk_last then
      next_walk.valid := false;
      undefine next_walk.reg;
      undefine next_walk.line;
      undefine next_walk.first;
      undefine next_walk.bypass;
      undefine next_walk.failed;
      undefine next_walk.wait;
    end;
  elsif deliver_valid & advance & walk.wait != STEAL_WAIT then
    next_walk.wait := walk.wait + 1;
  end;
  if start_pending then
    next_pending.valid := true;
    next_pending.reg := choice;
  elsif walk_load then
    next_pending.valid := false;
    undefine next_pending.reg;
  end;
  if start_take then
    assert miss[choice].state = REG_QUEUED "replay start of a register that is not complete";
    miss[choice].state := REG_TAKEN;
  end;

  -- Line buffer write of the columns read in the cycle before
  for c: beat_t do
    if !isundefined(landing.column[c]) then
      if landing.column[c] then
        if isundefined(landing.value[c]) then
          undefine line_buffer[landing.buffer][c];
        else
          line_buffer[landing.buffer][c] := landing.value[c];
        end;
      end;
    end;
  end;
  if exists c: beat_t do read[c] endexists then
    landing.column := read;
    landing.value := read_value;
    landing.buffer := read_buffer;
  else
    undefine landing;
  end;
  for c: beat_t do
    if start_take then
      issued[c] := read[c];
    elsif !isundefined(issued[c]) then
      issued[c] := issued[c] | read[c];
    else
      issued[c] := read[c];
    end;
  end;
  if !next_pending.valid & !(next_walk.valid & next_walk.first) then
    undefine issued;
  end;

  -- Edge: R beat into the fill buffer
  if beat != REGS then
    if miss[beat].state != REG_FETCH | miss[beat].line != burst[beat].line then
      error "R beat for a register that does not expect it";
    end;
    miss[beat].row[column] := burst[beat].line;
    if bad then
      miss[beat].faulted := true;
    end;
    burst[beat].sent := burst[beat].sent + 1;
    if burst[beat].sent = BEATS | miss[beat].is_record then
      burst[beat].active := false;
      undefine burst[beat].line;
      undefine burst[beat].sent;
      miss[beat].state := REG_QUEUED;
    end;
  end;

  s1 := next_s1;
  append := next_append;
  s2 := next_s2;
  s3 := next_s3;
  walk := next_walk;
  pending := next_pending;
end;

function clock_inputs_ok(beat: beat_choice_t; bad: boolean; stall: boolean; choice: reg_t): boolean;
begin
  return (beat = REGS | burst[beat].active) &
         (beat != REGS | !bad) &
         (!stall | s2.kind != S2_NONE) &
         (miss[choice].state = REG_QUEUED |
          (choice = 0 & !exists m: reg_t do miss[m].state = REG_QUEUED endexists));
end;

ruleset pick: ray_t; l: line_t; part: part_t; beat: beat_choice_t; bad: boolean; stall: boolean;
        choice: reg_t do
  rule "clock with a pick"
    ray[pick].state = RAY_IDLE & ray[pick].left > 0 & (part >= BEATS | RECORDS = 1) &
    (part != BEATS | WHOLES = 1) & (part <= BEATS | MOTIONS = 1) &
    clock_inputs_ok(beat, bad, stall, choice)
  ==>
  var
    asked: ray_t;
    asked_line: line_t;
  begin
    asked := pick;
    asked_line := l;
    clock(true, asked, asked_line, part, beat, bad, stall, choice);
  end;
end;

ruleset beat: beat_choice_t; bad: boolean; stall: boolean; choice: reg_t do
  rule "clock"
    clock_inputs_ok(beat, bad, stall, choice)
  ==>
  var
    nobody: ray_t;
    no_line: line_t;
  begin
    undefine nobody;
    undefine no_line;
    clock(false, nobody, no_line, BEATS, beat, bad, stall, choice);
  end;
end;

-- INVALIDATE

rule "invalidate while idle"
  !s1.valid & !append.valid & s2.kind = S2_NONE & !s3.valid & !walk.valid & !pending.valid &
  overflow_count = 0 &
  forall m: reg_t do miss[m].state = REG_FREE endforall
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
    s1.valid := false;
    undefine s1.ray;
    undefine s1.line;
    append.valid := false;
    undefine append.kind;
    undefine append.ray;
    undefine append.reg;
    s2.kind := S2_NONE;
    undefine s2.ray;
    undefine s2.line;
    undefine s2.way;
    undefine s2.first;
    undefine s2.bypass;
    undefine s2.failed;
    undefine s2.buffer;
    s3.valid := false;
    undefine s3.ray;
    undefine s3.buffer;
    walk.valid := false;
    undefine walk.reg;
    undefine walk.line;
    undefine walk.first;
    undefine walk.bypass;
    undefine walk.failed;
    undefine walk.wait;
    walk_buffer := 0;
    undefine walk_way;
    pending.valid := false;
    undefine pending.reg;
    undefine issued;
    undefine landing;
    undefine line_buffer;
    undefine overflow;
    overflow_count := 0;
  end;
end;

-- INVARIANTS

invariant "a line is installed in one way at most"
  forall a: way_t do forall b: way_t do
    a < b -> !(b < ways & !isundefined(tag[a]) & !isundefined(tag[b]) & tag[a] = tag[b])
  endforall endforall;

invariant "one register takes waiters for a key"
  forall a: reg_t do forall b: reg_t do
    a < b & miss[a].state != REG_FREE & miss[b].state != REG_FREE &
    miss[a].state != REG_WALKING & miss[b].state != REG_WALKING & miss[a].line = miss[b].line ->
      (miss[a].is_record != miss[b].is_record | miss[a].is_motion != miss[b].is_motion |
       (miss[a].is_record & miss[b].is_record & miss[a].half != miss[b].half))
  endforall endforall;

invariant "a line is installed or pending as a whole line, never both"
  forall m: reg_t do forall w: way_t do
    (miss[m].state != REG_FREE & miss[m].state != REG_WALKING & !miss[m].is_record &
     !miss[m].is_motion) ->
      !tag_match(w, miss[m].line)
  endforall endforall;

invariant "a waiting ray is on exactly one list once"
  forall r: ray_t do
    (ray[r].state = RAY_WAITING) =
      (exists m: reg_t do exists i: position_t do
         i < miss[m].count & miss[m].waiters[i] = r endexists endexists)
  endforall;

invariant "a register serves only lookups of its own read shape"
  forall m: reg_t do forall i: position_t do
    i < miss[m].count ->
      (ray[miss[m].waiters[i]].line = miss[m].line &
       ray[miss[m].waiters[i]].is_record = miss[m].is_record &
       ray[miss[m].waiters[i]].is_motion = miss[m].is_motion &
       (miss[m].is_record -> ray[miss[m].waiters[i]].half = miss[m].half))
  endforall endforall;

invariant "a ray appears on one waiter list at most once"
  forall m: reg_t do forall i: position_t do forall j: position_t do
    i < j & j < miss[m].count -> miss[m].waiters[i] != miss[m].waiters[j]
  endforall endforall endforall;

invariant "a ray in the pipe is in exactly one stage"
  forall r: ray_t do
    (ray[r].state = RAY_PIPE) =
      ((s1.valid & s1.ray = r) | (append.valid & append.ray = r) |
       (s2.kind != S2_NONE & s2.ray = r) | (s3.valid & s3.ray = r))
  endforall;

invariant "parked rays are exactly the overflow list"
  forall r: ray_t do
    (ray[r].state = RAY_PARKED) =
      (exists i: position_t do i < overflow_count & overflow[i] = r endexists)
  endforall;

invariant "a burst in flight belongs to a fetching register"
  forall m: reg_t do
    burst[m].active = (miss[m].state = REG_FETCH) &
    (burst[m].active -> miss[m].line = burst[m].line)
  endforall;

invariant "taken registers are exactly the walk and the pending walk"
  forall m: reg_t do
    (miss[m].state = REG_TAKEN | miss[m].state = REG_WALKING) =
      ((walk.valid & walk.reg = m) | (pending.valid & pending.reg = m))
  endforall;

invariant "the pending walk has not started delivering"
  pending.valid -> (miss[pending.reg].state = REG_TAKEN & !(walk.valid & walk.reg = pending.reg));

invariant "a walking register is the walk"
  forall m: reg_t do
    miss[m].state = REG_WALKING -> (walk.valid & walk.reg = m & !walk.first)
  endforall;

liveness "every ray completes"
  COMPLETION = 0 |
  forall r: ray_t do ray[r].state = RAY_DONE | ray[r].state = RAY_FAILED endforall;
