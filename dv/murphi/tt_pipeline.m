const
  WORDS: 2;
  ABORT_LIMIT: 4;
  SLOT_LIMIT: 16;
  IDLE_PORT: WORDS;
  IDLE_WRITE: 2 * WORDS;

type
  word_t: 0..WORDS - 1;
  bit_t: 0..1;
  abort_count_t: 0..ABORT_LIMIT - 1;
  slot_count_t: 0..SLOT_LIMIT;
  phase_t: enum { IDLE, R1, R1_DATA, W1, R2, W2 };
  control_t: enum { SWEEP, STOP_REQUESTED, HALTED };

var
  mem: array [word_t] of bit_t;
  last_write: array [word_t] of bit_t;

  -- macro read port output, defined only in the cycle after a read
  macro_q: bit_t;

  -- engine read returning this cycle
  engine_read_q: boolean;
  engine_hit_q: boolean;
  engine_expected_q: bit_t;

  phase: phase_t;
  word: word_t;
  hold: bit_t;
  hold_valid: boolean;
  aborts: abort_count_t;
  abort_q: boolean;
  r2_q: boolean;
  stop_q: boolean;
  slots: slot_count_t;

  control: control_t;

function next_word(w: word_t): word_t;
begin
  if w = WORDS - 1 then
    return 0;
  else
    return w + 1;
  end;
end;

ruleset initial: 0..(1 << WORDS) - 1 do
  startstate "reset"
  begin
    for w: word_t do
      mem[w] := (initial >> w) & 1;
      last_write[w] := mem[w];
    end;
    undefine macro_q;
    engine_read_q := false;
    undefine engine_hit_q;
    undefine engine_expected_q;
    phase := IDLE;
    undefine word;
    undefine hold;
    hold_valid := false;
    aborts := 0;
    abort_q := false;
    r2_q := false;
    stop_q := false;
    slots := 0;
    control := HALTED;
  end;
end;

