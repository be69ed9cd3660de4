-- Capability exchange, message level
-- rumur options: --deadlock-detection stuck

const
  TIMEOUT_TICKS : 8;    -- 8192 ticks, scaled by 1/1024
  STALL_TICKS : 2;      -- 2048 ticks, scaled by 1/1024
  CHAN_DEPTH : 3;       -- messages in flight per direction
  MAX_AGE : 1;          -- tick boundaries a message may cross before it is delivered
  MAX_SKEW : 1;         -- ticks between the two sides entering ACTIVE
  MAX_DROPS : 1;        -- messages lost to a parity error in one run
  WIDE_WORDS : 1024;    -- enable words per side in the wide scenario
  DEEP_WORDS : 6;       -- capability words per side in the deep scenario

  -- Rule the notes left open; false gives the literal reading
  HOLD_STOPS_TIMER : true;    -- the local timer stays at zero while the local word is held

  -- CAP_RESTART messages sent when a reset ends; 1 gives the rule before the repeat
  RESTART_COPIES : 2;

  -- FIN_CAP carries the common module bit; false leaves it zero, as release 1.0 sent it
  FIN_MODULES : true;

type
  side_t : 0..1;
  word_n_t : 0..1023;
  wide_n_t : 0..WIDE_WORDS-1;
  deep_n_t : 0..DEEP_WORDS-1;
  timer_t : 0..TIMEOUT_TICKS;
  stall_t : 0..STALL_TICKS;
  age_t : 0..MAX_AGE;

  fmt_t : enum { F_RAW, F_STD, F_LAT, F_LATSPARE, F_68B };
  mux_t : enum { M_SINGLE, M_STATIC, M_DYNAMIC };

  cap_t : record
    f_raw : boolean;
    f_std : boolean;
    f_lat : boolean;
    f_latspare : boolean;
    f_68b : boolean;
    retry : boolean;
    mux_static : boolean;
    mux_dynamic : boolean;
    stack0 : boolean;
    stack1 : boolean;
    dp : boolean;
    streaming : boolean;
    modules : boolean;  -- module count minus one
  end;

  result_t : record
    fmt : fmt_t;
    retry : boolean;
    mux : mux_t;
    stack0 : boolean;
    stack1 : boolean;
    modules : boolean;
  end;

  msg_kind_t : enum { MSG_ADV, MSG_FIN, MSG_STALL, MSG_RESTART };
  msg_t : record
    kind : msg_kind_t;
    word : cap_t;       -- ADV only
    res : result_t;     -- FIN only
    age : age_t;
  end;

  chan_t : record
    n : 0..CHAN_DEPTH;
    q : array [0..CHAN_DEPTH-1] of msg_t;
  end;

  phase_t : enum {
    P_IDLE,       -- raw interface not yet ACTIVE
    P_ADV,        -- own ADV_CAP owed
    P_WAIT_ADV,   -- DP or streaming, waiting for the partner's ADV_CAP
    P_WAIT_DP,    -- UP, waiting for the DP's ADV_CAP
    P_FIN,        -- DP, FIN_CAP owed
    P_WAIT_FIN,   -- UP, waiting for FIN_CAP
    P_DONE,
    P_FAIL
  };

  cause_t : enum { C_NONE, C_TIMEOUT, C_RESOLVE, C_LINKERROR };

  adapter_t : record
    dp : boolean;
    streaming : boolean;
    hold : boolean;         -- cap_hold; software may clear it once
    caps : cap_t;
    phase : phase_t;
    timer : timer_t;        -- undefined while idle and after the end
    stall : stall_t;        -- undefined unless the local word is held
    pend : boolean;
    pend_word : cap_t;      -- undefined unless pend
    verdict : boolean;      -- UP: outcome of its own resolution, undefined outside P_ADV
    res : result_t;         -- undefined until resolved
    cause : cause_t;
    restarts : 0..RESTART_COPIES;  -- CAP_RESTART copies still to send
  end;

