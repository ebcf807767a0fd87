-- ============================================================================
-- seq.m : send sequence of one order session
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  STRATS  : 2;   -- strategies mapped to the session
  ORDERS  : 3;   -- orders fired in a run
  HOSTNEW : 2;   -- new host frames in a run
  RETX    : 1;   -- host retransmissions in a run
  BADS    : 2;   -- feed frames that turn bad in a run
  RESETS  : 1;   -- port soft resets in a run
  WRITES  : 1;   -- host writes of SND_NXT in a run
  LMAX    : 2;   -- payload length of a frame, in units
  RQ      : 1;   -- session transmit records queued
  SEQ_MAX : 12;

type
  strat_t : 0..STRATS-1;
  seq_t   : 0..SEQ_MAX;
  len_t   : 1..LMAX;
  clord_t : 0..ORDERS;
  kind_t  : enum { K_ORDER, K_HOST, K_RETX };
  phase_t : enum { P_IDLE, P_GRANTED, P_WIRE };

  order_t : record
    valid : boolean;
    len   : len_t;
  end;

  host_t : record
    valid : boolean;
    seq   : seq_t;
    len   : len_t;
  end;

  frame_t : record
    phase : phase_t;
    kind  : kind_t;
    len   : len_t;
    seq   : seq_t;
    clord : clord_t;
  end;

  record_t : record
    kind    : kind_t;
    seq     : seq_t;
    len     : len_t;
    clord   : clord_t;
    aborted : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  -- session and port
  snd_nxt    : seq_t;
  clord      : clord_t;
  tx         : frame_t;
  soft_reset : boolean;
  rec        : array [0..RQ-1] of record_t;
  rec_n      : 0..RQ;

  -- requesters
  queue      : array [strat_t] of order_t;
  host_new   : host_t;
  host_retx  : host_t;

  -- what is left of the run
  orders_left : 0..ORDERS;
  host_left   : 0..HOSTNEW;
  retx_left   : 0..RETX;
  bads_left   : 0..BADS;
  resets_left : 0..RESETS;
  writes_left : 0..WRITES;

  -- host view
  host_next  : seq_t;
  host_last  : host_t;

  -- scoreboard
  good_end   : seq_t;
  clord_end  : clord_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

procedure tx_clear ();
begin
  tx.phase := P_IDLE;
  undefine tx.kind;
  undefine tx.len;
  undefine tx.seq;
  undefine tx.clord;
end;

procedure host_clear (var h : host_t);
begin
  h.valid := false;
  undefine h.seq;
  undefine h.len;
end;

-- Records are never dropped: a full queue holds the grants instead.
procedure push_record (aborted : boolean);
begin
  assert rec_n < RQ "session transmit record dropped";
  rec[rec_n].kind    := tx.kind;
  rec[rec_n].seq     := tx.seq;
  rec[rec_n].len     := tx.len;
  if tx.kind = K_ORDER then
    rec[rec_n].clord := tx.clord;
  else
    undefine rec[rec_n].clord;
  endif;
  rec[rec_n].aborted := aborted;
  rec_n := rec_n + 1;
end;

-- A frame that never reached its Start character reserved nothing. Its
-- record carries the values it would have had.
procedure drop_granted ();
begin
  if tx.kind != K_RETX then
    tx.seq := snd_nxt;
  endif;
  if tx.kind = K_ORDER then
    tx.clord := clord;
  endif;
  push_record(true);
  tx_clear();
end;

-- Error character on the wire. A retransmission reserved nothing, so it
-- rolls nothing back.
procedure abort_wire ();
begin
  if tx.kind != K_RETX then
    snd_nxt := tx.seq;
  endif;
  if tx.kind = K_ORDER then
    clord := tx.clord;
  endif;
  push_record(true);
  tx_clear();
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate "reset"
begin
  snd_nxt := 0;
  clord   := 0;
  tx_clear();
  soft_reset := false;
  undefine rec;
  rec_n := 0;

  for s : strat_t do
    queue[s].valid := false;
    undefine queue[s].len;
  end;
  host_clear(host_new);
  host_clear(host_retx);

  orders_left := ORDERS;
  host_left   := HOSTNEW;
  retx_left   := RETX;
  bads_left   := BADS;
  resets_left := RESETS;
  writes_left := WRITES;

  host_next := 0;
  host_clear(host_last);
  good_end  := 0;
  clord_end := 0;
end;

-- ----------------------------------------------------------------------------
-- Requests
-- ----------------------------------------------------------------------------

ruleset s : strat_t; l : len_t do
  rule "order fires"
    orders_left > 0 & !queue[s].valid
  ==>
  begin
    orders_left := orders_left - 1;
    queue[s].valid := true;
    queue[s].len   := l;
  end;
end;

ruleset l : len_t do
  rule "host sends new frame"
    host_left > 0 & !host_new.valid
  ==>
  begin
    host_left := host_left - 1;
    host_new.valid := true;
    host_new.len   := l;
  end;
end;

-- The host retransmits the last frame it has a good record of.
rule "host retransmits"
  retx_left > 0 & !host_retx.valid & host_last.valid
==>
begin
  retx_left := retx_left - 1;
  host_retx := host_last;
end;

-- ----------------------------------------------------------------------------
-- Scheduler grant
-- ----------------------------------------------------------------------------

