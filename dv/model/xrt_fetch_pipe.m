const
  RAYS: 3;
  LINES: 2;
  REGS: 2;
  BEATS: 2;
  LOOKUPS: 2;
  MAX_WAYS: 2;
  STEAL_WAIT: 4;                  -- cycles a replay waits before it steals a pick

type
  ray_t: 0..RAYS-1;
  pick_t: 0..RAYS;                -- RAYS means no pick
  line_t: 0..LINES-1;
  reg_t: 0..REGS-1;
  beat_choice_t: 0..REGS;         -- REGS means no beat
  beat_t: 0..BEATS-1;
  way_t: 0..MAX_WAYS-1;
  ways_t: 1..MAX_WAYS;
  count_t: 0..RAYS;

  row_t: array [beat_t] of line_t;

  ray_state_t: enum { RAY_IDLE, RAY_READY, RAY_PIPE, RAY_WAITING, RAY_PARKED, RAY_DONE, RAY_FAILED };
  reg_state_t: enum { REG_FREE, REG_FETCH, REG_QUEUED, REG_WALK };
  s2_kind_t: enum { S2_NONE, S2_HIT, S2_APPEND, S2_PARK };

  ray_rec: record
    state: ray_state_t;
    line: line_t;
    left: 0..LOOKUPS;
  end;

  miss_rec: record
    state: reg_state_t;
    line: line_t;
    beats: 0..BEATS;
    faulted: boolean;
    row: row_t;
    waiters: array [count_t] of ray_t;   -- head first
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

  s2_rec: record
    kind: s2_kind_t;
    ray: ray_t;
    line: line_t;
    way: way_t;
    reg: reg_t;
  end;

  replay_rec: record
    valid: boolean;
    reg: reg_t;
    row: row_t;
    wait: 0..STEAL_WAIT;
    stolen: boolean;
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
  s2: s2_rec;
  replay: replay_rec;
  replay_queue: array [reg_t] of reg_t;
  queue_count: 0..REGS;
  overflow: array [ray_t] of ray_t;
  overflow_count: count_t;

-- HELPERS

function tag_match(w: way_t; l: line_t): boolean;
begin
  return w < ways & !isundefined(tag[w]) & tag[w] = l;
end;

function taking_waiters(m: reg_t): boolean;
begin
  return miss[m].state = REG_FETCH | miss[m].state = REG_QUEUED;
end;

procedure touch(w: way_t);
begin
  if ways = 2 then
    lru := 1 - w;
  end;
end;

procedure clear_s1();
begin
  s1.valid := false;
  undefine s1.ray;
  undefine s1.line;
end;

procedure clear_s2();
begin
  s2.kind := S2_NONE;
  undefine s2.ray;
  undefine s2.line;
  undefine s2.way;
  undefine s2.reg;
end;

procedure clear_replay();
begin
  replay.valid := false;
  undefine replay.reg;
  undefine replay.row;
  undefine replay.wait;
  undefine replay.stolen;
end;

procedure free_register(m: reg_t);
begin
  miss[m].state := REG_FREE;
  undefine miss[m].line;
  undefine miss[m].beats;
  undefine miss[m].faulted;
  undefine miss[m].row;
  undefine miss[m].waiters;
  miss[m].count := 0;
end;

procedure complete(r: ray_t; row: row_t);
begin
  for b: beat_t do
    assert row[b] = ray[r].line "ray got data of another line";
  end;
  if ray[r].left > 0 then
    ray[r].state := RAY_IDLE;
  else
    ray[r].state := RAY_DONE;
  end;
  undefine ray[r].line;
end;

procedure fail(r: ray_t);
begin
  ray[r].state := RAY_FAILED;
  undefine ray[r].line;
  undefine ray[r].left;
end;

-- CLOCK
-- One rule firing is one clock edge. The inputs are the scheduler pick, the
-- line a fresh ray asks for, one R beat and whether S3 refuses its hand-off.

