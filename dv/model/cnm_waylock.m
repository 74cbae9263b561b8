-- Way lock, abort and restore between the online engine, the bank port and the cache controller,
-- and the lock of a migration's copy and switch to the spare array

const
  WORDS: 2;
  RETRIES: 2;
  INFLIGHT: 2;
  TIMEOUT: 2;
  STARVE: 2;
  CHANNEL_DEPTH: 2;

  -- Two passes (r x, w ~x then r ~x, w x), one read and one write per word
  SLICE_OPS: 4 * WORDS;
  RESTORE_OPS: 2 * WORDS;
  SLICE_BOUND: RETRIES * (SLICE_OPS + RESTORE_OPS) + TIMEOUT + SLICE_OPS + 1;

type
  word_t: 0 .. WORDS - 1;
  bit_t: 0 .. 1;
  pass_t: 0 .. 1;

  engine_state_t: enum {E_IDLE, E_TEST, E_RESTORE, E_LOCK_WAIT, E_LOCKED, E_COPY, E_RELEASE_WAIT};
  controller_state_t: enum {C_OPEN, C_DRAIN, C_GRANTED};

  -- Edges of req and gnt, in the order they happen
  to_controller_t: enum {M_REQ, M_RELEASE};
  to_engine_t: enum {M_GNT, M_GNT_DROP};

  write_t: record
    word: word_t;
    data: bit_t;
  end;

var
  -- Array contents and the bank port's polarity table
  mem: array [word_t] of bit_t;
  polarity: array [word_t] of bit_t;
  last_write: array [word_t] of bit_t;

  -- Spare array during a migration's copy. After the switch the spare
  -- serves the way, so mem stands for it from then on.
  spare: array [word_t] of bit_t;

  -- Online engine
  e_state: engine_state_t;
  e_pass: pass_t;
  e_pointer: word_t;
  e_pending: boolean;
  e_held: bit_t;
  e_attempts: 0 .. RETRIES;
  e_wait: 0 .. TIMEOUT;
  e_steps: 0 .. SLICE_BOUND;
  e_migrate: boolean;
  port_cycles: 0 .. STARVE;

  -- Cache controller and its writes in flight to the way
  c_state: controller_state_t;
  in_flight: array [0 .. INFLIGHT - 1] of write_t;
  in_flight_count: 0 .. INFLIGHT;

  -- Lock wires as edge messages
  to_controller: array [0 .. CHANNEL_DEPTH - 1] of to_controller_t;
  to_controller_count: 0 .. CHANNEL_DEPTH;
  to_engine: array [0 .. CHANNEL_DEPTH - 1] of to_engine_t;
  to_engine_count: 0 .. CHANNEL_DEPTH;

function invert(b: bit_t): bit_t;
begin
  return 1 - b;
end;

function stored(d: bit_t; p: bit_t): bit_t;
begin
  if p = 1 then
    return 1 - d;
  else
    return d;
  endif;
end;

function engine_uses_port(): boolean;
begin
  return e_state = E_TEST | e_state = E_RESTORE | e_state = E_LOCKED | e_state = E_COPY;
end;

-- Channels
procedure send_controller(m: to_controller_t);
begin
  assert to_controller_count < CHANNEL_DEPTH "request channel overflow";
  to_controller[to_controller_count] := m;
  to_controller_count := to_controller_count + 1;
end;

procedure send_engine(m: to_engine_t);
begin
  assert to_engine_count < CHANNEL_DEPTH "grant channel overflow";
  to_engine[to_engine_count] := m;
  to_engine_count := to_engine_count + 1;
end;

procedure pop_controller();
begin
  for i: 0 .. CHANNEL_DEPTH - 2 do
    if i + 1 < to_controller_count then
      to_controller[i] := to_controller[i + 1];
    endif;
  endfor;
  to_controller_count := to_controller_count - 1;
  undefine to_controller[to_controller_count];
end;

procedure pop_engine();
begin
  for i: 0 .. CHANNEL_DEPTH - 2 do
    if i + 1 < to_engine_count then
      to_engine[i] := to_engine[i + 1];
    endif;
  endfor;
  to_engine_count := to_engine_count - 1;
  undefine to_engine[to_engine_count];
end;

-- Engine bookkeeping
procedure engine_cycle();
begin
  assert e_steps < SLICE_BOUND "slice runs past its retry bound";
  e_steps := e_steps + 1;
  port_cycles := 0;
