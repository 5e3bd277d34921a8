const
  WORDS: 3;
  FIFO_DEPTH: 2;           -- cut from 4, three words still fill it

  -- A full-word write or successful SC cancels the result of an older
  -- read-modify-write of the same word that is not yet written.
  CANCEL_RMW_ON_WRITE: true;

  -- An entry that drains in the response cycle still forwards its data.
  FORWARD_FROM_DRAINING: true;

  -- A correction is dropped when the next cycle accepts a write, AMO or
  -- successful SC to the word.
  CORRECTION_DROP_ON_WRITE: true;

type
  hart_t: scalarset(2);
  word_t: 0..WORDS-1;
  val_t: 0..1;
  op_t: enum { RD, WR, LR, SC, AMOADD, AMOSWAP };
  index_t: 0..FIFO_DEPTH;

  entry_t: record
    word: word_t;
    data: val_t;
  end;

  stage_t: record
    op: op_t;
    word: word_t;
    data: val_t;             -- AMOSWAP operand
    ram_data: val_t;         -- RAM output of the read
    ram_err: boolean;        -- the RAM copy had a correctable error
    expect: val_t;           -- reference response (SC: 0 for success)
    late: boolean;           -- successful SC written in the write-back cycle
  end;

  resv_t: record
    valid: boolean;
    word: word_t;
  end;

var
  ram: array [word_t] of val_t;
  ecc: array [word_t] of boolean;
  fifo_count: index_t;
  fifo: array [0..FIFO_DEPTH-1] of entry_t;
  s1_valid: boolean;                        -- request accepted last cycle
  s1: stage_t;
  wb_valid: boolean;                        -- trailing write-back this cycle
  wb: entry_t;
  resv: array [hart_t] of resv_t;
  stall: 0..3;                              -- consecutive cycles with ready low

  -- reference state in acceptance order
  reference: array [word_t] of val_t;
  intact: array [hart_t] of resv_t;

-- HELPERS

function is_rmw(op: op_t): boolean;
begin
  return op = AMOADD | op = AMOSWAP;
end;

function rmw_result(op: op_t; old: val_t; operand: val_t): val_t;
begin
  if op = AMOADD then
    return 1 - old;
  end;
  return operand;
end;

-- newest entry for a word, FIFO_DEPTH when none
function newest_entry(w: word_t): index_t;
var found: index_t;
begin
  found := FIFO_DEPTH;
  for i: 0..FIFO_DEPTH-1 do
    if i < fifo_count & fifo[i].word = w then
      found := i;
    end;
  end;
  return found;
end;

function bank_view(w: word_t): val_t;
var i: index_t;
begin
  if wb_valid & wb.word = w then
    return wb.data;
  end;
  i := newest_entry(w);
  if i < FIFO_DEPTH then
    return fifo[i].data;
  end;
  return ram[w];
end;

procedure clear_word(w: word_t);
begin
  for h: hart_t do
    if resv[h].valid & resv[h].word = w then
      resv[h].valid := false;
      undefine resv[h].word;
    end;
    if intact[h].valid & intact[h].word = w then
      intact[h].valid := false;
      undefine intact[h].word;
    end;
  end;
end;

procedure clear_hart(h: hart_t);
begin
  resv[h].valid := false;
  undefine resv[h].word;
  intact[h].valid := false;
  undefine intact[h].word;
end;

procedure pop_head();
begin
  for i: 0..FIFO_DEPTH-1 do
    if i < FIFO_DEPTH - 1 then
      fifo[i] := fifo[i + 1];
    end;
  end;
  undefine fifo[FIFO_DEPTH - 1];
  fifo_count := fifo_count - 1;
end;

procedure push_tail(w: word_t; v: val_t);
begin
  assert fifo_count < FIFO_DEPTH "write FIFO overflow";
  fifo[fifo_count].word := w;
  fifo[fifo_count].data := v;
  fifo_count := fifo_count + 1;
end;

-- ONE CLOCK CYCLE

procedure clock(accept: boolean; op: op_t; w: word_t; v: val_t; sc_success: boolean);
var
  is_write: boolean;         -- full-word write accepted this cycle
  sc_late: boolean;          -- SC that found the FIFO full with no entry for its word
  port_read: boolean;        -- accepted request reads the RAM
  has_entry: boolean;
  write_through: boolean;
  drain: boolean;
  drain_word: word_t;
  drain_data: val_t;
  i: index_t;
  value: val_t;
  forwarded: boolean;
  correct: boolean;
  rmw_pending: boolean;
  result: val_t;
  next_s1_valid: boolean;
  next_s1: stage_t;
  next_wb_valid: boolean;
  next_wb: entry_t;