ruleset pick: pick_t; l: line_t; beat: beat_choice_t; bad: boolean; stall: boolean do
  rule "clock"
    (pick = RAYS | ray[pick].state = RAY_IDLE | ray[pick].state = RAY_READY) &
    (pick = RAYS | ray[pick].state = RAY_IDLE | l = 0) &
    (pick != RAYS | l = 0) &
    (beat = REGS | burst[beat].active) &
    (beat != REGS | !bad) &
    (!stall | pick = RAYS)
  ==>
  var
    install: boolean;
    install_way: way_t;
    install_line: line_t;
    install_row: row_t;
    first_delivery: boolean;
    delivered_reg: reg_t;
    hit: boolean;
    hit_way: way_t;
    matched: boolean;
    match_reg: reg_t;
    allocated: boolean;
    head: ray_t;
    steal: boolean;
    next_s1: s1_rec;
    next_s2: s2_rec;
    released: boolean;
    register_free: boolean;
    load_replay: boolean;
    start: array [reg_t] of miss_rec;    -- miss registers as S1 sees them
  begin
    start := miss;
    install := false;
    first_delivery := false;
    undefine install_way;
    undefine install_line;
    undefine install_row;
    undefine delivered_reg;
    steal := false;
    register_free := exists m: reg_t do miss[m].state = REG_FREE endexists;
    load_replay := !replay.valid & queue_count > 0;
    next_s1 := s1;
    next_s2 := s2;

    if !stall then

      -- S2 hit: data RAM read
      if s2.kind = S2_HIT then
        assert ray[s2.ray].state = RAY_PIPE "S2 hit for a ray that is not in the pipe";
        complete(s2.ray, data[s2.way]);
      end;

      -- S2 waiter append
      if s2.kind = S2_APPEND then
        if miss[s2.reg].state = REG_FREE then
          error "waiter appended to a free miss register";
        end;
        assert ray[s2.ray].state = RAY_PIPE "append of a ray that is not in the pipe";
        miss[s2.reg].waiters[miss[s2.reg].count] := s2.ray;
        miss[s2.reg].count := miss[s2.reg].count + 1;
        ray[s2.ray].state := RAY_WAITING;
      end;

      -- S2 replay delivery into a slot that no hit uses
      if replay.valid & s2.kind != S2_HIT then
        delivered_reg := replay.reg;
        assert miss[delivered_reg].count > 0 "replay delivery with no waiter";
        head := miss[delivered_reg].waiters[0];
        assert ray[head].state = RAY_WAITING "replay delivery to a ray that is not waiting";

        if miss[delivered_reg].state = REG_QUEUED then
          first_delivery := true;
          if !miss[delivered_reg].faulted then
            if ways = 1 then
              install_way := 0;
            elsif isundefined(tag[0]) then
              install_way := 0;
            elsif isundefined(tag[1]) then
              install_way := 1;
            else
              install_way := lru;
            end;
            install := true;
            install_line := miss[delivered_reg].line;
            install_row := replay.row;
          end;
          miss[delivered_reg].state := REG_WALK;
        end;

        if miss[delivered_reg].faulted then
          fail(head);
        else
          complete(head, replay.row);
        end;

        for i: count_t do
          if i + 1 < miss[delivered_reg].count then
            miss[delivered_reg].waiters[i] := miss[delivered_reg].waiters[i + 1];
          end;
        end;
        miss[delivered_reg].count := miss[delivered_reg].count - 1;
        undefine miss[delivered_reg].waiters[miss[delivered_reg].count];

        -- The append above has already landed, so a ray that met the last
        -- delivery keeps the register and the replay register alive.
        if miss[delivered_reg].count = 0 then
          free_register(delivered_reg);
          clear_replay();
        else
          replay.wait := 0;
          replay.stolen := false;
        end;
      elsif replay.valid then
        if replay.wait < STEAL_WAIT then
          replay.wait := replay.wait + 1;
        end;
      end;

      -- S1 tag compare and CAM, against the install at S2 this cycle
      if s1.valid then
        hit := false;
        for w: way_t do
          if tag_match(w, s1.line) then
            hit := true;
            hit_way := w;
          end;
        end;
        if hit & install then
          if hit_way = install_way then
            hit := false;
          end;
        end;
        if install then
          if install_line = s1.line then
            assert !hit "line hit in the tags while it is being installed";
            hit := true;
            hit_way := install_way;
          end;
        end;

        matched := false;
        for m: reg_t do
          if (start[m].state = REG_FETCH | start[m].state = REG_QUEUED) &
             start[m].line = s1.line &
             !(first_delivery & delivered_reg = m) then
            assert !matched "two miss registers match one line";
            matched := true;
            match_reg := m;
          end;
        end;
        assert !(hit & matched) "line seen both in the tags and in a miss register";

        next_s2.ray := s1.ray;
        next_s2.line := s1.line;
        undefine next_s2.way;
        undefine next_s2.reg;
        if hit then
          next_s2.kind := S2_HIT;
          next_s2.way := hit_way;
          touch(hit_way);
        elsif matched then
          next_s2.kind := S2_APPEND;
          next_s2.reg := match_reg;
        else
          allocated := false;
          for m: reg_t do
            if !allocated & start[m].state = REG_FREE then
              assert !burst[m].active "register reused while beats of its old burst are due";
              allocated := true;
              miss[m].state := REG_FETCH;
              miss[m].line := s1.line;
              miss[m].beats := 0;
              miss[m].faulted := false;
              burst[m].active := true;
              burst[m].line := s1.line;
              burst[m].sent := 0;
              next_s2.kind := S2_APPEND;
              next_s2.reg := m;
            end;
          end;
          if !allocated then
            next_s2.kind := S2_PARK;
          end;
        end;
      else
        next_s2.kind := S2_NONE;
        undefine next_s2.ray;
        undefine next_s2.line;
        undefine next_s2.way;
        undefine next_s2.reg;
      end;

      -- Install lands at the edge
      if install then
        tag[install_way] := install_line;
        data[install_way] := install_row;
        touch(install_way);
      end;

      -- S2 overflow park
      released := false;
      if overflow_count > 0 & register_free then
        released := true;
        ray[overflow[0]].state := RAY_READY;
        for i: 0..RAYS-2 do
          if i + 1 < overflow_count then
            overflow[i] := overflow[i + 1];
          end;
        end;
        overflow_count := overflow_count - 1;
        undefine overflow[overflow_count];
      end;
      if s2.kind = S2_PARK then
        assert ray[s2.ray].state = RAY_PIPE "park of a ray that is not in the pipe";
        overflow[overflow_count] := s2.ray;
        overflow_count := overflow_count + 1;
        ray[s2.ray].state := RAY_PARKED;
      end;

      -- S0 pick, unless the replay steals it
      if replay.valid then
        if replay.wait = STEAL_WAIT & !replay.stolen then
          steal := true;
          replay.stolen := true;
        end;
      end;
      if pick != RAYS & !steal then
        next_s1.valid := true;
        next_s1.ray := pick;
        if ray[pick].state = RAY_IDLE then
          ray[pick].line := l;
          ray[pick].left := ray[pick].left - 1;
        end;
        next_s1.line := ray[pick].line;
        ray[pick].state := RAY_PIPE;
      else
        next_s1.valid := false;
        undefine next_s1.ray;
        undefine next_s1.line;
      end;

      s1 := next_s1;
      s2 := next_s2;
    end;

    -- Replay register load
    if load_replay then
      replay.valid := true;
      replay.reg := replay_queue[0];
      replay.row := miss[replay_queue[0]].row;
      replay.wait := 0;
      replay.stolen := false;
      for i: 0..REGS-2 do
        if i + 1 < queue_count then
          replay_queue[i] := replay_queue[i + 1];
        end;
      end;
      queue_count := queue_count - 1;
      undefine replay_queue[queue_count];
    end;

    -- R beat
    if beat != REGS then
      if miss[beat].state != REG_FETCH | miss[beat].line != burst[beat].line then
        error "R beat for a register that does not expect it";
      end;
      miss[beat].row[burst[beat].sent] := burst[beat].line;
      miss[beat].beats := miss[beat].beats + 1;
      if bad then
        miss[beat].faulted := true;
      end;
      burst[beat].sent := burst[beat].sent + 1;
      if burst[beat].sent = BEATS then
        burst[beat].active := false;
        undefine burst[beat].line;
        undefine burst[beat].sent;
        miss[beat].state := REG_QUEUED;
        replay_queue[queue_count] := beat;
        queue_count := queue_count + 1;
      end;
    end;
  end;
