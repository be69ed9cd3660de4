-- Parity negotiation, message level
-- rumur options: --deadlock-detection stuck

-- A request number is kept as its age: 0 for the sender's latest request and
-- OLDEST for every request before it (with DROP_OLD, 1 for the one before and
-- 2 for older ones). Every message and held request that carries a side's
-- number ages when that side issues a new request, so runs that differ only
-- in how many retrains have passed collapse into one state. Retrains, losses,
-- resets and PARITY writes therefore need no bound.

-- A reset restarts the numbers at 0, so a number issued before the sender's
-- latest reset can equal any later one. Such a number is kept as STALE and
-- matches every number it is compared with. A stale answer that is not taken
-- for the current request behaves like a lost one, which the model has anyway.

-- A message goes into the sideband when it arises, and one that finds the
-- sideband full is lost. A request that the adapter leaves unanswered because
-- its answer to an earlier one has not left yet is lost in the same way.
-- CAP_RESTART waits at its sender in a class below the parity messages, so a
-- parity message that arises later can overtake it.

const
  CHAN_DEPTH : 2;       -- messages in flight per direction
  RESENDS : 3;          -- resends before the timeout (2048 to 6144 ticks, timeout at 8192)
  OLDEST : 1;           -- age of every earlier request; 2 is needed with DROP_OLD
  STALE : OLDEST + 1;   -- a number from before its sender's latest reset
  RESTART_COPIES : 2;   -- CAP_RESTART copies per reset or RESET entry

  -- Rule switches. REQUEST_ALWAYS and RX_FOLLOWS_LAST both false give the
  -- negotiation as it was first specified, and DROP_OLD true with both false
  -- the first candidate fix.
  REQUEST_ALWAYS : true;    -- every retrain sends a request, with N code 3 for no parity
  RX_FOLLOWS_LAST : true;   -- a PAR_NAK decision clears the receive state
  DROP_OLD : false;         -- drop a request not newer than one answered in an earlier retrain
  HOLD_OUTSIDE : true;      -- hold a request outside RETRAIN; false answers PAR_NAK outside ACTIVE
  HOLD_SURVIVES_RESET : false;  -- keep a held request through RESET and CAP_RESTART
  ACK_OFF_ENABLES : false;      -- a PAR_ACK turns parity on even for a request with code 3

  -- Link properties the rule relies on. Each of them changed gives a counterexample.
  IN_ORDER : true;          -- the sideband keeps the order of each direction
  EXIT_TOGETHER : true;     -- RETRAIN ends in ACTIVE only when both sides ask for it
  UNPAIRED_RETRAIN : false; -- true lets the link enter RETRAIN before both sides left it

  -- Environment
  RESETS : true;            -- either adapter can be reset at any time
  SKIP_RESET : true;        -- the partner of a reset side can train from a state other than RESET
  LATE_STALE : false;       -- a message can wait in the sideband through a reset and training
  RESTART_BOTH_LOST : false; -- both CAP_RESTART copies of a pair can be lost; fails with SKIP_RESET

type
  side_t : 0..1;
  age_t : 0..STALE;
  code_t : 0..1;            -- two N codes stand for the three
  slot_t : 0..CHAN_DEPTH-1;

  raw_t : enum { R_ACTIVE, R_RETRAIN, R_DOWN, R_RESET };
  kind_t : enum { M_REQ, M_ACK, M_NAK, M_RESTART };

  msg_t : record
    kind : kind_t;
    age : age_t;            -- the request's number, or the answered request's
    on : boolean;           -- PAR_REQ only: the sender asks for parity
    code : code_t;          -- PAR_REQ only
    last_copy : boolean;    -- CAP_RESTART only
  end;

  chan_t : record
    n : 0..CHAN_DEPTH;
    q : array [slot_t] of msg_t;
  end;

  adapter_t : record
    view : raw_t;           -- raw status as this side sees it
    in_reset : boolean;

    -- CAP_RESTART copies waiting to be sent
    restarts : 0..RESTART_COPIES;

    -- own request; on and req_code are PARITY as sampled in the first RETRAIN cycle
    on : boolean;
    req_code : code_t;
    wait : boolean;
    resends : 0..RESENDS;
    failed : boolean;

    -- request held until RETRAIN
    held : boolean;
    held_msg : msg_t;

    -- negotiated state, and the enable sampled for it
    tx_en : boolean;
    tx_code : code_t;
    rx_en : boolean;
    rx_code : code_t;
    sampled_en : boolean;

    -- first candidate: newest request answered, and the newest from earlier retrains
    last_valid : boolean;
    last : age_t;
    prev_valid : boolean;
    prev : age_t;
  end;

