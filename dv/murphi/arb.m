-- ============================================================================
-- arb.m : A/B line arbitration of one feed
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  MSGS    : 5;   -- messages published on each line
  CMAX    : 2;   -- messages per packet
  BUF     : 2;   -- packets in one elastic buffer
  DEAD_N  : 4;   -- stands in for 4,096
  FAULTS  : 2;   -- losses, duplicates, reorders and bad verdicts in a run
  GEN_MAX : 7;
  TIMEOUT : 1;   -- 0 models a hole timer that never expires

type
  line_t  : 0..1;
  msg_t   : 0..MSGS-1;
  seq_t   : 0..MSGS+CMAX;
  cnt_t   : 1..CMAX;
  buf_t   : 0..BUF-1;
  bufc_t  : 0..BUF;
  gen_t   : 0..GEN_MAX;
  fault_t : 0..FAULTS;

  -- where the packet waiting for its verdict is
  where_t : enum { W_NONE, W_BUF, W_DEC, W_DROP };

  entry_t : record
    s       : seq_t;
    c       : cnt_t;
    corrupt : boolean;
    good    : boolean;
  end;

  verdict_t : record
    where   : where_t;
    fin     : seq_t;
    corrupt : boolean;
  end;

  decode_t : record
    busy : boolean;
    ln   : line_t;
    fin  : seq_t;
    hb   : seq_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- publisher and network
  pub      : array [line_t] of seq_t;
  faults   : fault_t;

  -- arbiter
  h        : seq_t;
  pos      : array [line_t] of seq_t;
  dead     : array [line_t] of boolean;
  buf      : array [line_t] of array [buf_t] of entry_t;
  buf_n    : array [line_t] of bufc_t;
  verdict  : array [line_t] of verdict_t;
  dec      : decode_t;
  stale    : boolean;
  gen      : gen_t;

  -- host
  host_gen : gen_t;

  -- scoreboard
  decoded  : array [msg_t] of boolean;
  good     : array [msg_t] of boolean;
  reported : array [msg_t] of boolean;
  next_ok  : seq_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function committed_h () : seq_t;
begin
  if dec.busy then
    return dec.hb;
  endif;
  return h;
end;

function head_waits (l : line_t) : boolean;
begin
  return buf_n[l] > 0 & buf[l][0].s > h;
end;

procedure take_fault ();
begin
  assert faults < FAULTS "fault budget";
  faults := faults + 1;
end;

procedure buf_pop (l : line_t);
begin
  for j : buf_t do
    if j + 1 < buf_n[l] then
      buf[l][j] := buf[l][j + 1];
    endif;
  end;
  buf_n[l] := buf_n[l] - 1;
  undefine buf[l][buf_n[l]];
end;

procedure verdict_clear (l : line_t);
begin
  verdict[l].where := W_NONE;
  undefine verdict[l].fin;
  undefine verdict[l].corrupt;
end;

procedure dec_clear ();
begin
  dec.busy := false;
  undefine dec.ln;
  undefine dec.fin;
  undefine dec.hb;
end;

procedure new_cause ();
begin
  assert gen < GEN_MAX "generation range";
  stale := true;
  gen := gen + 1;
end;

procedure report (first : seq_t; fin : seq_t);
begin
  for m : msg_t do
    if m >= first & m < fin then
      reported[m] := true;
    endif;
  end;
end;

-- Messages first..fin-1 reach the decoder with a good verdict.
procedure deliver (first : seq_t; fin : seq_t);
begin
  for m : msg_t do
    if m >= first & m < fin then
      assert !good[m] "message delivered twice";
      assert m >= next_ok "message out of order";
      good[m] := true;
      next_ok := m + 1;
    endif;
  end;
end;

-- A dead line drops what it holds. Its verdict still arrives later.
procedure dead_check ();
begin
  for l : line_t do
    if !dead[l] & h >= pos[l] + DEAD_N then
      dead[l] := true;
      undefine pos[l];
      if verdict[l].where = W_BUF then
        verdict[l].where := W_DROP;
      endif;
      buf_n[l] := 0;
      undefine buf[l];
    endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  undefine buf;
  for l : line_t do
    pub[l]    := 0;
    pos[l]    := 0;
    dead[l]   := false;
    buf_n[l]  := 0;
    verdict_clear(l);
  end;
  faults := 0;
  h      := 0;
  dec_clear();
  stale    := false;
  gen      := 0;
  host_gen := 0;
  for m : msg_t do
    decoded[m]  := false;
    good[m]     := false;
    reported[m] := false;
  end;
  next_ok := 0;