var
  deep : boolean;           -- deep scenario: every strap, hold, drops, few words
  restart : boolean;        -- restart scenario: side 1 is reset once and returns with another word
  reset_done : boolean;     -- side 1 has been reset
  new_word : deep_n_t;      -- restart scenario: side 1's word after its reset
  drops : 0..MAX_DROPS;
  skew : 0..MAX_SKEW;       -- ticks since the first side entered ACTIVE alone
  link_error : boolean;     -- the PHY carries LinkError to both sides
  ad : array [side_t] of adapter_t;
  ch : array [side_t] of chan_t;   -- ch[i] carries messages sent by side i

-- Local word from the enable bits; formats other than raw need retry
function make_caps(n : word_n_t; dp : boolean; streaming : boolean; two : boolean) : cap_t;
  var c : cap_t;
begin
  c.f_raw := (n % 2) = 1;
  c.retry := ((n / 32) % 2) = 1;
  c.f_std := ((n / 2) % 2) = 1 & c.retry;
  c.f_lat := ((n / 4) % 2) = 1 & c.retry;
  c.f_latspare := ((n / 8) % 2) = 1 & c.retry;
  c.f_68b := ((n / 16) % 2) = 1 & c.retry;
  c.mux_static := ((n / 64) % 2) = 1;
  c.mux_dynamic := ((n / 128) % 2) = 1;
  c.stack0 := ((n / 256) % 2) = 1;
  c.stack1 := ((n / 512) % 2) = 1;
  c.dp := dp;
  c.streaming := streaming;
  c.modules := two;
  return c;
end;

-- Deep scenario words: every format and mode outcome, and both kinds of failure
function deep_word(k : deep_n_t) : word_n_t;
begin
  switch k
    case 0 : return 1022;   -- reset value: all but raw, retry, both modes, both stacks
    case 1 : return 257;    -- raw and stack 0 only
    case 2 : return 882;    -- standard and 68B, retry, static, both stacks
    case 3 : return 548;    -- latency-optimized, retry, stack 1 only
    case 4 : return 1023;   -- everything, raw included
    else return 510;        -- every format, retry, both modes, stack 0 only
  end;
end;

-- Resolution as the design computes it
function resolve(a : cap_t; b : cap_t; var r : result_t) : boolean;
  var s0 : boolean;
  var s1 : boolean;
begin
  undefine r;
  if a.modules != b.modules then
    return false;
  end;
  r.modules := a.modules & b.modules;
  if a.f_raw & b.f_raw then
    r.fmt := F_RAW;
  elsif a.f_latspare & b.f_latspare then
    r.fmt := F_LATSPARE;
  elsif a.f_lat & b.f_lat then
    r.fmt := F_LAT;
  elsif a.f_std & b.f_std then
    r.fmt := F_STD;
  elsif a.f_68b & b.f_68b then
    r.fmt := F_68B;
  else
    return false;
  end;
  r.retry := a.retry & b.retry & r.fmt != F_RAW;
  s0 := a.stack0 & b.stack0;
  s1 := a.stack1 & b.stack1;
  if r.fmt != F_RAW & a.mux_dynamic & b.mux_dynamic & s0 & s1 then
    r.mux := M_DYNAMIC;
    r.stack0 := true;
    r.stack1 := true;
  elsif r.fmt != F_RAW & a.mux_static & b.mux_static & s0 & s1 then
    r.mux := M_STATIC;
    r.stack0 := true;
    r.stack1 := true;
  elsif s0 then
    r.mux := M_SINGLE;
    r.stack0 := true;
    r.stack1 := false;
  elsif s1 then
    r.mux := M_SINGLE;
    r.stack0 := false;
    r.stack1 := true;
  else
    undefine r;
    return false;
  end;
  return true;
end;

-- Resolution rules, stated as properties of an outcome
function both_fmt(a : cap_t; b : cap_t; f : fmt_t) : boolean;
begin
  switch f
    case F_RAW : return a.f_raw & b.f_raw;
    case F_STD : return a.f_std & b.f_std & a.retry & b.retry;
    case F_LAT : return a.f_lat & b.f_lat & a.retry & b.retry;
    case F_LATSPARE : return a.f_latspare & b.f_latspare & a.retry & b.retry;
    else return a.f_68b & b.f_68b & a.retry & b.retry;
  end;