begin
  -- PORT USE
  -- The port decision reads the operation class, the FIFO count and the
  -- FIFO's word match, never the SC outcome.
  sc_late := accept & op = SC & fifo_count = FIFO_DEPTH & newest_entry(w) = FIFO_DEPTH;
  is_write := accept & (op = WR | (op = SC & sc_success & !sc_late));
  port_read := accept & (op = RD | op = LR | is_rmw(op));
  has_entry := is_write & newest_entry(w) < FIFO_DEPTH;
  write_through := accept & op = WR & fifo_count = FIFO_DEPTH & !has_entry;
  drain := !wb_valid & !port_read & fifo_count > 0 &
           !(accept & (op = WR | op = SC) & fifo_count = FIFO_DEPTH);
  if drain then
    drain_word := fifo[0].word;
    drain_data := fifo[0].data;
  else
    undefine drain_word;
    undefine drain_data;
  end;

  -- RESPONSE OF LAST CYCLE'S REQUEST
  correct := false;
  rmw_pending := false;
  undefine result;
  if s1_valid & (s1.op = RD | s1.op = LR | is_rmw(s1.op)) then
    i := newest_entry(s1.word);
    if wb_valid & wb.word = s1.word then
      value := wb.data;
      forwarded := true;
    elsif i < FIFO_DEPTH & (FORWARD_FROM_DRAINING | !(drain & i = 0)) then
      value := fifo[i].data;
      forwarded := true;
      cover "forwarded from an entry draining in the response cycle" drain & i = 0;
    else
      value := s1.ram_data;
      forwarded := false;
    end;
    assert value = s1.expect "response data differs from the acceptance order";
    correct := s1.op = RD & !forwarded & s1.ram_err;
    if is_rmw(s1.op) then
      result := rmw_result(s1.op, value, s1.data);
      rmw_pending := !(CANCEL_RMW_ON_WRITE & is_write & w = s1.word);
      cover "RMW result cancelled by a newer write" !rmw_pending;
      cover "RMW input from the trailing write-back" wb_valid & wb.word = s1.word;
    end;
  end;

  -- A late SC ignores the word read and writes its own data one cycle later.
  if s1_valid & s1.op = SC & s1.late then
    result := s1.data;
    rmw_pending := !(CANCEL_RMW_ON_WRITE & is_write & w = s1.word);
    cover "late SC cancelled by a newer write" !rmw_pending;
    cover "late SC written back" rmw_pending;
  end;

  -- ACCEPTED REQUEST, REFERENCE AND RESERVATIONS
  next_s1_valid := accept;
  undefine next_s1;
  if accept then
    next_s1.op := op;
    next_s1.late := sc_late & sc_success;
    if port_read then
      next_s1.word := w;
      next_s1.ram_data := ram[w];
      next_s1.ram_err := ecc[w];
    end;
    switch op
    case RD:
      next_s1.expect := reference[w];
    case LR:
      next_s1.expect := reference[w];
    case WR:
      reference[w] := v;
      clear_word(w);
    case SC:
      next_s1.expect := sc_success ? 0 : 1;
      if sc_late & sc_success then
        next_s1.word := w;
        next_s1.data := v;
      end;
      if sc_success then
        reference[w] := v;
        clear_word(w);
      end;
    case AMOADD, AMOSWAP:
      next_s1.expect := reference[w];
      if op = AMOSWAP then
        next_s1.data := v;
      end;
      reference[w] := rmw_result(op, reference[w], v);
      clear_word(w);
    end;
  end;

  cover "write through a full FIFO" write_through;
  cover "write to the word of the draining entry" drain & is_write & w = drain_word;
  cover "SC success" sc_success;

  -- RAM PORT
  if wb_valid then
    ram[wb.word] := wb.data;
    ecc[wb.word] := false;
  elsif write_through then
    ram[w] := v;
    ecc[w] := false;
  elsif drain then
    ram[drain_word] := drain_data;
    ecc[drain_word] := false;
  end;

  -- WRITE FIFO: drain, accepted write, RMW result, correction
  if drain then
    pop_head();
  end;

  if is_write & !write_through then
    i := newest_entry(w);
    if i < FIFO_DEPTH then
      fifo[i].data := v;
    else
      push_tail(w, v);
    end;
  end;

  next_wb_valid := false;
  undefine next_wb;
  if rmw_pending then
    i := newest_entry(s1.word);
    if i < FIFO_DEPTH then
      fifo[i].data := result;
      cover "RMW merged into a FIFO entry" true;
    else
      next_wb_valid := true;
      next_wb.word := s1.word;
      next_wb.data := result;
    end;
  end;

  cover "correction dropped for a write in the same cycle" correct &
    accept & (is_write | is_rmw(op)) & w = s1.word;
  cover "correction dropped for a full FIFO" correct & fifo_count = FIFO_DEPTH;
  if correct & fifo_count < FIFO_DEPTH &
     !(CORRECTION_DROP_ON_WRITE & accept & (is_write | is_rmw(op)) & w = s1.word) then
    cover "correction written back" true;
    i := newest_entry(s1.word);
    if i < FIFO_DEPTH then
      fifo[i].data := s1.ram_data;
    else
      push_tail(s1.word, s1.ram_data);
    end;
  end;

  -- REGISTERS
  if next_wb_valid then
    stall := stall + 1;
  else
    stall := 0;
  end;
  cover "ready low for two cycles" stall = 2;
  wb_valid := next_wb_valid;
  wb := next_wb;
  s1_valid := next_s1_valid;
  s1 := next_s1;