var
  phy : raw_t;
  ad : array [side_t] of adapter_t;
  ch : array [side_t] of chan_t;   -- ch[i] carries messages sent by side i

procedure send(i : side_t; m : msg_t);
begin
  if ch[i].n < CHAN_DEPTH then
    ch[i].q[ch[i].n] := m;
    ch[i].n := ch[i].n + 1;
  end;
end;

procedure remove(i : side_t; k : slot_t);
begin
  for j : slot_t do
    if j >= k & j + 1 < ch[i].n then
      ch[i].q[j] := ch[i].q[j + 1];
    end;
  end;
  ch[i].n := ch[i].n - 1;
  undefine ch[i].q[ch[i].n];
end;

function older(a : age_t) : age_t;
begin
  if a = STALE then
    return STALE;
  elsif a < OLDEST then
    return a + 1;
  else
    return OLDEST;
  end;
end;

function carries_request_number(m : msg_t; sender_is_owner : boolean) : boolean;
begin
  if sender_is_owner then
    return m.kind = M_REQ;
  else
    return m.kind = M_ACK | m.kind = M_NAK;
  end;
end;

-- Side i takes a new number: everything that carries its numbers ages
procedure new_number(i : side_t);
begin
  for k : slot_t do
    if k < ch[i].n & carries_request_number(ch[i].q[k], true) then
      ch[i].q[k].age := older(ch[i].q[k].age);
    end;
    if k < ch[1 - i].n & carries_request_number(ch[1 - i].q[k], false) then
      ch[1 - i].q[k].age := older(ch[1 - i].q[k].age);
    end;
  end;
  if ad[1 - i].held then
    ad[1 - i].held_msg.age := older(ad[1 - i].held_msg.age);
  end;
  if ad[1 - i].last_valid then
    ad[1 - i].last := older(ad[1 - i].last);
  end;
  if ad[1 - i].prev_valid then
    ad[1 - i].prev := older(ad[1 - i].prev);
  end;
end;

-- Side i is reset: every number it issued so far becomes stale
procedure numbers_restart(i : side_t);
begin
  for k : slot_t do
    if k < ch[i].n & carries_request_number(ch[i].q[k], true) then
      ch[i].q[k].age := STALE;
    end;
    if k < ch[1 - i].n & carries_request_number(ch[1 - i].q[k], false) then
      ch[1 - i].q[k].age := STALE;
    end;
  end;
  if ad[1 - i].held then
    ad[1 - i].held_msg.age := STALE;
  end;
  if ad[1 - i].last_valid then
    ad[1 - i].last := STALE;
  end;
  if ad[1 - i].prev_valid then
    ad[1 - i].prev := STALE;
  end;
end;

procedure send_request(i : side_t);
  var m : msg_t;
begin
  undefine m;
  m.kind := M_REQ;
  m.age := 0;
  m.on := ad[i].on;
  m.code := ad[i].req_code;
  send(i, m);
end;

-- Answer a request in RETRAIN
procedure decide(i : side_t; r : msg_t);
  var ack : boolean;
  var m : msg_t;
begin
  ack := ad[i].on & (r.on | !REQUEST_ALWAYS);
  if ack then
    ad[i].rx_en := true;
    ad[i].rx_code := r.code;
  elsif RX_FOLLOWS_LAST then
    ad[i].rx_en := false;
    undefine ad[i].rx_code;
  end;
  if DROP_OLD & (!ad[i].last_valid | r.age < ad[i].last) then
    ad[i].last_valid := true;
    ad[i].last := r.age;
  end;
  undefine m;
  if ack then
    m.kind := M_ACK;
  else
    m.kind := M_NAK;
  end;
  m.age := r.age;
  send(i, m);
end;

procedure send_nak(i : side_t; r : msg_t);
  var m : msg_t;