end;

function rank(f : fmt_t) : 0..4;
begin
  switch f
    case F_RAW : return 0;
    case F_LATSPARE : return 1;
    case F_LAT : return 2;
    case F_STD : return 3;
    else return 4;
  end;
end;

function spec_can(a : cap_t; b : cap_t) : boolean;
begin
  return (exists f : fmt_t do both_fmt(a, b, f) end) &
         ((a.stack0 & b.stack0) | (a.stack1 & b.stack1)) &
         a.modules = b.modules;
end;

function spec_obeys(a : cap_t; b : cap_t; r : result_t) : boolean;
  var two : boolean;
begin
  two := a.stack0 & b.stack0 & a.stack1 & b.stack1 & r.fmt != F_RAW;
  return r.modules = a.modules & r.modules = b.modules &
         both_fmt(a, b, r.fmt) &
         (forall f : fmt_t do both_fmt(a, b, f) -> rank(r.fmt) <= rank(f) end) &
         r.retry = (a.retry & b.retry & r.fmt != F_RAW) &
         (r.mux = M_DYNAMIC) = (two & a.mux_dynamic & b.mux_dynamic) &
         (r.mux = M_STATIC) = (two & !(a.mux_dynamic & b.mux_dynamic) &
                               a.mux_static & b.mux_static) &
         (r.mux != M_SINGLE -> r.stack0 & r.stack1) &
         (r.mux = M_SINGLE -> (r.stack0 != r.stack1) &
                              r.stack0 = (a.stack0 & b.stack0) &
                              (r.stack1 -> a.stack1 & b.stack1));
end;

-- Straps that can finish: one DP and one UP, or streaming on both
function roles_ok(a : adapter_t; b : adapter_t) : boolean;
begin
  return (a.streaming & b.streaming) |
         (!a.streaming & !b.streaming & a.dp != b.dp);
end;

-- What a receiver checks in the partner's ADV_CAP
function partner_ok(a : adapter_t; w : cap_t) : boolean;
begin
  if a.streaming then
    return w.streaming;
  else
    return !w.streaming & (w.dp != a.dp);
  end;
end;

function running(a : adapter_t) : boolean;
begin
  return a.phase != P_IDLE & a.phase != P_DONE & a.phase != P_FAIL;
end;

-- The local word is held back by cap_hold
function holding(a : adapter_t) : boolean;
begin
  return a.hold & (a.phase = P_ADV | a.phase = P_WAIT_DP);
end;

function ended(a : adapter_t) : boolean;
begin
  return a.phase = P_DONE | a.phase = P_FAIL;
end;

procedure push(i : side_t; m : msg_t);
begin
  assert ch[i].n < CHAN_DEPTH "sideband queue overflow";
  ch[i].q[ch[i].n] := m;
  ch[i].n := ch[i].n + 1;
end;

procedure pop(i : side_t);
begin
  for k : 0..CHAN_DEPTH-2 do
    if k + 1 < ch[i].n then
      ch[i].q[k] := ch[i].q[k + 1];
    end;
  end;
  ch[i].n := ch[i].n - 1;
  undefine ch[i].q[ch[i].n];
end;

procedure send_adv(i : side_t);
  var m : msg_t;
begin
  undefine m;
  m.kind := MSG_ADV;
  m.word := ad[i].caps;
  m.age := 0;
  push(i, m);
end;

procedure send_stall(i : side_t);
  var m : msg_t;
begin
  undefine m;
  m.kind := MSG_STALL;
  m.age := 0;
  push(i, m);
end;

procedure fail(i : side_t; c : cause_t);
begin
  ad[i].phase := P_FAIL;
  undefine ad[i].verdict;
  ad[i].cause := c;
  undefine ad[i].timer;
  undefine ad[i].stall;
  undefine ad[i].res;
  ad[i].pend := false;
  undefine ad[i].pend_word;
  link_error := true;
