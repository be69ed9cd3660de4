-- Retry protocol, two modules, message level

-- A unit is a pair of slots, module 0 and module 1, that cross the link in
-- lockstep and are numbered, stored and replayed together. Every number is
-- kept relative to the oldest unacknowledged unit, which is always 0.

const
  SEQ_N : 8;          -- 3-bit sequence space
  WIN : 3;            -- window in units
  IDX_N : 16;         -- ghost unit index, one bit wider than the sequence number
  FWD_CAP : 2;        -- units in flight towards the receiver
  REV_CAP : 1;        -- ack headers in flight towards the transmitter
  HALVES : true;      -- latency-optimized, a CRC-32 per 128-byte half of each slot
  SEPARATORS : false; -- separator NOP units in replays; too many states together with HALVES

  -- Rules of the two-module build. Each one set to false brings back its
  -- counterexample. The first judges a unit by module 0's CRCs alone, the
  -- second lets a NOP on module 0 carry the ack as a one-module NOP does, the
  -- third releases module 0's first half on its own CRC, and the fourth
  -- delivers each second half on its own CRC.
  UNIT_NEEDS_EVERY_CRC : true;
  NOP_CARRIES_NUMBER : true;
  FIRST_HALVES_TOGETHER : true;
  SECOND_HALVES_TOGETHER : true;

  -- Rules carried over from the one-module model
  DUP_ACK_IN_EPISODE : true;
  NAK_REPEAT_FILTER : true;
  RELEASE_IN_EPISODE : true;
  FIRST_HALF_ENDS_EPISODE : true;

type
  seq_t : 0..SEQ_N-1;
  idx_t : 0..IDX_N-1;
  cnt_t : 0..WIN;
  entry_t : 0..WIN-1;
  count_t : 0..3;
  module_t : 0..1;

  -- F_NUM is a numbered unit with its number in module 0's header. F_IMP is
  -- a numbered unit without one, sent only when NOP_CARRIES_NUMBER is false.
  -- F_BAD is a unit whose number cannot be used. F_TAIL is the pair of second
  -- halves of a unit whose first halves the receiver has already taken.
  fwd_kind_t : enum { F_NUM, F_IMP, F_NOP, F_BAD, F_TAIL };
  fwd_msg_t : record
    kind : fwd_kind_t;
    data : idx_t;       -- ghost index of the unit; the receiver only sees data % SEQ_N on F_NUM
    head1_bad : boolean;  -- module 1's slot, or its first half, fails; module 0's passes
    tail_bad : array [module_t] of boolean;  -- second half of each module fails
  end;

  ack_msg_t : record
    num : seq_t;
    nak : boolean;
  end;

  replay_phase_t : enum { RP_IDLE, RP_LEAD, RP_UNIT, RP_TRAIL };
  link_t : enum { L_ACTIVE, L_RETRAIN };

var
  link : link_t;
  quiet : boolean;    -- once set: no more loss, corruption, retrain requests, new units or partner traffic
  split : boolean;    -- quiet phase is 64 or 128, so the halves of a unit arrive in two beats
  rest : boolean;     -- ghost, moved only at rest

  -- transmitter; position k of the buffer holds unit k
  tx_cnt : cnt_t;
  tx_buf : array [entry_t] of idx_t;
  tx_nop0 : array [entry_t] of boolean;  -- module 0's slot of the unit is a NOP
  tx_sep : array [entry_t] of boolean;
  tx_nop_since : boolean;
  tx_count : count_t;
  rp_phase : replay_phase_t;
  rp_ptr : idx_t;
  rp_first : boolean;
  rp_sep_sent : boolean;

  -- forward channel
  fwd : array [0..FWD_CAP-1] of fwd_msg_t;
  fwd_n : 0..FWD_CAP;

  -- receiver
  rx_exp : idx_t;     -- ghost index; the receiver itself uses rx_exp % SEQ_N
  rx_episode : boolean;
  rx_last : seq_t;    -- last good numbered unit, kept only for F_IMP units
  rx_nak_pending : boolean;
  rx_ack_force : boolean;
  rx_ack_dirty : boolean;  -- the ack value differs from the last one that left
  rx_marker : seq_t;  -- number of the unit whose first halves are out, undefined when none
  rx_first_out : array [module_t] of boolean;   -- ghost: first half of the expected unit delivered
  rx_second_out : array [module_t] of boolean;  -- ghost: second half of the expected unit delivered
  rx_nak_left : boolean;  -- ghost: a NAK for the open episode has left

  -- ack header sampled on the receiver side that has not left yet, and a twin
  -- sampled in the same cycle by a second header that leaves right behind it
  hdr : ack_msg_t;
  twin : ack_msg_t;

  -- reverse channel
  rev : array [0..REV_CAP-1] of ack_msg_t;
  rev_n : 0..REV_CAP;