-- Any requester may win, which covers round robin and the host share.
ruleset s : strat_t do
  rule "grant order"
    tx.phase = P_IDLE & !soft_reset & rec_n < RQ & queue[s].valid
  ==>
  begin
    tx.phase := P_GRANTED;
    tx.kind  := K_ORDER;
    tx.len   := queue[s].len;
    queue[s].valid := false;
    undefine queue[s].len;
  end;
end;

rule "grant host frame"
  tx.phase = P_IDLE & !soft_reset & rec_n < RQ & host_new.valid
==>
begin
  tx.phase := P_GRANTED;
  tx.kind  := K_HOST;
  tx.len   := host_new.len;
  host_clear(host_new);
end;

rule "grant retransmission"
  tx.phase = P_IDLE & !soft_reset & rec_n < RQ & host_retx.valid
==>
begin
  tx.phase := P_GRANTED;
  tx.kind  := K_RETX;
  tx.len   := host_retx.len;
  tx.seq   := host_retx.seq;
  host_clear(host_retx);
end;

-- ----------------------------------------------------------------------------
-- Transmit
-- ----------------------------------------------------------------------------

rule "start character"
  tx.phase = P_GRANTED & !soft_reset
==>
begin
  if tx.kind != K_RETX then
    assert snd_nxt + tx.len <= SEQ_MAX "sequence range";
    tx.seq  := snd_nxt;
    snd_nxt := snd_nxt + tx.len;
  endif;
  if tx.kind = K_ORDER then
    tx.clord := clord;
    clord    := clord + 1;
  endif;
  tx.phase := P_WIRE;
end;

rule "frame ends"
  tx.phase = P_WIRE
==>
begin
  switch tx.kind
  case K_ORDER:
    assert tx.seq = good_end "order sequence not contiguous";
    assert tx.clord = clord_end "client order ID not contiguous";
    good_end  := tx.seq + tx.len;
    clord_end := clord_end + 1;
  case K_HOST:
    assert tx.seq = good_end "host frame sequence not contiguous";
    good_end := tx.seq + tx.len;
  case K_RETX:
    assert tx.seq + tx.len <= good_end "retransmission past SND_NXT";
  endswitch;
  push_record(false);
  tx_clear();
end;

-- ----------------------------------------------------------------------------
-- Aborts
-- ----------------------------------------------------------------------------

-- The verdict scoreboard is consulted in the queue, at the Start character
-- and on the wire.
ruleset s : strat_t do
  rule "feed frame bad, order queued"
    bads_left > 0 & queue[s].valid
  ==>
  begin
    bads_left := bads_left - 1;
    queue[s].valid := false;
    undefine queue[s].len;
  end;
end;

rule "feed frame bad, order granted"
  bads_left > 0 & tx.phase = P_GRANTED & tx.kind = K_ORDER
==>
begin
  bads_left := bads_left - 1;
  drop_granted();
end;

rule "feed frame bad, order on the wire"
  bads_left > 0 & tx.phase = P_WIRE & tx.kind = K_ORDER
==>
begin
  bads_left := bads_left - 1;
  abort_wire();
end;

rule "port soft reset"
  resets_left > 0 & !soft_reset
==>
begin
  resets_left := resets_left - 1;
  soft_reset  := true;
  if tx.phase = P_WIRE then
    abort_wire();
  elsif tx.phase = P_GRANTED then
    drop_granted();
  endif;
end;

rule "soft reset released"
  soft_reset
==>
begin
  soft_reset := false;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------

rule "host reads record"
  rec_n > 0
==>
begin
  if rec[0].aborted & rec[0].kind != K_RETX then
    assert rec[0].seq = host_next "aborted frame not at SND_NXT";
  elsif rec[0].kind != K_RETX then
    assert rec[0].seq = host_next "host sees a sequence hole";
    host_next := rec[0].seq + rec[0].len;
    host_last.valid := true;
    host_last.seq   := rec[0].seq;
    host_last.len   := rec[0].len;
  endif;
  for i : 0..RQ-1 do
    if i + 1 < rec_n then
      rec[i] := rec[i + 1];
    endif;
  end;
  rec_n := rec_n - 1;
  undefine rec[rec_n];
end;

-- The write is served only between frames of the port and after the host
-- has read every record, so a rollback never overwrites it.
ruleset x : 0..LMAX do
  rule "host writes SND_NXT"
    writes_left > 0 & tx.phase = P_IDLE & rec_n = 0 & !host_retx.valid
    & x != snd_nxt
  ==>
  begin
    writes_left := writes_left - 1;
    snd_nxt   := x;
    good_end  := x;
    host_next := x;
    host_clear(host_last);
  end;
end;

rule "idle"
  tx.phase = P_IDLE & rec_n = 0 & !soft_reset
  & !host_new.valid & !host_retx.valid
  & forall s : strat_t do !queue[s].valid end
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "SND_NXT follows the good frames"
  (tx.phase = P_WIRE & tx.kind != K_RETX)
  ? (tx.seq = good_end & snd_nxt = good_end + tx.len)
  : snd_nxt = good_end;

invariant "CLORD follows the good orders"
  (tx.phase = P_WIRE & tx.kind = K_ORDER)
  ? (tx.clord = clord_end & clord = clord_end + 1)
  : clord = clord_end;