end;

procedure finish(i : side_t; r : result_t);
begin
  ad[i].phase := P_DONE;
  ad[i].res := r;
  undefine ad[i].timer;
  undefine ad[i].stall;
end;

procedure begin_hold(i : side_t);
begin
  if ad[i].hold then
    ad[i].stall := 0;
  end;
end;

-- Local actions that the hardware takes within microseconds; no tick passes while one waits
function urgent(i : side_t) : boolean;
begin
  return (ad[i].phase = P_ADV & !ad[i].hold & ch[i].n < CHAN_DEPTH) |
         (ad[i].pend & (ad[i].phase = P_WAIT_ADV | ad[i].phase = P_WAIT_DP)) |
         (ad[i].phase = P_FIN & ch[i].n < CHAN_DEPTH) |
         (ad[i].restarts > 0 & ch[i].n < CHAN_DEPTH) |
         (link_error & ad[i].phase != P_FAIL);
end;

function restart_in_flight(i : side_t) : boolean;
begin
  return exists k : 0..CHAN_DEPTH-1 do k < ch[i].n & ch[i].q[k].kind = MSG_RESTART end;
end;

procedure init_side(i : side_t; n : word_n_t; dp : boolean; streaming : boolean;
                    hold : boolean; two : boolean);
begin
  undefine ad[i];
  ad[i].dp := dp;
  ad[i].streaming := streaming;
  ad[i].hold := hold;
  ad[i].caps := make_caps(n, dp, streaming, two);
  ad[i].phase := P_IDLE;
  ad[i].pend := false;
  ad[i].cause := C_NONE;
  ad[i].restarts := 0;
end;

procedure init_link();
begin
  drops := 0;
  skew := 0;
  link_error := false;
  for i : side_t do
    ch[i].n := 0;
    undefine ch[i].q;
  end;
end;

-- Wide scenario: every pair of enable words, DP against UP, one module each, no hold, no
-- ticks, no drops
ruleset n0 : wide_n_t; n1 : wide_n_t do
  startstate "wide"
    deep := false;
    restart := false;
    reset_done := false;
    undefine new_word;
    init_link();
    init_side(0, n0, true, false, false, false);
    init_side(1, n1, false, false, false, false);
  end;
end;

-- Deep scenario: every strap and hold setting over a few words, with a dropped message
ruleset k0 : deep_n_t; k1 : deep_n_t; dp0 : boolean; dp1 : boolean; st0 : boolean;
        st1 : boolean; h0 : boolean; h1 : boolean; two0 : boolean; two1 : boolean do
  startstate "deep"
    deep := true;
    restart := false;
    reset_done := false;
    undefine new_word;
    init_link();
    init_side(0, deep_word(k0), dp0, st0, h0, two0);
    init_side(1, deep_word(k1), dp1, st1, h1, two1);
  end;
end;

-- Restart scenario: side 1 advertises while side 0 is still in RESET, so side 0 keeps the
-- word. Side 1 is then reset and returns with another word, and side 0 enters ACTIVE only
-- after side 1's CAP_RESTART messages have arrived or been lost, because a sideband message
-- takes far less time than the training that brings the link back.
ruleset k0 : deep_n_t; k1 : deep_n_t; k2 : deep_n_t; st : boolean; two0 : boolean;
        two1 : boolean do
  startstate "restart"
    deep := true;
    restart := true;
    reset_done := false;
    new_word := k2;
    init_link();
    init_side(0, deep_word(k0), false, st, false, two0);
    init_side(1, deep_word(k1), true, st, false, two1);
  end;
end;

-- Side 1's reset: a new word, and the CAP_RESTART copies owed before its next advertisement
rule "reset side 1"
  restart & !reset_done & ad[1].phase != P_IDLE & ad[1].phase != P_FAIL & !link_error