begin
  undefine m;
  m.kind := M_NAK;
  m.age := r.age;
  send(i, m);
end;

procedure release_held(i : side_t);
begin
  if ad[i].held then
    ad[i].held := false;
    decide(i, ad[i].held_msg);
    undefine ad[i].held_msg;
  end;
end;

procedure drop_held(i : side_t);
begin
  if !HOLD_SURVIVES_RESET then
    ad[i].held := false;
    undefine ad[i].held_msg;
  end;
end;

procedure clear_request(i : side_t);
begin
  ad[i].wait := false;
  ad[i].resends := 0;
  ad[i].failed := false;
  undefine ad[i].on;
  undefine ad[i].req_code;
end;

procedure clear_state(i : side_t);
begin
  ad[i].tx_en := false;
  undefine ad[i].tx_code;
  ad[i].rx_en := false;
  undefine ad[i].rx_code;
  ad[i].sampled_en := false;
end;

-- First RETRAIN cycle: clear the states, sample PARITY, issue the request and
-- answer a held request
procedure enter_retrain(i : side_t; en : boolean; code : code_t);
begin
  ad[i].view := R_RETRAIN;
  clear_state(i);
  ad[i].sampled_en := en;
  ad[i].on := en;
  ad[i].req_code := code;
  if REQUEST_ALWAYS | en then
    new_number(i);
    ad[i].wait := true;
    send_request(i);
  end;
  if DROP_OLD then
    ad[i].prev_valid := ad[i].last_valid;
    if ad[i].last_valid then
      ad[i].prev := ad[i].last;
    end;
  end;
  release_held(i);
end;

-- Leave ACTIVE or RETRAIN for a state other than RESET
procedure go_down(i : side_t);
begin
  ad[i].view := R_DOWN;
  clear_request(i);
  clear_state(i);
  if !HOLD_OUTSIDE & ad[i].held then
    ad[i].held := false;
    send_nak(i, ad[i].held_msg);
    undefine ad[i].held_msg;
  end;
end;

procedure receive(i : side_t; m : msg_t);
begin
  if ad[i].in_reset then
    return;
  end;
  switch m.kind
    case M_RESTART :
      drop_held(i);
    case M_REQ :
      if ad[i].view = R_RESET & !HOLD_SURVIVES_RESET then
        -- not held while the raw interface is in RESET
      elsif ad[i].view != R_RETRAIN & (HOLD_OUTSIDE | ad[i].view != R_DOWN) then
        ad[i].held := true;
        ad[i].held_msg := m;
      elsif ad[i].view = R_DOWN then
        send_nak(i, m);
      elsif DROP_OLD & ad[i].prev_valid & m.age >= ad[i].prev then
        -- first candidate: a number not newer than one answered before is late
      else
        decide(i, m);
      end;
    else
      if ad[i].view = R_RETRAIN & ad[i].wait & (m.age = 0 | m.age = STALE) then
        ad[i].wait := false;
        ad[i].tx_en := m.kind = M_ACK & (ad[i].on | ACK_OFF_ENABLES);
        if ad[i].tx_en then
          ad[i].tx_code := ad[i].req_code;
        end;
      end;
  end;
end;

procedure init_side(i : side_t);
begin
  undefine ad[i];
  ad[i].view := R_ACTIVE;
  ad[i].in_reset := false;
  ad[i].restarts := 0;
  clear_request(i);
  ad[i].held := false;
  clear_state(i);
  ad[i].last_valid := false;
  ad[i].prev_valid := false;
end;

-- Both sides ACTIVE after bring-up, with parity off
startstate
  phy := R_ACTIVE;
  for i : side_t do
    init_side(i);
    ch[i].n := 0;
    undefine ch[i].q;
  end;
end;

-- One link state for both sides. Each side sees RETRAIN entry and exit, and
-- RESET entry after an adapter reset, in a step of its own, and the other
-- changes together. R_DOWN stands for every state other than ACTIVE, RETRAIN
-- and RESET: LinkError, L1, L2, LinkReset and Disabled.
function settled() : boolean;
begin
  return ad[0].view = phy & ad[1].view = phy;
end;

function exit_requested(i : side_t) : boolean;
begin
  return ad[i].view = R_RETRAIN & !ad[i].wait & !ad[i].failed;