end;

-- RULES

rule "idle cycle"
  true
==>
begin
  clock(false, RD, 0, 0, false);
end;

-- The hart's own reservation entry is read at acceptance and updated with
-- the clock edge, after any write in the same cycle has cleared its word.
ruleset h: hart_t; op: op_t; w: word_t; v: val_t do
  rule "request accepted"
    !wb_valid &
    ((op = WR | op = SC | op = AMOSWAP) | v = 0)
  ==>
  var sc_success: boolean;
  begin
    sc_success := op = SC & resv[h].valid & resv[h].word = w;
    if op = SC then
      assert sc_success = (intact[h].valid & intact[h].word = w)
        "SC outcome differs from the reservation rule";
    end;
    clock(true, op, w, v, sc_success);
    if op = LR then
      resv[h].valid := true;
      resv[h].word := w;
      intact[h].valid := true;
      intact[h].word := w;
    end;
    if op = SC then
      clear_hart(h);
    end;
  end;
end;

-- A write cycle leaves the port free, so the head drains and writes alone
-- never hold more than one entry. Corrections are what fill the FIFO, so
-- soft errors may hit every word.
ruleset w: word_t do
  rule "soft error in the RAM"
    !ecc[w]
  ==>
  begin
    ecc[w] := true;
  end;
end;

-- START

startstate "idle"
begin
  for w: word_t do
    ram[w] := 0;
    ecc[w] := false;
    reference[w] := 0;
  end;
  fifo_count := 0;
  undefine fifo;
  s1_valid := false;
  undefine s1;
  wb_valid := false;
  undefine wb;
  for h: hart_t do
    resv[h].valid := false;
    undefine resv[h].word;
    intact[h].valid := false;
    undefine intact[h].word;
  end;
  stall := 0;
end;

-- PROPERTIES

invariant "RAM, FIFO and write-back hold the acceptance order"
  forall w: word_t do
    (s1_valid & is_rmw(s1.op) & s1.word = w)
      ? reference[w] = rmw_result(s1.op, bank_view(w), s1.data)
      : ((s1_valid & s1.op = SC & s1.late & s1.word = w)
        ? reference[w] = s1.data
        : reference[w] = bank_view(w))
  end;

invariant "one FIFO entry per word"
  forall i: 0..FIFO_DEPTH-1 do forall j: 0..FIFO_DEPTH-1 do
    (i < j & j < fifo_count) -> fifo[i].word != fifo[j].word
  end end;

invariant "write-back and FIFO entry never share a word"
  wb_valid -> newest_entry(wb.word) = FIFO_DEPTH;

invariant "reservation table matches the reference"
  forall h: hart_t do
    resv[h].valid = intact[h].valid & (resv[h].valid -> resv[h].word = intact[h].word)
  end;

invariant "ready is low for at most two cycles in a row"
  stall <= 2;

liveness "the pipeline empties and the FIFO drains"
  !s1_valid & !wb_valid & fifo_count = 0;