==>
var dp : boolean;
var streaming : boolean;
var two : boolean;
begin
  dp := ad[1].dp;
  streaming := ad[1].streaming;
  two := ad[1].caps.modules;
  init_side(1, deep_word(new_word), dp, streaming, false, two);
  ad[1].restarts := RESTART_COPIES;
  reset_done := true;
  skew := 0;
end;

ruleset i : side_t do

  -- Raw interface enters ACTIVE from RESET
  rule "start"
    ad[i].phase = P_IDLE & !link_error & ad[i].restarts = 0 &
    (restart & i = 0 -> reset_done & ad[1].restarts = 0 & !restart_in_flight(1))
  ==>
  begin
    ad[i].timer := 0;
    skew := 0;
    if ad[i].dp | ad[i].streaming then
      ad[i].phase := P_ADV;
    else
      ad[i].phase := P_WAIT_DP;
    end;
    begin_hold(i);
  end;

  rule "send CAP_RESTART"
    ad[i].restarts > 0 & ch[i].n < CHAN_DEPTH
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := MSG_RESTART;
    m.age := 0;
    push(i, m);
    ad[i].restarts := ad[i].restarts - 1;
  end;

  rule "send ADV_CAP"
    ad[i].phase = P_ADV & !ad[i].hold & ch[i].n < CHAN_DEPTH
  ==>
  begin
    send_adv(i);
    undefine ad[i].stall;
    if ad[i].dp | ad[i].streaming then
      ad[i].phase := P_WAIT_ADV;
    elsif ad[i].verdict then
      ad[i].phase := P_WAIT_FIN;
      undefine ad[i].verdict;
    else
      fail(i, C_RESOLVE);
    end;
  end;

  rule "resolve"
    ad[i].pend & (ad[i].phase = P_WAIT_ADV | ad[i].phase = P_WAIT_DP)
  ==>
  var r : result_t;
  var ok : boolean;
  begin
    ok := partner_ok(ad[i], ad[i].pend_word) & resolve(ad[i].caps, ad[i].pend_word, r);
    ad[i].pend := false;
    undefine ad[i].pend_word;
    if ad[i].phase = P_WAIT_DP then
      -- The UP answers with its own word whatever its verdict, so the DP sees the clash too
      ad[i].verdict := ok;
      if ok then
        ad[i].res := r;
      end;
      -- A hold that began at the start goes on without restarting its stall count
      ad[i].phase := P_ADV;
    elsif !ok then
      fail(i, C_RESOLVE);
    elsif ad[i].streaming then
      finish(i, r);
    else
      ad[i].res := r;
      ad[i].phase := P_FIN;
    end;
  end;

  rule "send FIN_CAP"
    ad[i].phase = P_FIN & ch[i].n < CHAN_DEPTH
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := MSG_FIN;
    m.res := ad[i].res;
    if !FIN_MODULES then
      m.res.modules := false;
    end;
    m.age := 0;
    push(i, m);
    finish(i, ad[i].res);
  end;

  -- Deliver the oldest message from side 1-i to side i
  rule "deliver"
    ch[1 - i].n > 0
  ==>
  var m : msg_t;
  begin
    m := ch[1 - i].q[0];
    pop(1 - i);
    if ad[i].phase = P_FAIL then
      -- A failed side has requested LinkError and ignores the sideband
    else
      switch m.kind
        case MSG_ADV :
          assert ad[i].phase = P_IDLE | ad[i].phase = P_WAIT_ADV | ad[i].phase = P_WAIT_DP |
                 (ad[i].phase = P_ADV & (ad[i].dp | ad[i].streaming)) "unexpected ADV_CAP";
          -- A later ADV_CAP replaces a kept one
          assert !ad[i].pend | (restart & ad[i].phase = P_IDLE) "second ADV_CAP";
          ad[i].pend := true;
          ad[i].pend_word := m.word;
        case MSG_FIN :
          assert ad[i].phase = P_WAIT_FIN "unexpected FIN_CAP";
          if m.res = ad[i].res then
            finish(i, ad[i].res);
          else
            fail(i, C_RESOLVE);
          end;
        case MSG_STALL :
          assert ad[i].phase != P_DONE "stall after the exchange ended";
          if running(ad[i]) then
            ad[i].timer := 0;
          end;
        case MSG_RESTART :
          -- A kept ADV_CAP is dropped; a running exchange is not affected
          if ad[i].phase = P_IDLE then
            ad[i].pend := false;
            undefine ad[i].pend_word;
          end;
      end;
    end;
  end;

  -- A parity error drops the oldest message
  rule "corrupt"
    deep & drops < MAX_DROPS & ch[1 - i].n > 0
  ==>
  begin
    pop(1 - i);
    drops := drops + 1;
  end;

  rule "release cap_hold"
    ad[i].hold
  ==>
  begin
    ad[i].hold := false;
    undefine ad[i].stall;
  end;

  -- Raw LinkError reaches the other side
  rule "link error"
    link_error & ad[i].phase != P_FAIL
  ==>
  begin
    fail(i, C_LINKERROR);
  end;