end;

procedure drop_held();
begin
  e_pending := false;
  undefine e_held;
end;

procedure end_slice();
begin
  e_state := E_IDLE;
  undefine e_pass;
  undefine e_pointer;
  undefine e_attempts;
  undefine e_steps;
  undefine e_wait;
  e_migrate := false;
  undefine spare;
end;

procedure start_pass(s: engine_state_t);
begin
  e_state := s;
  e_pass := 0;
  e_pointer := 0;
  drop_held();
end;

procedure request_lock();
begin
  e_state := E_LOCK_WAIT;
  e_wait := 0;
  undefine e_pass;
  undefine e_pointer;
  send_controller(M_REQ);
end;

-- Functional writes land at the bank port
procedure port_write(w: word_t; d: bit_t);
begin
  last_write[w] := d;

  switch e_state
  case E_LOCKED:
    error "functional write to the way under the lock";

  case E_COPY:
    error "functional write to the way during the copy";

  case E_TEST:
    mem[w] := stored(d, polarity[w]);
    drop_held();
    e_attempts := e_attempts + 1;
    start_pass(E_RESTORE);
    undefine e_pass;

  case E_RESTORE:
    if e_pending & e_pointer = w then
      mem[w] := d;
      polarity[w] := 0;
      drop_held();
    else
      mem[w] := stored(d, polarity[w]);
    endif;

  else
    mem[w] := stored(d, polarity[w]);
  endswitch;

  if engine_uses_port() then
    port_cycles := port_cycles + 1;
  endif;
end;

-- Initial state
startstate "reset"
begin
  for w: word_t do
    mem[w] := 0;
    polarity[w] := 0;
    last_write[w] := 0;
  endfor;
  e_state := E_IDLE;
  undefine e_pass;
  undefine e_pointer;
  e_pending := false;
  undefine e_held;
  undefine e_attempts;
  undefine e_wait;
  undefine e_steps;
  e_migrate := false;
  undefine spare;
  port_cycles := 0;
  c_state := C_OPEN;
  undefine in_flight;
  in_flight_count := 0;
  undefine to_controller;
  to_controller_count := 0;
  undefine to_engine;
  to_engine_count := 0;
end;

-- Controller issues writes and fills to the way without bound
ruleset w: word_t; d: bit_t do
  rule "controller issues a write"
    c_state = C_OPEN & in_flight_count < INFLIGHT
  ==>
  begin
    in_flight[in_flight_count].word := w;
    in_flight[in_flight_count].data := d;
    in_flight_count := in_flight_count + 1;
  end;
end;

rule "write reaches the bank port"
  in_flight_count > 0 & (!engine_uses_port() | port_cycles < STARVE)
==>
var
  head: write_t;
begin
  head := in_flight[0];
  for i: 0 .. INFLIGHT - 2 do
    if i + 1 < in_flight_count then
      in_flight[i] := in_flight[i + 1];
    endif;
  endfor;
  in_flight_count := in_flight_count - 1;
  undefine in_flight[in_flight_count];
  port_write(head.word, head.data);
end;

-- Controller side of the handshake
rule "controller sees an edge of req"
  to_controller_count > 0
==>
begin
  switch to_controller[0]
  case M_REQ:
    if c_state = C_OPEN then
      c_state := C_DRAIN;
    else
      error "req rises while the controller holds a lock";
    endif;

  case M_RELEASE:
    -- A release can overtake the grant after a timeout, so gnt drops either way
    if c_state = C_GRANTED | c_state = C_DRAIN then
      c_state := C_OPEN;
      send_engine(M_GNT_DROP);
    else
      error "req falls with no request open";
    endif;
  endswitch;
  pop_controller();
end;

rule "controller grants once drained"
  c_state = C_DRAIN & in_flight_count = 0
==>
begin
  c_state := C_GRANTED;
  send_engine(M_GNT);
end;

-- Engine side of the handshake
rule "engine sees an edge of gnt"
  to_engine_count > 0
==>
begin
  switch to_engine[0]
  case M_GNT:
    if e_state = E_LOCK_WAIT & e_migrate then
      undefine e_wait;
      start_pass(E_COPY);
      undefine e_pass;
    elsif e_state = E_LOCK_WAIT then
      undefine e_wait;
      start_pass(E_LOCKED);
    elsif e_state = E_RELEASE_WAIT then
      -- Late grant after a timeout release, dropped
    else
      error "gnt rises with no request";
    endif;

  case M_GNT_DROP:
    if e_state = E_RELEASE_WAIT then
      end_slice();
    else
      error "gnt falls while the engine is not releasing";
    endif;
  endswitch;
  pop_engine();
