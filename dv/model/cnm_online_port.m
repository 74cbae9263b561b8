-- Online state of one bank port against functional traffic, one rule firing per clock cycle

const
  WORDS: 3;
  STARVE: 2;
  ELEMENTS: 4;
  MAX_OPS: 6;

type
  word_t: 0 .. WORDS - 1;
  bit_t: 0 .. 1;
  element_t: 0 .. ELEMENTS - 1;
  op_index_t: 0 .. MAX_OPS - 1;
  direction_t: enum {UP, DOWN};
  mode_t: enum {SLICE, RESTORE, LOCK_WAIT};
  request_t: enum {REQ_NONE, REQ_READ, REQ_WRITE, REQ_OTHER_WAY};

var
  -- Target array and the functional view of it
  stored: array [word_t] of bit_t;
  last_write: array [word_t] of bit_t;

  -- Bank port tables
  pointer: word_t;
  direction: direction_t;
  base_polarity: bit_t;
  passed_polarity: bit_t;
  current_word: word_t;
  current_polarity: bit_t;
  restore_pointer: word_t;

  -- Online engine
  mode: mode_t;
  locked: boolean;
  element: element_t;
  op: op_index_t;
  held_valid: boolean;
  held: bit_t;
  restore_pending: boolean;
  starved: 0 .. STARVE;

  -- Engine read returning next cycle
  engine_read_valid: boolean;
  engine_read_raw: bit_t;
  engine_read_polarity: bit_t;
  engine_read_first: boolean;

  -- Functional read returning next cycle
  read_valid: boolean;
  read_raw: bit_t;
  read_polarity: bit_t;
  read_expect: bit_t;

  -- Functional request held by a stall
  stall_valid: boolean;
  stall_kind: request_t;
  stall_word: word_t;
  stall_data: bit_t;

-- Transparent March B without its first write. Codes: 0 r x, 1 r ~x, 2 w x, 3 w ~x
function element_length(e: element_t): op_index_t;
begin
  switch e
  case 0: return 5;
  case 1: return 2;
  case 2: return 3;
  else return 2;
  endswitch;
end;

function op_code(e: element_t; i: op_index_t): 0 .. 3;
begin
  switch e
  case 0:
    switch i
    case 0: return 0;
    case 1: return 3;
    case 2: return 1;
    case 3: return 2;
    case 4: return 0;
    else return 3;
    endswitch;
  case 1:
    switch i
    case 0: return 1;
    case 1: return 2;
    else return 3;
    endswitch;
  case 2:
    switch i
    case 0: return 1;
    case 1: return 2;
    case 2: return 3;
    else return 2;
    endswitch;
  else
    switch i
    case 0: return 0;
    case 1: return 3;
    else return 2;
    endswitch;
  endswitch;
end;

function element_direction(e: element_t): direction_t;
begin
  if e < 2 then
    return UP;
  else
    return DOWN;
  endif;
end;

-- Polarity a word has once the element has passed it
function final_polarity(e: element_t): bit_t;
begin
  if e < 2 then
    return 1;
  else
    return 0;
  endif;
end;

function op_is_write(code: 0 .. 3): boolean;
begin
  return code >= 2;
end;

function op_polarity(code: 0 .. 3): bit_t;
begin
  return code % 2;
end;

function xor(a: bit_t; b: bit_t): bit_t;
begin
  if a = b then
    return 0;
  else
    return 1;
  endif;
end;

-- Polarity correction of the bank port
function slice_polarity(w: word_t): bit_t;
begin
  if w = current_word then
    return current_polarity;
  elsif (direction = UP & w < pointer) | (direction = DOWN & w > pointer) then
    return passed_polarity;
  else
    return base_polarity;
  endif;
end;

function table_polarity(w: word_t): bit_t;
begin
  if mode = LOCK_WAIT | (mode = RESTORE & w < restore_pointer) then
    return 0;
  else
    return slice_polarity(w);
  endif;