end;

-- ----------------------------------------------------------------------------
-- Arbiter decisions
-- ----------------------------------------------------------------------------

-- A head that covers H or is a duplicate is decided in a cycle after its
-- header fields arrive, one head a cycle. Nothing is decided while a decoded
-- packet waits for its verdict, so a rollback never has a later decision on
-- top of it.
function decidable (l : line_t) : boolean;
begin
  return !dec.busy & buf_n[l] > 0 & buf[l][0].s <= h;
end;

function holds (l : line_t) : boolean;
begin
  return decidable(l) & buf[l][0].s + buf[l][0].c > h;
end;

-- A decidable head is decided in the next cycle, so only the other line's
-- header can come first. Losses, verdicts and host reads wait for it, which
-- only removes orders that lead to the same states.
function pending () : boolean;
begin
  return decidable(0) | decidable(1);
end;

procedure serve (l : line_t);
var
  e : entry_t;
begin
  e := buf[l][0];
  buf_pop(l);

  if e.s + e.c <= h then
    -- duplicate
    if !e.good then
      assert verdict[l].where = W_BUF "duplicate without verdict record";
      verdict[l].where := W_DROP;
    endif;

  elsif e.good then
    -- replayed with its verdict known
    deliver(h, e.s + e.c);
    h := e.s + e.c;
    if pos[l] < h then
      pos[l] := h;
    endif;
    dead_check();

  else
    -- cut through, verdict to come
    assert verdict[l].where = W_BUF "decode without verdict record";
    for m : msg_t do
      if m >= h & m < e.s + e.c then
        decoded[m] := true;
      endif;
    end;
    verdict[l].where := W_DEC;
    dec.busy := true;
    dec.ln   := l;
    dec.fin  := e.s + e.c;
    dec.hb   := h;
    h        := e.s + e.c;
  endif;
end;

-- A head holding H goes first, and line A first when both hold it.
ruleset l : line_t do
  rule "decide"
    decidable(l)
    & !(holds(1 - l) & (!holds(l) | l = 1))
  ==>
  begin
    serve(l);
  end;
end;

-- ----------------------------------------------------------------------------
-- Publisher, network and arrival at the count field
-- ----------------------------------------------------------------------------

-- Each line packs the same messages into packets of its own. A lost packet
-- never reaches the arbiter.
ruleset l : line_t; c : cnt_t do
  rule "lose"
    pub[l] + c <= MSGS & faults < FAULTS & !pending()
  ==>
  begin
    take_fault();
    pub[l] := pub[l] + c;
  end;
end;

-- A line has one verdict outstanding at a time, because a verdict comes a
-- few cycles after the last byte and the next frame's count field much later.
procedure arrive (l : line_t; s : seq_t; c : cnt_t; corrupt : boolean);
begin
  verdict[l].fin     := s + c;
  verdict[l].corrupt := corrupt;
  if dead[l] | buf_n[l] = BUF then
    verdict[l].where := W_DROP;
  else
    buf[l][buf_n[l]].s       := s;
    buf[l][buf_n[l]].c       := c;
    buf[l][buf_n[l]].corrupt := corrupt;
    buf[l][buf_n[l]].good    := false;
    buf_n[l] := buf_n[l] + 1;
    verdict[l].where := W_BUF;
  endif;
end;

-- hs = MSGS+1 keeps the header. Any other value replaces the sequence field,
-- and the frame then fails its check.
ruleset l : line_t; c : cnt_t; hs : 0..MSGS+1 do
  rule "arrive"
    verdict[l].where = W_NONE & pub[l] + c <= MSGS
    & (hs = MSGS+1 | (hs != pub[l] & faults < FAULTS))
  ==>
  var
    s : seq_t;
  begin
    s := pub[l];
    pub[l] := pub[l] + c;
    if hs = MSGS+1 then
      arrive(l, s, c, false);
    else
      take_fault();
      arrive(l, hs, c, true);
    endif;
  end;
end;

