const
  WORDS: 2;
  CORE_SLOTS: 2;       -- outstanding requests per hart
  WFIFO: 1;            -- write FIFO entries at this level of detail

  -- Every SC clears the hart's remembered LR, including one that fails
  -- locally. Set to false to check the rule without it.
  SC_CLEARS_LOCAL_LR: true;

type
  hart_t: scalarset(2);
  word_t: 0..WORDS-1;
  val_t: 0..1;
  op_t: enum { RD, WR, AMO, LR, SC };

  req_t: record
    op: op_t;
    word: word_t;
  end;

  hart_state_t: record
    waiting: 0..CORE_SLOTS;                       -- requests not yet answered
    queue: array [0..CORE_SLOTS-1] of req_t;      -- oldest first
    lr_valid: boolean;                            -- LR remembered by the core
    lr_word: word_t;
    resv_valid: boolean;                          -- the bank's entry for this hart
    resv_word: word_t;
    intact: boolean;                              -- reference: no write since own LR
    intact_word: word_t;
  end;

  fifo_entry_t: record
    word: word_t;
    data: val_t;
  end;

var
  harts: array [hart_t] of hart_state_t;
  bulk_waiting: boolean;
  bulk_req: req_t;
  ram: array [word_t] of val_t;
  fifo_count: 0..WFIFO;
  fifo: array [0..WFIFO-1] of fifo_entry_t;
  reference: array [word_t] of val_t;             -- memory in acceptance order

-- BANK DATA PATH

function fifo_index(w: word_t): 0..WFIFO;
begin
  for i: 0..WFIFO-1 do
    if i < fifo_count & fifo[i].word = w then
      return i;
    end;
  end;
  return WFIFO;
end;

function bank_value(w: word_t): val_t;
var i: 0..WFIFO;
begin
  i := fifo_index(w);
  if i < WFIFO then
    return fifo[i].data;
  end;
  return ram[w];
end;

procedure clear_reservations(w: word_t);
begin
  for h: hart_t do
    if harts[h].resv_valid & harts[h].resv_word = w then
      harts[h].resv_valid := false;
      undefine harts[h].resv_word;
    end;
    if harts[h].intact & harts[h].intact_word = w then
      harts[h].intact := false;
      undefine harts[h].intact_word;
    end;
  end;
end;

-- Full-word write: combine, allocate, or write through when full. Every
-- write stores the complement of the word's value in acceptance order, so a
-- stale read or a lost write shows as a wrong bit while requests carry no
-- data.
procedure bank_write(w: word_t);
var i: 0..WFIFO;
    v: val_t;
begin
  v := 1 - reference[w];
  i := fifo_index(w);
  cover "write through a full FIFO" i = WFIFO & fifo_count = WFIFO;
  if i < WFIFO then
    fifo[i].data := v;
  elsif fifo_count < WFIFO then
    fifo[fifo_count].word := w;
    fifo[fifo_count].data := v;
    fifo_count := fifo_count + 1;
  else
    ram[w] := v;
  end;
  reference[w] := v;
  clear_reservations(w);
end;

-- Read-modify-write (add one): merge into the entry, else write the RAM.
procedure bank_amo(w: word_t);
var i: 0..WFIFO;
    old: val_t;
begin
  old := bank_value(w);
  assert old = reference[w] "AMO read a value other than the last write";
  i := fifo_index(w);
  if i < WFIFO then
    fifo[i].data := 1 - old;
  else
    ram[w] := 1 - old;
  end;
  reference[w] := 1 - old;
  clear_reservations(w);
end;

procedure bank_serve_hart(h: hart_t);
var r: req_t;
    success: boolean;
begin
  r := harts[h].queue[0];
  switch r.op
  case RD:
    assert bank_value(r.word) = reference[r.word] "read returned a value other than the last write";
  case WR:
    bank_write(r.word);
  case AMO:
    bank_amo(r.word);
  case LR:
    assert bank_value(r.word) = reference[r.word] "LR returned a value other than the last write";
    harts[h].resv_valid := true;
    harts[h].resv_word := r.word;
    harts[h].intact := true;
    harts[h].intact_word := r.word;
  case SC:
    success := harts[h].resv_valid & harts[h].resv_word = r.word;
    assert success = (harts[h].intact & harts[h].intact_word = r.word)
      "SC outcome differs from the reservation rule";
    harts[h].resv_valid := false;
    undefine harts[h].resv_word;
    harts[h].intact := false;
    undefine harts[h].intact_word;
    cover "SC success" success;
    if success then
      bank_write(r.word);
    end;
  end;

  -- the response goes to the slot reserved at issue
  for i: 0..CORE_SLOTS-2 do
    harts[h].queue[i] := harts[h].queue[i + 1];
  end;
  undefine harts[h].queue[CORE_SLOTS - 1];
  harts[h].waiting := harts[h].waiting - 1;