end;

rule "engine starts a slice"
  e_state = E_IDLE
==>
begin
  e_attempts := 0;
  e_steps := 0;
  port_cycles := 0;
  start_pass(E_TEST);
end;

rule "engine waits for the grant"
  e_state = E_LOCK_WAIT
==>
begin
  engine_cycle();
  e_wait := e_wait + 1;
  if e_wait = TIMEOUT then
    undefine e_wait;
    e_state := E_RELEASE_WAIT;
    send_controller(M_RELEASE);
  endif;
end;

-- Migration of the way to the spare. The spare test (step 1) needs no
-- lock and leaves the way alone, so the model starts at the copy's lock
-- request (step 2). The copy reads each word of the way and writes it to
-- the spare, and the switch (step 3) moves the way to the spare before the
-- lock is released. A lock timeout abandons the migration.
rule "engine starts a migration"
  e_state = E_IDLE
==>
begin
  e_steps := 0;
  port_cycles := 0;
  e_migrate := true;
  request_lock();
end;

rule "engine copy operation"
  e_state = E_COPY
==>
begin
  engine_cycle();
  if !e_pending then
    e_held := stored(mem[e_pointer], polarity[e_pointer]);
    e_pending := true;
  else
    spare[e_pointer] := e_held;
    drop_held();
    if e_pointer < WORDS - 1 then
      e_pointer := e_pointer + 1;
    else
      -- Switch: the spare serves the way from here on
      for w: word_t do
        assert spare[w] = last_write[w] "spare misses a write at the switch";
        mem[w] := spare[w];
        polarity[w] := 0;
      endfor;
      undefine spare;
      undefine e_pointer;
      e_state := E_RELEASE_WAIT;
      send_controller(M_RELEASE);
    endif;
  endif;
end;

-- Test pass, with or without the lock
rule "engine slice operation"
  e_state = E_TEST | e_state = E_LOCKED
==>
begin
  engine_cycle();
  if !e_pending then
    e_held := mem[e_pointer];
    e_pending := true;
  else
    mem[e_pointer] := invert(e_held);
    polarity[e_pointer] := invert(polarity[e_pointer]);
    drop_held();
    if e_pointer < WORDS - 1 then
      e_pointer := e_pointer + 1;
    elsif e_pass = 0 then
      e_pass := 1;
      e_pointer := 0;
    elsif e_state = E_LOCKED then
      undefine e_pass;
      undefine e_pointer;
      e_state := E_RELEASE_WAIT;
      send_controller(M_RELEASE);
    else
      end_slice();
    endif;
  endif;
end;

-- Restore pass after an abort
rule "engine restore operation"
  e_state = E_RESTORE
==>
begin
  engine_cycle();
  if !e_pending & polarity[e_pointer] = 1 then
    e_held := mem[e_pointer];
    e_pending := true;
  else
    if e_pending then
      mem[e_pointer] := invert(e_held);
      polarity[e_pointer] := 0;
      drop_held();
    endif;
    if e_pointer < WORDS - 1 then
      e_pointer := e_pointer + 1;
    elsif e_attempts < RETRIES then
      start_pass(E_TEST);
    else
      request_lock();
    endif;
  endif;
end;

-- Properties
invariant "functional view is the last functional write"
  forall w: word_t do
    stored(mem[w], polarity[w]) = last_write[w]
  endforall;

invariant "engine writes under the lock only with the controller drained"
  (e_state = E_LOCKED | e_state = E_COPY) -> (c_state = C_GRANTED & in_flight_count = 0);

invariant "copied words hold the last write"
  e_state = E_COPY ->
  forall w: word_t do
    w < e_pointer -> spare[w] = last_write[w]
  endforall;

invariant "words are true outside a slice"
  (e_state = E_IDLE | e_state = E_LOCK_WAIT | e_state = E_COPY | e_state = E_RELEASE_WAIT) ->
  forall w: word_t do
    polarity[w] = 0
  endforall;

invariant "held word only with a pending write"
  e_pending = !isundefined(e_held);

liveness "a slice can always end"
  e_state = E_IDLE;