-- engine read row or IDLE_PORT, engine write row * 2 + data or IDLE_WRITE,
-- control 0 none, 1 stop request, 2 + w start or move at word w
ruleset read_sel: 0..IDLE_PORT; write_sel: 0..IDLE_WRITE; control_sel: 0..WORDS + 1 do
  rule "cycle"
    (control_sel != 1 | control = SWEEP)
    & (control_sel < 2 | (control = HALTED & !stop_q))
  ==>
  var
    read_on: boolean;
    write_on: boolean;
    read_word: word_t;
    write_word: word_t;
    write_data: bit_t;
    data: bit_t;
    testing: boolean;
    drop: boolean;
    live: boolean;
    r1_accept: boolean;
    w1_accept: boolean;
    r2_accept: boolean;
    w2_accept: boolean;
    window: boolean;
    hit: boolean;
    abort_now: boolean;
    usable_slot: boolean;
    macro_next: bit_t;
    macro_next_valid: boolean;
  begin
    read_on := read_sel != IDLE_PORT;
    write_on := write_sel != IDLE_WRITE;
    if read_on then
      read_word := read_sel;
    end;
    if write_on then
      write_word := write_sel / 2;
      write_data := write_sel % 2;
    end;
    testing := phase != IDLE;

    -- returning reads
    if engine_read_q then
      if engine_hit_q then
        data := hold;
      else
        data := macro_q;
      end;
      assert data = engine_expected_q "engine read returns the last engine write";
    end;
    if r2_q then
      assert macro_q != hold "R2 reads the complement";
    end;

    -- acceptance
    drop := stop_q & (phase = R1 | phase = R1_DATA | phase = W1);
    live := !abort_q & !drop;
    r1_accept := live & phase = R1 & !read_on;
    w1_accept := live & phase = W1 & !write_on;
    r2_accept := live & phase = R2 & !read_on;
    w2_accept := live & phase = W2 & !write_on;
    window := !abort_q & (phase = R2 | phase = W2 | w1_accept);

    -- hold hit and abort, decided in this cycle
    hit := false;
    abort_now := false;
    if testing then
      if read_on then
        hit := window & read_word = word;
      end;
      if write_on & !abort_q & !drop then
        abort_now := write_word = word & (r1_accept | phase = R1_DATA | phase = W1 | phase = R2 | phase = W2);
      end;
    end;

    -- every word ends within SLOT_LIMIT idle slots of the ports it needs
    usable_slot := ((phase = R1 | phase = R2) & !read_on) | ((phase = W1 | phase = W2) & !write_on);

    -- macro, read before write
    macro_next_valid := true;
    if read_on then
      macro_next := mem[read_word];
    elsif r1_accept | r2_accept then
      macro_next := mem[word];
    else
      macro_next_valid := false;
    end;
    if read_on then
      engine_expected_q := last_write[read_word];
      engine_hit_q := hit;
    else
      undefine engine_expected_q;
      undefine engine_hit_q;
    end;
    engine_read_q := read_on;
    if write_on then
      mem[write_word] := write_data;
      last_write[write_word] := write_data;
    elsif w1_accept then
      mem[word] := 1 - hold;
    elsif w2_accept then
      mem[word] := hold;
    end;

    -- tester
    if usable_slot then
      assert slots < SLOT_LIMIT "word takes too many idle slots";
      slots := slots + 1;
    end;
    r2_q := r2_accept;
    if abort_q then
      hold_valid := false;
      if stop_q then
        phase := IDLE;
      elsif aborts = ABORT_LIMIT - 1 then
        aborts := 0;
        word := next_word(word);
        phase := R1;
        slots := 0;
      else
        aborts := aborts + 1;
        phase := R1;
      end;
    elsif drop then
      hold_valid := false;
      phase := IDLE;
    else
      switch phase
      case R1:
        if r1_accept then
          phase := R1_DATA;
        end;
      case R1_DATA:
        hold := macro_q;
        hold_valid := true;
        phase := W1;
      case W1:
        if w1_accept then
          phase := R2;
        end;
      case R2:
        if r2_accept then
          phase := W2;
        end;
      case W2:
        if w2_accept then
          hold_valid := false;
          aborts := 0;
          slots := 0;
          if stop_q then
            phase := IDLE;
          else
            word := next_word(word);
            phase := R1;
          end;
        end;
      end;
    end;

    -- the abort is registered and blocks the tester from the next cycle, while the
    -- engine write itself holds the write port in its own cycle
    abort_q := abort_now;
    if phase = IDLE then
      undefine word;
      aborts := 0;
      slots := 0;
    end;

    -- control
    stop_q := control = STOP_REQUESTED;
    if control = STOP_REQUESTED & phase = IDLE & !testing then
      control := HALTED;
    elsif control_sel = 1 then
      control := STOP_REQUESTED;
    elsif control_sel >= 2 then
      control := SWEEP;
      word := control_sel - 2;
      phase := R1;
    end;

    -- idle fields
    if macro_next_valid then
      macro_q := macro_next;
    else
      undefine macro_q;
    end;
    -- a hit issued in the abort cycle reads the holding register in the next
    -- cycle, so invalidating it must not clear the data
    if !hold_valid & !hit then
      undefine hold;
    end;
  end;
end;

invariant "left collar holds the engine data"
  phase != IDLE | forall w: word_t do mem[w] = last_write[w] end;

invariant "words off test hold the last write"
  forall w: word_t do
    (phase = R2 | phase = W2) & !abort_q & w = word | mem[w] = last_write[w]
  end;

invariant "word in the window holds ~D and the holding register D"
  !((phase = R2 | phase = W2) & !abort_q)
  | (mem[word] != last_write[word] & hold_valid & hold = last_write[word]);

invariant "no tester state while left"
  phase != IDLE | (!hold_valid & !abort_q);

liveness "word boundary reachable"
  phase = IDLE | (phase = R1 & aborts = 0);