-- Sequence arithmetic
function seq_of (i : idx_t) : seq_t;
begin
  return i % SEQ_N;
end;

function seq_dist (a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function idx_add (i : idx_t; n : 0..IDX_N) : idx_t;
begin
  return (i + n) % IDX_N;
end;

function idx_sub (i : idx_t; n : 0..IDX_N) : idx_t;
begin
  return (i + IDX_N - n) % IDX_N;
end;

function ack_value () : seq_t;
begin
  return seq_of(idx_sub(rx_exp, 1));
end;

function ack_req () : boolean;
begin
  return rx_ack_dirty | rx_nak_pending | rx_ack_force;
end;

-- Any failure of a first half, or of a whole slot, makes the unit F_BAD
-- unless a rule switched off looks past it
function keep_failed_head () : boolean;
begin
  return !UNIT_NEEDS_EVERY_CRC | (HALVES & !FIRST_HALVES_TOGETHER);
end;

-- Channel helpers
procedure fwd_push (k : fwd_kind_t; d : idx_t);
begin
  assert fwd_n < FWD_CAP "forward channel overflow";
  fwd[fwd_n].kind := k;
  if k = F_NUM | k = F_IMP then
    fwd[fwd_n].data := d;
    if keep_failed_head() then
      fwd[fwd_n].head1_bad := false;
    end;
    if HALVES then
      fwd[fwd_n].tail_bad[0] := false;
      fwd[fwd_n].tail_bad[1] := false;
    end;
  end;
  fwd_n := fwd_n + 1;
end;

procedure fwd_remove (i : 0..FWD_CAP-1);
begin
  for j : 0..FWD_CAP-1 do
    if j >= i & j + 1 < fwd_n then
      fwd[j] := fwd[j + 1];
    end;
  end;
  fwd_n := fwd_n - 1;
  undefine fwd[fwd_n];
end;

procedure rev_remove (i : 0..REV_CAP-1);
begin
  for j : 0..REV_CAP-1 do
    if j >= i & j + 1 < rev_n then
      rev[j] := rev[j + 1];
    end;
  end;
  rev_n := rev_n - 1;
  undefine rev[rev_n];
end;

-- Renumber everything after f units were freed
procedure shift_down (f : cnt_t);
begin
  for k : 0..WIN-1 do
    if k + f < WIN & !isundefined(tx_buf[k + f]) then
      tx_buf[k] := idx_sub(tx_buf[k + f], f);
      if !NOP_CARRIES_NUMBER then
        tx_nop0[k] := tx_nop0[k + f];
      end;
      if SEPARATORS then
        tx_sep[k] := tx_sep[k + f];
      end;
    else
      undefine tx_buf[k];
      undefine tx_nop0[k];
      undefine tx_sep[k];
    end;
  end;
  if !isundefined(rp_ptr) then
    rp_ptr := idx_sub(rp_ptr, f);
  end;
  for i : 0..FWD_CAP-1 do
    if i < fwd_n & (fwd[i].kind = F_NUM | fwd[i].kind = F_IMP | fwd[i].kind = F_TAIL) then
      fwd[i].data := idx_sub(fwd[i].data, f);
    end;
  end;
  rx_exp := idx_sub(rx_exp, f);
  if !isundefined(rx_last) then
    rx_last := seq_dist(rx_last, f % SEQ_N);
  end;
  if !isundefined(rx_marker) then
    rx_marker := seq_dist(rx_marker, f % SEQ_N);
  end;
  if !isundefined(hdr.num) then
    hdr.num := seq_dist(hdr.num, f % SEQ_N);
  end;
  if !isundefined(twin.num) then
    twin.num := seq_dist(twin.num, f % SEQ_N);
  end;
  for i : 0..REV_CAP-1 do
    if i < rev_n then
      rev[i].num := seq_dist(rev[i].num, f % SEQ_N);
    end;
  end;
end;

-- Transmitter helpers. Module 0's header carries the number whatever the
-- kind of its slot, unless the one-module NOP rule is switched in.
procedure send_unit (k : entry_t);
begin
  if !NOP_CARRIES_NUMBER & tx_nop0[k] then
    fwd_push(F_IMP, tx_buf[k]);
  else
    fwd_push(F_NUM, tx_buf[k]);
  end;
end;

procedure replay_start (from : idx_t);
begin
  rp_phase := RP_LEAD;
  rp_ptr := from;
  if SEPARATORS then
    rp_first := true;
    rp_sep_sent := false;
  end;
end;

procedure replay_stop ();
begin
  rp_phase := RP_IDLE;
  undefine rp_ptr;
  undefine rp_first;
  undefine rp_sep_sent;
end;

procedure enter_retrain ();
begin
  link := L_RETRAIN;
  undefine fwd;
  fwd_n := 0;
  undefine rev;
  rev_n := 0;
  undefine hdr;
  undefine twin;
  replay_stop();
  undefine tx_count;
end;

-- Replay count: the start that wraps it requests a retrain instead
procedure replay_request (from : idx_t);
begin
  if tx_count = 3 then
    enter_retrain();
  else
    tx_count := tx_count + 1;
    replay_start(from);
  end;
end;

-- Free acknowledged units up to and including n; the oldest is unit 0
procedure free_through (n : seq_t);
var
  freed : seq_t;
begin
  freed := seq_dist(n, SEQ_N - 1);
  assert freed <= tx_cnt "ack outside the window";
  if freed > 0 then
    tx_cnt := tx_cnt - freed;
    tx_count := 0;
    shift_down(freed);
  end;
end;

-- Receiver helpers
procedure start_episode ();
begin
  if !rx_episode then
    rx_episode := true;
    rx_nak_pending := true;
    rx_nak_left := false;
  end;
  undefine rx_last;
end;

procedure end_episode ();
begin
  rx_episode := false;
  undefine rx_nak_left;
end;

procedure note_last (n : seq_t);
begin
  if !NOP_CARRIES_NUMBER then
    rx_last := n;
  end;
end;

-- The expected unit is complete once both second halves are out
procedure accept_unit (d : idx_t);
begin
  assert d = rx_exp "delivered unit out of order, lost or duplicated";
  assert rx_first_out[0] & rx_first_out[1] & rx_second_out[0] & rx_second_out[1]
    "unit accepted with a slot or half of it never delivered";
  for m : module_t do
    rx_first_out[m] := false;
    rx_second_out[m] := false;
  end;
  undefine rx_marker;
  note_last(seq_of(rx_exp));
  rx_exp := idx_add(rx_exp, 1);
  rx_ack_dirty := true;
  end_episode();
end;

procedure deliver_first (m : module_t; d : idx_t);
begin
  assert d = rx_exp & !rx_first_out[m] "first half out of order or delivered twice";
  rx_first_out[m] := true;
end;

procedure deliver_second (m : module_t; d : idx_t);
begin
  assert d = rx_exp & !rx_second_out[m] "second half out of order or delivered twice";
  assert rx_first_out[m] "second half delivered ahead of its first half";
  rx_second_out[m] := true;
end;

-- A whole unit of the standard formats, both slots at once
procedure deliver_whole (d : idx_t);
begin
  for m : module_t do
    deliver_first(m, d);
    deliver_second(m, d);
  end;
  accept_unit(d);
end;

procedure duplicate (n : seq_t; d : idx_t);
begin
  assert seq_of(d) = n "duplicate misnumbered";
  if !rx_episode then
    rx_ack_force := true;
    note_last(n);
  elsif DUP_ACK_IN_EPISODE then
    rx_ack_force := true;
  end;
end;

-- Number of a unit with good CRCs; an implicit one is discarded inside an episode
function unit_number (explicit : boolean; d : idx_t) : seq_t;
begin
  if explicit then
    return seq_of(d);
  end;
  assert !isundefined(rx_last) "implicit number with no previous unit";
  return (rx_last + 1) % SEQ_N;
end;

-- A unit of the standard formats whose module 0 slot passed. Module 1's
-- slot only matters when the unit is judged by module 0 alone.
procedure take_whole (explicit : boolean; d : idx_t; head1_bad : boolean);
var
  n : seq_t;
  dist : seq_t;
begin
  if head1_bad & UNIT_NEEDS_EVERY_CRC then
    start_episode();
    return;
  end;
  if !explicit & rx_episode then
    return;
  end;
  n := unit_number(explicit, d);
  dist := seq_dist(n, seq_of(rx_exp));
  if dist = 0 then
    if head1_bad then
      -- Module 1's slot is dropped and the unit is taken on module 0 alone
      deliver_first(0, d);
      deliver_second(0, d);
      accept_unit(d);
    else
      deliver_whole(d);
    end;
  elsif dist >= SEQ_N / 2 then
    duplicate(n, d);
  else
    start_episode();
  end;
end;

-- First halves of a latency-optimized unit whose module 0 first half passed.
-- Returns whether the second halves are to be delivered.
function take_first_halves (explicit : boolean; d : idx_t; head1_bad : boolean;
                            whole : boolean; tail_bad : boolean) : boolean;
var
  n : seq_t;
  dist : seq_t;
  released : boolean;
begin
  if head1_bad & FIRST_HALVES_TOGETHER then
    start_episode();
    return false;
  end;

  -- Number the unit
  if !explicit & rx_episode then
    return false;
  end;
  n := unit_number(explicit, d);
  dist := seq_dist(n, seq_of(rx_exp));
  if dist >= SEQ_N / 2 then
    duplicate(n, d);
    return false;
  elsif dist != 0 then
    start_episode();
    return false;
  end;

  -- Release the expected first halves unless the marker shows them out
  released := !isundefined(rx_marker) & rx_marker = n;
  if !released & (!rx_episode | RELEASE_IN_EPISODE | (whole & !tail_bad & !head1_bad)) then
    deliver_first(0, d);
    if !head1_bad then
      deliver_first(1, d);
    end;
    rx_marker := n;
    released := true;
  end;
  if head1_bad then
    -- Module 0's half went out alone; the unit still fails
    start_episode();
    return false;
  end;
  if released then
    note_last(n);
    if FIRST_HALF_ENDS_EPISODE then
      end_episode();
    end;
  end;
  return released;
end;

-- The expected unit will be sent again without the timer: a NAK for the
-- current ack point is still to reach the transmitter, or a replay or retrain
-- under way has yet to send it
function resend_coming () : boolean;
begin
  return link = L_RETRAIN
    | ((rp_phase = RP_LEAD | rp_phase = RP_UNIT) & (rp_ptr <= rx_exp | rp_ptr > tx_cnt))
    | rx_nak_pending
    | (!isundefined(hdr.num) & hdr.nak & hdr.num = ack_value())
    | (!isundefined(twin.num) & twin.nak & twin.num = ack_value())
    | exists i : 0..REV_CAP-1 do i < rev_n & rev[i].nak & rev[i].num = ack_value() end;
end;

procedure take_second_halves (deliver : boolean; d : idx_t; bad0 : boolean; bad1 : boolean);
begin
  if bad0 | bad1 then
    start_episode();
    assert !deliver | resend_coming() "second half failed and nothing but the timer resends it";
  end;
  if deliver then
    -- Each second half that passes goes out when they are not held together
    if !bad0 & (!bad1 | !SECOND_HALVES_TOGETHER) then
      deliver_second(0, d);
    end;
    if !bad1 & (!bad0 | !SECOND_HALVES_TOGETHER) then
      deliver_second(1, d);
    end;
    if !(bad0 | bad1) then
      accept_unit(d);
    end;
  end;
end;

startstate
begin
  link := L_ACTIVE;
  quiet := false;
  rest := false;
  tx_cnt := 0;
  undefine tx_buf;
  undefine tx_nop0;
  undefine tx_sep;
  if SEPARATORS then
    tx_nop_since := false;
  else
    undefine tx_nop_since;
  end;
  tx_count := 0;
  replay_stop();
  undefine fwd;
  fwd_n := 0;
  rx_exp := 0;
  rx_episode := false;
  -- The ack number after reset is the one before unit 0
  if NOP_CARRIES_NUMBER then
    undefine rx_last;
  else
    rx_last := SEQ_N - 1;
  end;
  rx_nak_pending := false;
  rx_ack_force := false;
  rx_ack_dirty := false;
  undefine rx_marker;
  for m : module_t do
    rx_first_out[m] := false;
    rx_second_out[m] := false;
  end;
  undefine rx_nak_left;
  undefine split;
  undefine hdr;
  undefine twin;
  undefine rev;
  rev_n := 0;
end;

-- Environment
-- Parity blocks move the phase of both modules together until the channel
-- turns quiet, and then it stays where it is.
ruleset phase_split : boolean do
  rule "channel becomes quiet"
    !quiet & (HALVES | !phase_split)
  ==>
  begin
    quiet := true;
    if HALVES then
      split := phase_split;
    end;
  end;
end;

-- A failure of module 0's slot, or of its first half, hides the number
ruleset i : 0..FWD_CAP-1 do
  rule "corrupt module 0 slot"
    !quiet & i < fwd_n & fwd[i].kind != F_BAD & fwd[i].kind != F_TAIL
  ==>
  begin
    fwd[i].kind := F_BAD;
    undefine fwd[i].data;
    undefine fwd[i].head1_bad;
    undefine fwd[i].tail_bad;
  end;

  rule "corrupt module 1 slot"
    !quiet & i < fwd_n & fwd[i].kind != F_BAD & fwd[i].kind != F_TAIL
    & (isundefined(fwd[i].head1_bad) | !fwd[i].head1_bad)
  ==>
  begin
    if keep_failed_head() & (fwd[i].kind = F_NUM | fwd[i].kind = F_IMP) then
      fwd[i].head1_bad := true;
    else
      fwd[i].kind := F_BAD;
      undefine fwd[i].data;
      undefine fwd[i].head1_bad;
      undefine fwd[i].tail_bad;
    end;
  end;
end;

-- With the second halves judged together only one outcome matters, so a
-- failure on either module marks both
ruleset i : 0..FWD_CAP-1; m : module_t do
  rule "corrupt second half"
    HALVES & !quiet & i < fwd_n
    & (fwd[i].kind = F_NUM | fwd[i].kind = F_IMP | fwd[i].kind = F_TAIL) & !fwd[i].tail_bad[m]
    & (m = 0 | !SECOND_HALVES_TOGETHER)
  ==>
  begin
    if SECOND_HALVES_TOGETHER then
      fwd[i].tail_bad[0] := true;
      fwd[i].tail_bad[1] := true;
    else
      fwd[i].tail_bad[m] := true;
    end;
  end;
end;

ruleset i : 0..REV_CAP-1 do
  rule "lose or corrupt ack header"
    !quiet & i < rev_n
  ==>
  begin
    rev_remove(i);
  end;
end;

rule "outside retrain request"
  !quiet & link = L_ACTIVE
==>
begin
  enter_retrain();
end;

rule "retrain done"
  link = L_RETRAIN
==>
begin
  link := L_ACTIVE;
  tx_count := 0;
  if tx_cnt > 0 then
    replay_start(0);
  end;
end;

-- Transmitter: new traffic
-- With the NOP rule on, the kind of module 0's slot changes nothing that the
-- receiver sees, so it is kept only with the rule off
ruleset nop0 : boolean do
  rule "send new unit"
    !quiet & link = L_ACTIVE & rp_phase = RP_IDLE & tx_cnt < WIN & fwd_n < FWD_CAP
    & (!NOP_CARRIES_NUMBER | !nop0)
  ==>
  begin
    assert isundefined(tx_buf[tx_cnt]) "write to the entry of an unacknowledged unit";
    tx_buf[tx_cnt] := tx_cnt;
    if !NOP_CARRIES_NUMBER then
      tx_nop0[tx_cnt] := nop0;
    end;
    if SEPARATORS then
      tx_sep[tx_cnt] := tx_nop_since;
      tx_nop_since := false;
    end;
    send_unit(tx_cnt);
    tx_cnt := tx_cnt + 1;
  end;
end;

rule "send NOP unit"
  !quiet & link = L_ACTIVE & rp_phase = RP_IDLE & fwd_n < FWD_CAP
==>
begin
  fwd_push(F_NOP, 0);
  if SEPARATORS then
    tx_nop_since := true;
  end;
end;

rule "replay timer expires"
  link = L_ACTIVE & tx_cnt > 0
==>
begin
  replay_request(0);
end;

-- Transmitter: replay sequencer
rule "replay leading NOP"
  link = L_ACTIVE & rp_phase = RP_LEAD & fwd_n < FWD_CAP
==>
begin
  fwd_push(F_NOP, 0);
  rp_phase := RP_UNIT;
end;

rule "replay skips acknowledged units"
  link = L_ACTIVE & rp_phase = RP_UNIT & rp_ptr > tx_cnt
==>
begin
  rp_ptr := 0;
end;

rule "replay reaches the newest unit"
  link = L_ACTIVE & rp_phase = RP_UNIT & rp_ptr = tx_cnt
==>
begin
  rp_phase := RP_TRAIL;
  undefine rp_ptr;
  undefine rp_first;
  undefine rp_sep_sent;
end;

rule "replay separator NOP"
  SEPARATORS & link = L_ACTIVE & rp_phase = RP_UNIT & rp_ptr < tx_cnt
  & tx_sep[rp_ptr] & !rp_first & !rp_sep_sent & fwd_n < FWD_CAP
==>
begin
  fwd_push(F_NOP, 0);
  rp_sep_sent := true;
end;

rule "replay unit"
  link = L_ACTIVE & rp_phase = RP_UNIT & rp_ptr < tx_cnt
  & (!SEPARATORS | !tx_sep[rp_ptr] | rp_first | rp_sep_sent) & fwd_n < FWD_CAP
==>
begin
  assert !isundefined(tx_buf[rp_ptr]) "replay of a free entry";
  send_unit(rp_ptr);
  rp_ptr := rp_ptr + 1;
  if SEPARATORS then
    rp_first := false;
    rp_sep_sent := false;
  end;
end;

rule "replay trailing NOP"
  link = L_ACTIVE & rp_phase = RP_TRAIL & fwd_n < FWD_CAP
==>
begin
  fwd_push(F_NOP, 0);
  replay_stop();
end;

-- Transmitter: ack and NAK headers
rule "transmitter takes ack header"
  link = L_ACTIVE & rev_n > 0
==>
var
  m : ack_msg_t;
begin
  m := rev[0];
  rev_remove(0);
  free_through(m.num);
  -- A repeat of a NAK whose replay has yet to send that unit changes nothing
  if m.nak & tx_cnt > 0
     & !(NAK_REPEAT_FILTER & (rp_phase = RP_LEAD | rp_phase = RP_UNIT) & rp_ptr = 0) then
    replay_request(0);
  end;
end;

-- Receiver
rule "receiver takes unit"
  fwd_n > 0 & fwd[0].kind != F_TAIL
  & !(HALVES & quiet & split & (fwd[0].kind = F_NUM | fwd[0].kind = F_IMP))
==>
var
  m : fwd_msg_t;
  deliver : boolean;
  head1_bad : boolean;
begin
  m := fwd[0];
  fwd_remove(0);
  head1_bad := keep_failed_head() & (m.kind = F_NUM | m.kind = F_IMP) & m.head1_bad;
  switch m.kind
  case F_BAD:
    start_episode();
  case F_NOP:
  case F_NUM, F_IMP:
    if HALVES then
      deliver := take_first_halves(m.kind = F_NUM, m.data, head1_bad, true,
                                   m.tail_bad[0] | m.tail_bad[1]);
      take_second_halves(deliver, m.data, m.tail_bad[0], m.tail_bad[1]);
    else
      take_whole(m.kind = F_NUM, m.data, head1_bad);
    end;
  case F_TAIL:
    error "second halves with no first halves";
  end;
end;

-- Split units. First halves that are to be delivered leave the second halves
-- at the head of the channel. The second halves of a dropped unit only
-- matter for their CRCs, so they are taken at once.
rule "receiver takes first halves"
  HALVES & (!quiet | split) & fwd_n > 0 & (fwd[0].kind = F_NUM | fwd[0].kind = F_IMP)
==>
var
  m : fwd_msg_t;
  head1_bad : boolean;
begin
  m := fwd[0];
  head1_bad := keep_failed_head() & m.head1_bad;
  if take_first_halves(m.kind = F_NUM, m.data, head1_bad, false, false) then
    fwd[0].kind := F_TAIL;
    undefine fwd[0].head1_bad;
  else
    fwd_remove(0);
    take_second_halves(false, m.data, m.tail_bad[0], m.tail_bad[1]);
  end;
end;

rule "receiver takes second halves"
  fwd_n > 0 & fwd[0].kind = F_TAIL
==>
var
  m : fwd_msg_t;
begin
  m := fwd[0];
  fwd_remove(0);
  take_second_halves(true, m.data, m.tail_bad[0], m.tail_bad[1]);
end;

-- Receiver side: ack headers in the reverse stream
procedure header_done (m : ack_msg_t; repeat : boolean);
begin
  assert rev_n < REV_CAP "reverse channel overflow";
  rev[rev_n] := m;
  rev_n := rev_n + 1;
  rx_ack_dirty := m.num != ack_value();
  -- Count NAKs for the open episode. A twin repeats its first header, unless
  -- a new episode started in between, and then it is that episode's NAK.
  if m.nak & rx_episode & m.num = ack_value() then
    assert repeat | !rx_nak_left "second NAK in one episode";
    rx_nak_left := true;
  end;
  -- A NAK sampled before an older episode ended does not answer the current one
  if m.nak & (!rx_episode | m.num = ack_value()) then
    rx_nak_pending := false;
  end;
  rx_ack_force := false;
end;

rule "ack header taken by partner unit"
  link = L_ACTIVE & !quiet & isundefined(hdr.num) & isundefined(twin.num)
==>
begin
  hdr.num := ack_value();
  hdr.nak := rx_nak_pending;
end;

rule "ack-carrying NOP unit"
  link = L_ACTIVE & ack_req() & isundefined(hdr.num) & isundefined(twin.num)
==>
begin
  hdr.num := ack_value();
  hdr.nak := rx_nak_pending;
end;

rule "ack header leaves"
  link = L_ACTIVE & !isundefined(hdr.num) & rev_n < REV_CAP
==>
begin
  header_done(hdr, false);
  undefine hdr;
end;

rule "ack header leaves with a twin behind it"
  link = L_ACTIVE & !quiet & !isundefined(hdr.num) & rev_n < REV_CAP
==>
begin
  twin := hdr;
  header_done(hdr, false);
  undefine hdr;
end;

rule "twin header leaves"
  link = L_ACTIVE & !isundefined(twin.num) & rev_n < REV_CAP
==>
begin
  header_done(twin, true);
  undefine twin;
end;

-- Every unit delivered and acknowledged with the channel quiet. The rule
-- moves a ghost bit, so only other states can end up with no move, which the
-- verifier reports as a deadlock.
rule "at rest"
  quiet & tx_cnt = 0 & rx_exp = 0
==>
begin
  rest := !rest;
end;

-- Safety
invariant "window never exceeded"
  tx_cnt <= WIN;

invariant "stored entries are exactly the unacknowledged units"
  forall k : entry_t do
    (k < tx_cnt) = !isundefined(tx_buf[k])
    & (k < tx_cnt -> tx_buf[k] = k)
  end;

invariant "receiver neither behind the acknowledged nor ahead of the sent units"
  rx_exp <= tx_cnt;

invariant "the marker names the expected unit exactly while its first halves are out"
  isundefined(rx_marker) = !(rx_first_out[0] | rx_first_out[1])
  & (!isundefined(rx_marker) -> rx_marker = seq_of(rx_exp));

invariant "no second half out ahead of the unit's acceptance"
  !(rx_second_out[0] & rx_second_out[1]);

invariant "an open episode owes its NAK until one has left"
  rx_episode -> (rx_nak_pending | rx_nak_left);

-- Progress: from every state the sent data can still be delivered and acknowledged
liveness "every sent unit is delivered and acknowledged once the channel is quiet"
  !quiet | (tx_cnt = 0 & rx_exp = 0);

-- Reachability of the cases the model is meant to exercise
cover "window full" tx_cnt = WIN;
cover "NAK during a replay"
  rev_n > 0 & rev[0].nak & rp_phase = RP_UNIT;
cover "replay with a separator pending"
  !SEPARATORS | (rp_phase = RP_UNIT & rp_sep_sent);
cover "duplicate forces an ack" rx_ack_force & !rx_nak_pending;
cover "retrain with a full window" link = L_RETRAIN & tx_cnt = WIN;
cover "NAK repeated by a twin header" rev_n > 0 & rev[0].nak & !isundefined(twin.num) & twin.nak;
cover "replay skips an acknowledged unit" rp_phase = RP_UNIT & rp_ptr > tx_cnt;
cover "expected unit with a NOP on module 0 inside an episode"
  NOP_CARRIES_NUMBER | rx_episode & fwd_n > 0 & fwd[0].kind = F_IMP & fwd[0].data = rx_exp;
cover "expected unit with only module 1 failing"
  !keep_failed_head() | fwd_n > 0 & fwd[0].kind = F_NUM & fwd[0].data = rx_exp & fwd[0].head1_bad;
cover "first halves out, one module's second half failing"
  !HALVES | SECOND_HALVES_TOGETHER
  | fwd_n > 0 & fwd[0].kind = F_TAIL & fwd[0].tail_bad[0] != fwd[0].tail_bad[1];
cover "first halves out, second halves failing"
  !HALVES | fwd_n > 0 & fwd[0].kind = F_TAIL & fwd[0].tail_bad[1];
cover "expected unit inside an episode with its first halves out"
  !HALVES | rx_episode & rx_first_out[0] & fwd_n > 0 & fwd[0].kind = F_NUM & fwd[0].data = rx_exp;
cover "expected unit split inside an episode"
  !HALVES | quiet & split & rx_episode & !rx_first_out[0] & fwd_n > 0 & fwd[0].kind = F_NUM
  & fwd[0].data = rx_exp;
cover "retrain with first halves out" !HALVES | link = L_RETRAIN & rx_first_out[0];