end;

-- INVALIDATE

rule "invalidate while idle"
  !s1.valid & s2.kind = S2_NONE & !replay.valid & overflow_count = 0 &
  forall m: reg_t do miss[m].state = REG_FREE endforall &
  forall r: ray_t do ray[r].state != RAY_READY endforall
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
    clear_s1();
    clear_s2();
    clear_replay();
    undefine replay_queue;
    queue_count := 0;
    undefine overflow;
    overflow_count := 0;
  end;
end;

-- INVARIANTS

invariant "a line is installed in one way at most"
  forall a: way_t do forall b: way_t do
    a < b -> !(b < ways & !isundefined(tag[a]) & !isundefined(tag[b]) & tag[a] = tag[b])
  endforall endforall;

invariant "one register takes waiters for a line"
  forall a: reg_t do forall b: reg_t do
    a < b & taking_waiters(a) & taking_waiters(b) -> miss[a].line != miss[b].line
  endforall endforall;

invariant "a line is installed or pending, never both"
  forall m: reg_t do forall w: way_t do
    taking_waiters(m) -> !tag_match(w, miss[m].line)
  endforall endforall;

invariant "a waiting ray is on exactly one list once"
  forall r: ray_t do
    (ray[r].state = RAY_WAITING) =
      (exists m: reg_t do exists i: count_t do
         i < miss[m].count & miss[m].waiters[i] = r endexists endexists)
  endforall;