end;

function first_word(e: element_t): word_t;
begin
  if element_direction(e) = UP then
    return 0;
  else
    return WORDS - 1;
  endif;
end;

procedure load_element(e: element_t);
begin
  element := e;
  op := 0;
  direction := element_direction(e);
  if e = 0 then
    base_polarity := 0;
  else
    base_polarity := final_polarity(e - 1);
  endif;
  passed_polarity := final_polarity(e);
  pointer := first_word(e);
  current_word := pointer;
  current_polarity := base_polarity;
end;

procedure drop_held();
begin
  held_valid := false;
  undefine held;
end;

procedure drop_engine_read();
begin
  engine_read_valid := false;
  undefine engine_read_raw;
  undefine engine_read_polarity;
  undefine engine_read_first;
end;

procedure start_slice(with_lock: boolean);
begin
  mode := SLICE;
  locked := with_lock;
  undefine restore_pointer;
  restore_pending := false;
  load_element(0);
end;

-- Next word of the element, next element, or the end of the slice
procedure advance_word();
begin
  assert current_polarity = passed_polarity "word left with a polarity other than the passed one";
  drop_held();
  op := 0;
  if direction = UP & pointer < WORDS - 1 then
    pointer := pointer + 1;
  elsif direction = DOWN & pointer > 0 then
    pointer := pointer - 1;
  elsif element < ELEMENTS - 1 then
    load_element(element + 1);
    return;
  else
    for w: word_t do
      assert stored[w] = last_write[w] "slice ended with a word not in true polarity";
    endfor;
    start_slice(false);
    return;
  endif;
  current_word := pointer;
  current_polarity := base_polarity;
end;

procedure advance_restore();
begin
  restore_pending := false;
  drop_held();
  if restore_pointer < WORDS - 1 then
    restore_pointer := restore_pointer + 1;
  else
    for w: word_t do
      assert stored[w] = last_write[w] "restore ended with a word not in true polarity";
    endfor;
    mode := LOCK_WAIT;
    undefine restore_pointer;
    undefine element;
    undefine op;
    undefine pointer;
    undefine direction;
    undefine base_polarity;
    undefine passed_polarity;
    undefine current_word;
    undefine current_polarity;
  endif;
end;

function engine_wants_port(): boolean;
var
  code: 0 .. 3;
begin
  if mode = LOCK_WAIT then
    return false;
  elsif mode = SLICE then
    code := op_code(element, op);
    return !op_is_write(code) | held_valid;
  else
    if restore_pending then
      return held_valid;
    else
      return table_polarity(restore_pointer) = 1;
    endif;
  endif;
end;

startstate "reset"
begin
  for w: word_t do
    stored[w] := 0;
    last_write[w] := 0;
  endfor;
  undefine held;
  held_valid := false;
  starved := 0;
  drop_engine_read();
  read_valid := false;
  undefine read_raw;
  undefine read_polarity;
  undefine read_expect;
  stall_valid := false;
  undefine stall_kind;
  undefine stall_word;
  undefine stall_data;
  start_slice(false);
end;