end;

-- A CAP_RESTART, or a message from before a reset, is still on its way
function reset_traffic_pending() : boolean;
begin
  for i : side_t do
    if ad[i].restarts > 0 then
      return true;
    end;
    for k : slot_t do
      if k < ch[i].n then
        if ch[i].q[k].kind = M_RESTART then
          return true;
        elsif ch[i].q[k].age = STALE & !LATE_STALE then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

rule "retrain"
  phy = R_ACTIVE &
  (settled() | (UNPAIRED_RETRAIN & (ad[0].view = R_ACTIVE | ad[1].view = R_ACTIVE)))
==>
begin
  phy := R_RETRAIN;
end;

rule "retrain exit"
  phy = R_RETRAIN & settled() &
  (EXIT_TOGETHER -> exit_requested(0) & exit_requested(1)) &
  (exit_requested(0) | exit_requested(1))
==>
begin
  phy := R_ACTIVE;
end;

-- LinkError after a timeout, or a PHY that ends the retrain in LinkError, or a
-- power state or LinkError from ACTIVE
rule "leave ACTIVE and RETRAIN"
  (phy = R_ACTIVE | phy = R_RETRAIN) & settled()
==>
begin
  phy := R_DOWN;
  for i : side_t do
    go_down(i);
  end;
end;

rule "train"
  phy = R_DOWN & settled()
==>
begin
  phy := R_ACTIVE;
  for i : side_t do
    ad[i].view := R_ACTIVE;
  end;
end;

-- A power state ends through RETRAIN
rule "wake"
  phy = R_DOWN & settled()
==>
begin
  phy := R_RETRAIN;
end;

-- LinkError, LinkReset and Disabled end in RESET
rule "link reset"
  phy = R_DOWN & settled()
==>
begin
  phy := R_RESET;
end;

-- Training after RESET takes far longer than a sideband message, so every
-- message from before a reset has arrived or been lost by then. A side that
-- did not see RESET trains from the state it saw.
rule "train from RESET"
  phy = R_RESET & !reset_traffic_pending() &
  (forall i : side_t do
     !ad[i].in_reset & (ad[i].view = R_RESET | (SKIP_RESET & ad[i].view = R_DOWN))
   end) &
  (ad[0].view = R_RESET | ad[1].view = R_RESET)
==>
begin
  phy := R_ACTIVE;
  for i : side_t do
    ad[i].view := R_ACTIVE;
  end;
end;

ruleset i : side_t do

  -- PARITY can be written at any time, so the sampled value is any value
  ruleset e : boolean; c : code_t do
    rule "see RETRAIN"
      phy = R_RETRAIN & ad[i].view != R_RETRAIN
    ==>
    begin
      enter_retrain(i, e, c);
    end;
  end;

  rule "see ACTIVE"
    phy = R_ACTIVE & ad[i].view = R_RETRAIN
  ==>
  begin
    ad[i].view := R_ACTIVE;
    clear_request(i);
  end;

  rule "resend"
    ad[i].view = R_RETRAIN & ad[i].wait & ad[i].resends < RESENDS
  ==>
  begin
    ad[i].resends := ad[i].resends + 1;
    send_request(i);
  end;

  rule "request timeout"
    ad[i].view = R_RETRAIN & ad[i].wait & ad[i].resends = RESENDS
  ==>
  begin
    ad[i].wait := false;
    ad[i].failed := true;
  end;

  -- Adapter reset: its numbers restart and its unsent messages are gone, but
  -- what is already in the sideband stays there
  rule "reset"
    RESETS & !ad[i].in_reset
  ==>
  begin
    numbers_restart(i);
    init_side(i);
    ad[i].in_reset := true;
    ad[i].view := R_RESET;
    phy := R_RESET;
  end;

  rule "reset ends"
    ad[i].in_reset
  ==>
  begin
    ad[i].in_reset := false;
    ad[i].restarts := RESTART_COPIES;
  end;

  -- The partner of a reset side sees the link go to RESET, or first to
  -- LinkError or another state
  rule "see RESET"
    phy = R_RESET & !ad[i].in_reset & ad[i].view != R_RESET
  ==>
  begin
    ad[i].view := R_RESET;
    clear_request(i);
    clear_state(i);
    drop_held(i);
    ad[i].restarts := RESTART_COPIES;
  end;

  rule "see the link lost"
    phy = R_RESET & (ad[i].view = R_ACTIVE | ad[i].view = R_RETRAIN)
  ==>
  begin
    go_down(i);
  end;

  -- CAP_RESTART waits at its sender until the sideband has room
  rule "send CAP_RESTART"
    ad[i].restarts > 0 & !ad[i].in_reset & ch[i].n < CHAN_DEPTH
  ==>
  var m : msg_t;
  begin
    undefine m;
    m.kind := M_RESTART;
    m.last_copy := ad[i].restarts = 1;
    send(i, m);
    ad[i].restarts := ad[i].restarts - 1;
  end;

  -- Deliver a message from side 1-i to side i, the oldest unless IN_ORDER is false
  ruleset k : slot_t do
    rule "deliver"
      k < ch[1 - i].n & (IN_ORDER -> k = 0)
    ==>
    var m : msg_t;
    begin
      m := ch[1 - i].q[k];
      remove(1 - i, k);
      receive(i, m);
    end;
  end;

  -- A corrupted message is dropped when it arrives. Unless RESTART_BOTH_LOST,
  -- the second CAP_RESTART of a pair is not lost.
  rule "lose"
    ch[1 - i].n > 0 &
    (RESTART_BOTH_LOST | ch[1 - i].q[0].kind != M_RESTART | !ch[1 - i].q[0].last_copy)
  ==>
  begin
    remove(1 - i, 0);
  end;

