const
  WORDS: 2;
  ABORT_LIMIT: 4;
  QUEUE_DEPTH: 2;

type
  word_t: 0..WORDS - 1;
  bit_t: 0..1;
  abort_count_t: 0..ABORT_LIMIT - 1;
  queue_count_t: 0..QUEUE_DEPTH;
  queue_index_t: 0..QUEUE_DEPTH - 1;

  collar_phase_t: enum { C_IDLE, C_R1, C_R1_DATA, C_W1, C_R2, C_R2_DATA, C_W2 };
  tester_phase_t: enum { T_IDLE, T_RUN, T_STOPPING };
  control_phase_t: enum { K_OFF, K_SWEEP, K_WAIT_LEFT };
  stop_kind_t: enum { SWEEP_OFF, MARCH_WINDOW, REMAP_CHANGE, MOVE };
  reader_t: enum { ENGINE, TESTER_R1, TESTER_R2 };
  to_collar_t: enum { START, STOP };
  to_tester_t: enum { DONE, ABORTED, DROPPED, STOP_ACK };

  engine_read_t: record
    valid: boolean;
    word: word_t;
  end;

  engine_write_t: record
    valid: boolean;
    word: word_t;
    data: bit_t;
  end;

  -- one read in flight per port, consumed before the next read is served
  read_slot_t: record
    valid: boolean;
    reader: reader_t;
    hit: boolean;
    data: bit_t;
    expected: bit_t;
  end;

  collar_message_t: record
    kind: to_collar_t;
    word: word_t;
  end;

  tester_message_t: record
    kind: to_tester_t;
    word: word_t;
  end;

  control_message_t: record
    valid: boolean;
    stop: boolean;
    word: word_t;
  end;

var
  mem: array [word_t] of bit_t;
  last_write: array [word_t] of bit_t;

  engine_read: engine_read_t;
  engine_write: engine_write_t;
  read_slot: read_slot_t;

  collar_phase: collar_phase_t;
  collar_word: word_t;
  hold: bit_t;
  hold_valid: boolean;
  stale_read: boolean;
  stop_pending: boolean;

  tester_phase: tester_phase_t;
  tester_word: word_t;
  aborts: abort_count_t;

  control_phase: control_phase_t;
  stop_kind: stop_kind_t;

  to_collar: array [queue_index_t] of collar_message_t;
  to_collar_count: queue_count_t;
  to_tester: array [queue_index_t] of tester_message_t;
  to_tester_count: queue_count_t;
  to_control: control_message_t;
  left_sent: boolean;

-- queues

procedure send_to_collar(kind: to_collar_t; word: word_t);
begin
  assert to_collar_count < QUEUE_DEPTH "collar queue overflow";
  to_collar[to_collar_count].kind := kind;
  to_collar[to_collar_count].word := word;
  to_collar_count := to_collar_count + 1;
end;

procedure pop_to_collar();
begin
  if to_collar_count = 2 then
    to_collar[0] := to_collar[1];
  end;
  undefine to_collar[to_collar_count - 1];
  to_collar_count := to_collar_count - 1;
end;

procedure send_to_tester(kind: to_tester_t; word: word_t);
begin
  assert to_tester_count < QUEUE_DEPTH "tester queue overflow";
  to_tester[to_tester_count].kind := kind;
  to_tester[to_tester_count].word := word;
  to_tester_count := to_tester_count + 1;
end;

procedure send_without_word(kind: to_tester_t);
begin
  assert to_tester_count < QUEUE_DEPTH "tester queue overflow";
  to_tester[to_tester_count].kind := kind;
  undefine to_tester[to_tester_count].word;
  to_tester_count := to_tester_count + 1;
end;

procedure pop_to_tester();
begin
  if to_tester_count = 2 then
    to_tester[0] := to_tester[1];
  end;
  undefine to_tester[to_tester_count - 1];
  to_tester_count := to_tester_count - 1;
end;

-- collar helpers

function in_window(word: word_t): boolean;
begin
  return (collar_phase = C_R2 | collar_phase = C_R2_DATA | collar_phase = C_W2)
         & collar_word = word;
end;

function in_abort_range(word: word_t): boolean;
begin
  return collar_phase != C_IDLE & collar_phase != C_R1 & collar_word = word;
end;

procedure release_hold();
begin
  hold_valid := false;
  -- a hit read already served still returns the held data
  if !(read_slot.valid & read_slot.hit) then
    undefine hold;
  end;
end;