ruleset kind: request_t; w: word_t; d: bit_t; grant: boolean do
  rule "clock"
    -- One encoding per request, and a stalled request is presented again unchanged
    ((kind = REQ_NONE | kind = REQ_OTHER_WAY) -> (w = 0 & d = 0)) &
    (kind = REQ_READ -> d = 0) &
    (kind = REQ_WRITE -> !locked) &
    (grant -> mode = LOCK_WAIT) &
    (stall_valid -> (kind = stall_kind & w = stall_word & d = stall_data))
  ==>
  var
    wants: boolean;
    engine_turn: boolean;
    functional_turn: boolean;
    code: 0 .. 3;
    value: bit_t;
    capture_valid: boolean;
    capture_raw: bit_t;
    capture_polarity: bit_t;
    capture_first: boolean;
  begin
    -- Functional read data of the last cycle
    if read_valid then
      assert xor(read_raw, read_polarity) = read_expect "functional read returns a stale or inverted word";
    endif;
    read_valid := false;
    undefine read_raw;
    undefine read_polarity;
    undefine read_expect;

    -- Engine read data of the last cycle, captured at the end of this one
    capture_valid := engine_read_valid;
    if capture_valid then
      capture_raw := engine_read_raw;
      capture_polarity := engine_read_polarity;
      capture_first := engine_read_first;
    endif;
    drop_engine_read();

    -- Port arbitration
    wants := engine_wants_port();
    engine_turn := false;
    functional_turn := false;
    if kind = REQ_NONE then
      engine_turn := wants;
      starved := 0;
    elsif wants & starved = STARVE then
      assert !stall_valid "functional request stalled two cycles in a row";
      engine_turn := true;
      starved := 0;
      stall_valid := true;
      stall_kind := kind;
      stall_word := w;
      stall_data := d;
    else
      functional_turn := true;
      if wants then
        starved := starved + 1;
      else
        starved := 0;
      endif;
    endif;
    if functional_turn then
      stall_valid := false;
      undefine stall_kind;
      undefine stall_word;
      undefine stall_data;
    endif;

    -- Engine read capture, usable from the next cycle
    if capture_valid then
      value := xor(capture_raw, capture_polarity);
      if capture_first then
        held := value;
        held_valid := true;
      else
        assert held_valid & held = value "engine read differs from the held true word";
      endif;
    endif;

    -- Functional access
    if functional_turn & kind = REQ_READ then
      read_valid := true;
      read_raw := stored[w];
      read_polarity := table_polarity(w);
      read_expect := last_write[w];
    endif;

    if functional_turn & kind = REQ_WRITE then
      last_write[w] := d;
      if mode = RESTORE & restore_pending & w = restore_pointer then
        stored[w] := d;
        advance_restore();
      else
        stored[w] := xor(d, table_polarity(w));
        if mode = SLICE then
          -- Write hit: the engine drops what it holds and restores
          drop_held();
          mode := RESTORE;
          restore_pointer := 0;
          restore_pending := false;
        endif;
      endif;
    endif;

    -- Engine operation
    if engine_turn & mode = SLICE then
      code := op_code(element, op);
      if op_is_write(code) then
        value := xor(held, op_polarity(code));
        stored[pointer] := value;
        assert current_polarity != op_polarity(code) "engine write does not flip the current word";
        current_polarity := op_polarity(code);
      else
        assert table_polarity(pointer) = op_polarity(code) "engine reads a word with an unexpected polarity";
        engine_read_valid := true;
        engine_read_raw := stored[pointer];
        engine_read_polarity := table_polarity(pointer);
        engine_read_first := op = 0;
      endif;
      if op = element_length(element) then
        advance_word();
      else
        op := op + 1;
      endif;
    elsif engine_turn & mode = RESTORE then
      if restore_pending then
        stored[restore_pointer] := held;
        advance_restore();
      else
        restore_pending := true;
        engine_read_valid := true;
        engine_read_raw := stored[restore_pointer];
        engine_read_polarity := 1;
        engine_read_first := true;
      endif;
    elsif mode = RESTORE & !restore_pending & table_polarity(restore_pointer) = 0 then
      advance_restore();
    endif;

    -- Lock grant, only once no write to the way is held by a stall
    if grant & !(stall_valid & stall_kind = REQ_WRITE) then
      start_slice(true);
    endif;

  end;
end;

-- Properties
invariant "stored polarity matches the tables"
  forall w: word_t do
    xor(stored[w], table_polarity(w)) = last_write[w]
  endforall;

invariant "current word register follows the pointer in a slice"
  mode = SLICE -> current_word = pointer;

liveness "a slice can always end"
  mode = SLICE & element = 0 & op = 0 & pointer = 0 & !locked;