end;

-- Both sides see ACTIVE: the sender inserts parity exactly when the receiver expects it, with
-- the same N. A message that waits through a reset and the training after it can break this
-- until the next retrain, as the specification states, so LATE_STALE leaves it out.
invariant "both sides agree on each direction in ACTIVE"
  LATE_STALE |
  forall i : side_t do
    (ad[i].view = R_ACTIVE & ad[1 - i].view = R_ACTIVE) ->
      (ad[i].tx_en = ad[1 - i].rx_en &
       (ad[i].tx_en -> ad[i].tx_code = ad[1 - i].rx_code))
  end;

invariant "a side inserts parity only with its sampled enable set"
  forall i : side_t do
    ad[i].tx_en -> ad[i].sampled_en
  end;

liveness "the link returns to ACTIVE"
  phy = R_ACTIVE & settled();

cover "a late request reaches a side in RETRAIN"
  exists i : side_t do
    ad[i].view = R_RETRAIN & ch[1 - i].n > 0 & ch[1 - i].q[0].kind = M_REQ & ch[1 - i].q[0].age != 0
  end;
cover "a late answer reaches a waiting requester"
  exists i : side_t do
    ad[i].view = R_RETRAIN & ad[i].wait & ch[1 - i].n > 0 &
    (ch[1 - i].q[0].kind = M_ACK | ch[1 - i].q[0].kind = M_NAK) & ch[1 - i].q[0].age != 0
  end;
cover "a late request is held at retrain entry"
  exists i : side_t do
    phy = R_RETRAIN & ad[i].held & ad[i].held_msg.age != 0
  end;
cover "parity on in both directions with different N"
  phy = R_ACTIVE & settled() & ad[0].tx_en & ad[1].tx_en & ad[0].tx_code != ad[1].tx_code;
cover "a stale request is held outside RESET"
  exists i : side_t do
    ad[i].held & ad[i].held_msg.age = STALE & ad[i].view != R_RESET
  end;
cover "a CAP_RESTART reaches a side that holds a stale request"
  exists i : side_t do
    ad[i].held & ad[i].held_msg.age = STALE & ch[1 - i].n > 0 & ch[1 - i].q[0].kind = M_RESTART
  end;
cover "a CAP_RESTART reaches a side that holds a current request"
  exists i : side_t do
    ad[i].held & ad[i].held_msg.age = 0 & ch[1 - i].n > 0 & ch[1 - i].q[0].kind = M_RESTART
  end;
cover "a stale request reaches a side in RETRAIN"
  exists i : side_t do
    ad[i].view = R_RETRAIN & ch[1 - i].n > 0 & ch[1 - i].q[0].kind = M_REQ &
    ch[1 - i].q[0].age = STALE
  end;