invariant "a ray appears on one waiter list at most once"
  forall m: reg_t do forall i: count_t do forall j: count_t do
    i < j & j < miss[m].count -> miss[m].waiters[i] != miss[m].waiters[j]
  endforall endforall endforall;

invariant "a ray in the pipe is at S1 or S2"
  forall r: ray_t do
    (ray[r].state = RAY_PIPE) =
      ((s1.valid & s1.ray = r) | (s2.kind != S2_NONE & s2.ray = r))
  endforall;

invariant "parked rays are exactly the overflow list"
  forall r: ray_t do
    (ray[r].state = RAY_PARKED) =
      (exists i: ray_t do i < overflow_count & overflow[i] = r endexists)
  endforall;

invariant "a burst in flight belongs to a fetching register"
  forall m: reg_t do
    burst[m].active -> (miss[m].state = REG_FETCH & miss[m].line = burst[m].line)
  endforall;

invariant "a walking register is in the replay register"
  forall m: reg_t do
    miss[m].state = REG_WALK -> (replay.valid & replay.reg = m)
  endforall;

invariant "a walking register has a waiter"
  forall m: reg_t do
    miss[m].state = REG_WALK -> miss[m].count > 0
  endforall;

invariant "a queued register waits for the replay register"
  forall m: reg_t do
    miss[m].state = REG_QUEUED ->
      ((replay.valid & replay.reg = m) |
       exists i: reg_t do i < queue_count & replay_queue[i] = m endexists)
  endforall;

invariant "the replay queue holds queued registers only"
  forall i: reg_t do
    i < queue_count -> miss[replay_queue[i]].state = REG_QUEUED
  endforall;

liveness "every ray completes"
  forall r: ray_t do ray[r].state = RAY_DONE | ray[r].state = RAY_FAILED endforall;