-- A late packet is any range the line has already sent. It stands for a
-- duplicate and for a packet overtaken on its own line.
ruleset l : line_t; s : msg_t; c : cnt_t do
  rule "arrive late"
    verdict[l].where = W_NONE & s + c <= pub[l] & faults < FAULTS
  ==>
  begin
    take_fault();
    arrive(l, s, c, false);
  end;
end;

-- ----------------------------------------------------------------------------
-- Frame verdict
-- ----------------------------------------------------------------------------

ruleset l : line_t; ok : boolean do
  rule "verdict"
    verdict[l].where != W_NONE
    & !pending()
    & (ok -> !verdict[l].corrupt)
    & (ok | verdict[l].corrupt | faults < FAULTS)
  ==>
  begin
    if !ok & !verdict[l].corrupt then
      take_fault();
    endif;

    switch verdict[l].where
    case W_DEC:
      assert dec.busy & dec.ln = l "verdict for a packet not in the decoder";
      if ok then
        deliver(dec.hb, dec.fin);
        if pos[l] < dec.fin then
          pos[l] := dec.fin;
        endif;
        dec_clear();
        dead_check();
      else
        -- H returns to its value before the packet
        report(dec.hb, dec.fin);
        h := dec.hb;
        dec_clear();
        new_cause();
      endif;

    case W_BUF:
      assert buf_n[l] > 0 & !buf[l][buf_n[l] - 1].good "verdict for a packet not held";
      if ok then
        buf[l][buf_n[l] - 1].good := true;
        if pos[l] < verdict[l].fin then
          pos[l] := verdict[l].fin;
        endif;
      else
        buf_n[l] := buf_n[l] - 1;
        undefine buf[l][buf_n[l]];
      endif;

    case W_DROP:
      if ok & !dead[l] then
        if pos[l] < verdict[l].fin then
          pos[l] := verdict[l].fin;
        endif;
      endif;

    else
      error "verdict with nothing outstanding";
    endswitch;

    verdict_clear(l);
  end;
end;

-- ----------------------------------------------------------------------------
-- Hole timeout and gap
-- ----------------------------------------------------------------------------

-- A hole becomes a gap only on a held packet with a good verdict, and only
-- in a cycle that decides nothing. The timer may expire at any time while
-- the hole waits, which covers every setting.
rule "gap"
  !dec.busy
  & !decidable(0) & !decidable(1)
  & exists l : line_t do
      head_waits(l) & buf[l][0].good
      & (TIMEOUT = 1
         | dead[1 - l]
         | buf_n[l] = BUF
         | (head_waits(1 - l) & buf[1 - l][0].good))
    end
==>
var
  target : seq_t;
begin
  target := MSGS + CMAX;
  for l : line_t do
    if head_waits(l) & buf[l][0].good & buf[l][0].s < target then
      target := buf[l][0].s;
    endif;
  end;
  report(h, target);
  new_cause();
  h := target;
  dead_check();
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

rule "host reads events"
  host_gen != gen & !pending()
==>
begin
  host_gen := gen;
end;

-- The clear names the newest generation the host has read.
rule "host clears stale"
  stale & !pending()
==>
begin
  if host_gen = gen then
    stale := false;
  endif;
end;

ruleset l : line_t do
  rule "host revives line"
    dead[l]
  ==>
  begin
    dead[l] := false;
    pos[l]  := committed_h();
  end;
end;

rule "idle"
  !dec.busy
  & forall l : line_t do
      pub[l] = MSGS & buf_n[l] = 0 & verdict[l].where = W_NONE
    end
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "every message below H is delivered or reported"
  forall m : msg_t do
    m < committed_h() -> (good[m] | reported[m])
  end;

invariant "every message decoded from a bad frame is reported"
  forall m : msg_t do
    (decoded[m] & !good[m] & !(dec.busy & m >= dec.hb & m < dec.fin))
    -> reported[m]
  end;

invariant "no good delivery at or above H"
  forall m : msg_t do
    good[m] -> m < committed_h()
  end;

invariant "H never passes what the lines have sent"
  committed_h() <= pub[0] | committed_h() <= pub[1];

invariant "stale until the host has read every cause"
  stale | host_gen = gen;

invariant "speculative H only while a packet is decoded"
  !dec.busy -> verdict[0].where != W_DEC & verdict[1].where != W_DEC;