procedure end_word(kind: to_tester_t);
begin
  if collar_phase = C_R1_DATA | collar_phase = C_R2_DATA then
    stale_read := true;
  end;
  release_hold();
  send_to_tester(kind, collar_word);
  if stop_pending then
    send_without_word(STOP_ACK);
    stop_pending := false;
  end;
  collar_phase := C_IDLE;
  undefine collar_word;
end;

function next_word(word: word_t): word_t;
begin
  if word = WORDS - 1 then
    return 0;
  else
    return word + 1;
  end;
end;

-- start

ruleset initial: 0..(1 << WORDS) - 1 do
  startstate "reset"
  begin
    for w: word_t do
      mem[w] := (initial >> w) & 1;
      last_write[w] := mem[w];
    end;
    engine_read.valid := false;
    undefine engine_read.word;
    engine_write.valid := false;
    undefine engine_write.word;
    undefine engine_write.data;
    read_slot.valid := false;
    undefine read_slot.reader;
    undefine read_slot.hit;
    undefine read_slot.data;
    undefine read_slot.expected;
    collar_phase := C_IDLE;
    undefine collar_word;
    undefine hold;
    hold_valid := false;
    stale_read := false;
    stop_pending := false;
    tester_phase := T_IDLE;
    undefine tester_word;
    aborts := 0;
    control_phase := K_OFF;
    undefine stop_kind;
    undefine to_collar;
    to_collar_count := 0;
    undefine to_tester;
    to_tester_count := 0;
    to_control.valid := false;
    undefine to_control.stop;
    undefine to_control.word;
    left_sent := false;
  end;
end;

-- engine

ruleset w: word_t do
  rule "engine issues read"
    !engine_read.valid
  ==>
  begin
    engine_read.valid := true;
    engine_read.word := w;
  end;
end;

ruleset w: word_t; d: bit_t do
  rule "engine issues write"
    !engine_write.valid
  ==>
  begin
    engine_write.valid := true;
    engine_write.word := w;
    engine_write.data := d;
  end;
end;

-- read port

rule "read port serves engine"
  engine_read.valid & !read_slot.valid
==>
begin
  read_slot.valid := true;
  read_slot.reader := ENGINE;
  read_slot.hit := in_window(engine_read.word);
  if read_slot.hit then
    assert hold_valid "hit without held data";
    undefine read_slot.data;
  else
    read_slot.data := mem[engine_read.word];
  end;
  read_slot.expected := last_write[engine_read.word];
  engine_read.valid := false;
  undefine engine_read.word;
end;

rule "read port accepts R1"
  collar_phase = C_R1 & !engine_read.valid & !read_slot.valid
==>
begin
  read_slot.valid := true;
  read_slot.reader := TESTER_R1;
  read_slot.hit := false;
  read_slot.data := mem[collar_word];
  undefine read_slot.expected;
  collar_phase := C_R1_DATA;
end;

rule "read port accepts R2"
  collar_phase = C_R2 & !engine_read.valid & !read_slot.valid
==>
begin
  read_slot.valid := true;
  read_slot.reader := TESTER_R2;
  read_slot.hit := false;
  read_slot.data := mem[collar_word];
  undefine read_slot.expected;
  collar_phase := C_R2_DATA;
end;

rule "read data returns"
  read_slot.valid
==>
var
  data: bit_t;
begin
  switch read_slot.reader
  case ENGINE:
    if read_slot.hit then
      data := hold;
      if !hold_valid then
        undefine hold;
      end;
    else
      data := read_slot.data;
    end;
    assert data = read_slot.expected "engine read returns the last engine write";
  case TESTER_R1:
    if collar_phase = C_R1_DATA then
      hold := read_slot.data;
      hold_valid := true;
      collar_phase := C_W1;
    elsif stale_read then
      stale_read := false;
    else
      error "R1 data in a state that does not expect it";
    end;
  case TESTER_R2:
    if collar_phase = C_R2_DATA then
      assert read_slot.data != hold "R2 reads the complement";
      collar_phase := C_W2;
    elsif stale_read then
      stale_read := false;
    else
      error "R2 data in a state that does not expect it";
    end;
  end;
  read_slot.valid := false;
  undefine read_slot.reader;
  undefine read_slot.hit;
  undefine read_slot.data;
  undefine read_slot.expected;
end;

-- write port

rule "write port serves engine"
  engine_write.valid
==>
begin
  mem[engine_write.word] := engine_write.data;
  last_write[engine_write.word] := engine_write.data;
  if in_abort_range(engine_write.word) then
    end_word(ABORTED);
  end;
  engine_write.valid := false;
  undefine engine_write.word;
  undefine engine_write.data;