end;

-- One timebase tick on both sides
rule "tick"
  deep &
  ((ad[0].phase = P_IDLE) = (ad[1].phase = P_IDLE) | skew < MAX_SKEW) &
  (running(ad[0]) | running(ad[1])) &
  !urgent(0) & !urgent(1) &
  (forall i : side_t do
     forall k : 0..CHAN_DEPTH-1 do k < ch[i].n -> ch[i].q[k].age < MAX_AGE end
   end)
==>
begin
  if (ad[0].phase = P_IDLE) != (ad[1].phase = P_IDLE) then
    skew := skew + 1;
  end;
  for i : side_t do
    for k : 0..CHAN_DEPTH-1 do
      if k < ch[i].n then
        ch[i].q[k].age := ch[i].q[k].age + 1;
      end;
    end;
  end;
  for i : side_t do
    if running(ad[i]) then
      if holding(ad[i]) then
        ad[i].stall := ad[i].stall + 1;
        if ad[i].stall = STALL_TICKS then
          send_stall(i);
          ad[i].stall := 0;
        end;
      end;
      if !(HOLD_STOPS_TIMER & holding(ad[i])) then
        ad[i].timer := ad[i].timer + 1;
        if ad[i].timer = TIMEOUT_TICKS then
          assert !(holding(ad[1 - i]) & drops = 0) "timeout while the partner stalls";
          fail(i, C_TIMEOUT);
        end;
      end;
    end;
  end;
end;

-- Nothing left to do once both sides have ended and the sideband is empty
rule "ended"
  ended(ad[0]) & ended(ad[1]) & ch[0].n = 0 & ch[1].n = 0
==>
begin
end;

invariant "both sides apply the same result"
  (ad[0].phase = P_DONE & ad[1].phase = P_DONE) -> ad[0].res = ad[1].res;

invariant "a result obeys the resolution rules"
  forall i : side_t do
    ad[i].phase = P_DONE ->
      (spec_can(ad[0].caps, ad[1].caps) & spec_obeys(ad[0].caps, ad[1].caps, ad[i].res))
  end;

invariant "clashing straps never finish"
  !roles_ok(ad[0], ad[1]) -> (ad[0].phase != P_DONE & ad[1].phase != P_DONE);

invariant "a failing resolution never finishes"
  !spec_can(ad[0].caps, ad[1].caps) -> (ad[0].phase != P_DONE & ad[1].phase != P_DONE);

invariant "a good configuration does not fail without a lost message"
  (roles_ok(ad[0], ad[1]) & spec_can(ad[0].caps, ad[1].caps) & drops = 0) ->
    (ad[0].phase != P_FAIL & ad[1].phase != P_FAIL);

invariant "one side finished and the other failed only while LinkError spreads"
  (ad[0].phase = P_DONE & ad[1].phase = P_FAIL) | (ad[1].phase = P_DONE & ad[0].phase = P_FAIL)
    -> link_error;

liveness "every exchange ends"
  ended(ad[0]) & ended(ad[1]) & ch[0].n = 0 & ch[1].n = 0;