end;

-- HARTS

function is_atomic(op: op_t): boolean;
begin
  return op = AMO | op = LR | op = SC;
end;

ruleset h: hart_t; op: op_t; w: word_t do
  rule "hart issues"
    (!is_atomic(op) -> harts[h].waiting < CORE_SLOTS &
                       (harts[h].waiting = 0 | !is_atomic(harts[h].queue[0].op))) &
    (is_atomic(op) -> harts[h].waiting = 0)
  ==>
  begin
    if op = SC & !(harts[h].lr_valid & harts[h].lr_word = w) then
      -- the core fails the SC without a request
      cover "SC failed in the core" harts[h].lr_valid;
      assert !(harts[h].intact & harts[h].intact_word = w) "SC failed locally with a valid reservation";
      harts[h].intact := false;
      undefine harts[h].intact_word;
      if SC_CLEARS_LOCAL_LR then
        harts[h].lr_valid := false;
        undefine harts[h].lr_word;
      end;
    else
      harts[h].queue[harts[h].waiting].op := op;
      harts[h].queue[harts[h].waiting].word := w;
      harts[h].waiting := harts[h].waiting + 1;
      if op = LR then
        harts[h].lr_valid := true;
        harts[h].lr_word := w;
      end;
      if op = SC & SC_CLEARS_LOCAL_LR then
        harts[h].lr_valid := false;
        undefine harts[h].lr_word;
      end;
    end;
  end;
end;

ruleset h: hart_t do
  rule "bank serves hart"
    harts[h].waiting > 0
  ==>
  begin
    bank_serve_hart(h);
  end;
end;

-- BULK SOURCE

ruleset op: op_t; w: word_t do
  rule "bulk issues"
    (op = RD | op = WR) & !bulk_waiting
  ==>
  begin
    bulk_req.op := op;
    bulk_req.word := w;
    bulk_waiting := true;
  end;
end;

rule "bank serves bulk"
  bulk_waiting
==>
begin
  switch bulk_req.op
  case RD:
    assert bank_value(bulk_req.word) = reference[bulk_req.word] "bulk read returned a stale value";
  case WR:
    bank_write(bulk_req.word);
  else
    error "bulk source sent a scalar-only operation";
  end;
  bulk_waiting := false;
  undefine bulk_req;
end;

-- WRITE FIFO DRAIN

rule "drain"
  fifo_count > 0
==>
begin
  ram[fifo[0].word] := fifo[0].data;
  for i: 0..WFIFO-1 do
    if i < WFIFO - 1 then
      fifo[i] := fifo[i + 1];
    end;
  end;
  undefine fifo[WFIFO - 1];
  fifo_count := fifo_count - 1;
end;

-- START

startstate "idle"
begin
  for h: hart_t do
    harts[h].waiting := 0;
    undefine harts[h].queue;
    harts[h].lr_valid := false;
    undefine harts[h].lr_word;
    harts[h].resv_valid := false;
    undefine harts[h].resv_word;
    harts[h].intact := false;
    undefine harts[h].intact_word;
  end;
  bulk_waiting := false;
  undefine bulk_req;
  for w: word_t do
    ram[w] := 0;
    reference[w] := 0;
  end;
  fifo_count := 0;
  undefine fifo;
end;

-- PROPERTIES

invariant "visible memory equals the acceptance order"
  forall w: word_t do bank_value(w) = reference[w] end;

-- The bank entry may outlive the reference after a local SC failure. The
-- core's own check covers that case.
invariant "an intact reservation is held by the bank"
  forall h: hart_t do
    harts[h].intact -> (harts[h].resv_valid & harts[h].resv_word = harts[h].intact_word)
  end;

invariant "FIFO holds one entry per word"
  forall i: 0..WFIFO-1 do forall j: 0..WFIFO-1 do
    (i < j & j < fifo_count) -> fifo[i].word != fifo[j].word
  end end;

invariant "an atomic request is outstanding alone"
  forall h: hart_t do
    (harts[h].waiting > 0 & is_atomic(harts[h].queue[0].op)) -> harts[h].waiting = 1
  end;

liveness "every request is answered and the FIFO drains"
  fifo_count = 0 & !bulk_waiting &
  forall h: hart_t do harts[h].waiting = 0 end;