end;

rule "write port accepts W1"
  collar_phase = C_W1 & !engine_write.valid
==>
begin
  mem[collar_word] := 1 - hold;
  collar_phase := C_R2;
end;

rule "write port accepts W2"
  collar_phase = C_W2 & !engine_write.valid
==>
begin
  mem[collar_word] := hold;
  end_word(DONE);
end;

-- collar receives

rule "collar receives"
  to_collar_count > 0
==>
begin
  switch to_collar[0].kind
  case START:
    if collar_phase != C_IDLE then
      error "start while a word is under test";
    end;
    collar_phase := C_R1;
    collar_word := to_collar[0].word;
  case STOP:
    switch collar_phase
    case C_IDLE:
      send_without_word(STOP_ACK);
    case C_R1, C_R1_DATA, C_W1:
      stop_pending := true;
      end_word(DROPPED);
    else
      stop_pending := true;
    end;
  end;
  pop_to_collar();
end;

-- tester receives

rule "tester receives"
  to_tester_count > 0
==>
var
  message: tester_message_t;
begin
  message := to_tester[0];
  pop_to_tester();
  switch tester_phase
  case T_RUN:
    switch message.kind
    case DONE:
      assert message.word = tester_word "done for another word";
      aborts := 0;
      tester_word := next_word(tester_word);
      send_to_collar(START, tester_word);
    case ABORTED:
      assert message.word = tester_word "abort for another word";
      if aborts = ABORT_LIMIT - 1 then
        aborts := 0;
        tester_word := next_word(tester_word);
      else
        aborts := aborts + 1;
      end;
      send_to_collar(START, tester_word);
    else
      error "tester running gets an unexpected message";
    end;
  case T_STOPPING:
    switch message.kind
    case DONE, ABORTED, DROPPED:
      assert message.word = tester_word "end of another word";
    case STOP_ACK:
      tester_phase := T_IDLE;
      undefine tester_word;
      aborts := 0;
      left_sent := true;
    end;
  else
    error "idle tester gets a message";
  end;
end;

rule "tester receives stop"
  to_control.valid & to_control.stop
==>
begin
  if tester_phase != T_RUN then
    error "stop for a tester that is not running";
  end;
  send_to_collar(STOP, tester_word);
  tester_phase := T_STOPPING;
  to_control.valid := false;
  undefine to_control.stop;
  undefine to_control.word;
end;

rule "tester receives resume"
  to_control.valid & !to_control.stop
==>
begin
  if tester_phase != T_IDLE then
    error "resume for a tester that is running";
  end;
  tester_phase := T_RUN;
  tester_word := to_control.word;
  aborts := 0;
  send_to_collar(START, tester_word);
  to_control.valid := false;
  undefine to_control.stop;
  undefine to_control.word;
end;

-- control

ruleset w: word_t do
  rule "sweep on or move"
    control_phase = K_OFF & !to_control.valid
  ==>
  begin
    to_control.valid := true;
    to_control.stop := false;
    to_control.word := w;
    control_phase := K_SWEEP;
  end;
end;

ruleset kind: stop_kind_t do
  rule "stop request"
    control_phase = K_SWEEP & !to_control.valid
  ==>
  begin
    to_control.valid := true;
    to_control.stop := true;
    undefine to_control.word;
    stop_kind := kind;
    control_phase := K_WAIT_LEFT;
  end;
end;

rule "control sees left"
  left_sent
==>
begin
  if control_phase != K_WAIT_LEFT then
    error "left without a stop request";
  end;

  -- remap, March start or move only once the collar is out of transparent mode
  assert collar_phase = C_IDLE "collar still testing a word";
  for w: word_t do
    assert mem[w] = last_write[w] "macro holds ~D after the tester left";
  end;

  left_sent := false;
  undefine stop_kind;
  control_phase := K_OFF;
end;

-- properties

invariant "words off test hold the last write"
  forall w: word_t do
    in_window(w) | mem[w] = last_write[w]
  end;

invariant "word in the window holds ~D"
  forall w: word_t do
    !in_window(w) | mem[w] != last_write[w]
  end;

invariant "held data is the last write"
  !hold_valid | collar_phase = C_IDLE | hold = last_write[collar_word];

invariant "idle collar holds the engine data"
  collar_phase != C_IDLE | forall w: word_t do mem[w] = last_write[w] end;

liveness "word boundary reachable"
  collar_phase = C_IDLE;
