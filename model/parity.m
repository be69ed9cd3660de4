-- Parity negotiation, message level
-- rumur options: --deadlock-detection stuck

-- A request number is kept as its age: 0 for the sender's latest request and
-- OLDEST for every request before it (with DROP_OLD, 1 for the one before and
-- 2 for older ones). Every message and held request that carries a side's
-- number ages when that side issues a new request, so runs that differ only
-- in how many retrains have passed collapse into one state. Retrains, losses
-- and PARITY writes therefore need no bound.

-- A message goes into the sideband when it arises, and one that finds the
-- sideband full is lost. A request that the adapter leaves unanswered because
-- its answer to an earlier one has not left yet is lost in the same way.

const
  CHAN_DEPTH : 2;       -- messages in flight per direction
  RESENDS : 3;          -- resends before the timeout (2048 to 6144 ticks, timeout at 8192)
  OLDEST : 1;           -- age of every earlier request; 2 is needed with DROP_OLD

  -- Rule switches. REQUEST_ALWAYS and RX_FOLLOWS_LAST both false give the
  -- negotiation as it was first specified, and DROP_OLD true with both false
  -- the first candidate fix.
  REQUEST_ALWAYS : true;    -- every retrain sends a request, with N code 3 for no parity
  RX_FOLLOWS_LAST : true;   -- a PAR_NAK decision clears the receive state
  DROP_OLD : false;         -- drop a request not newer than one answered in an earlier retrain
  HOLD_OUTSIDE : true;      -- hold a request outside RETRAIN; false answers PAR_NAK outside ACTIVE

  -- Link properties the rule relies on. Each of them false gives a counterexample.
  IN_ORDER : true;          -- the sideband keeps the order of each direction
  EXIT_TOGETHER : true;     -- RETRAIN ends in ACTIVE only when both sides ask for it

type
  side_t : 0..1;
  age_t : 0..OLDEST;
  code_t : 0..1;            -- two N codes stand for the three
  slot_t : 0..CHAN_DEPTH-1;

  raw_t : enum { R_ACTIVE, R_RETRAIN, R_DOWN };
  kind_t : enum { M_REQ, M_ACK, M_NAK };

  msg_t : record
    kind : kind_t;
    age : age_t;            -- the request's number, or the answered request's
    on : boolean;           -- PAR_REQ only: the sender asks for parity
    code : code_t;          -- PAR_REQ only
  end;

  chan_t : record
    n : 0..CHAN_DEPTH;
    q : array [slot_t] of msg_t;
  end;

  adapter_t : record
    view : raw_t;           -- raw status as this side sees it

    -- own request; on and req_code are PARITY as sampled in the first RETRAIN cycle
    on : boolean;
    req_code : code_t;
    wait : boolean;
    resends : 0..RESENDS;
    failed : boolean;

    -- request held until RETRAIN
    held : boolean;
    held_msg : msg_t;

    -- negotiated state
    tx_en : boolean;
    tx_code : code_t;
    rx_en : boolean;
    rx_code : code_t;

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
  if a < OLDEST then
    return a + 1;
  else
    return OLDEST;
  end;
end;

-- Side i takes a new number: everything that carries its numbers ages
procedure new_number(i : side_t);
begin
  for k : slot_t do
    if k < ch[i].n & ch[i].q[k].kind = M_REQ then
      ch[i].q[k].age := older(ch[i].q[k].age);
    end;
    if k < ch[1 - i].n & ch[1 - i].q[k].kind != M_REQ then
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

procedure send_request(i : side_t);
  var m : msg_t;
begin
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
end;

-- First RETRAIN cycle: clear the states, sample PARITY, issue the request and
-- answer a held request
procedure enter_retrain(i : side_t; en : boolean; code : code_t);
begin
  ad[i].view := R_RETRAIN;
  clear_state(i);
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

procedure receive(i : side_t; m : msg_t);
begin
  switch m.kind
    case M_REQ :
      if ad[i].view = R_ACTIVE | (HOLD_OUTSIDE & ad[i].view = R_DOWN) then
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
      if ad[i].view = R_RETRAIN & ad[i].wait & m.age = 0 then
        assert !(m.kind = M_ACK & !ad[i].on) "PAR_ACK to a request without the enable";
        ad[i].wait := false;
        ad[i].tx_en := m.kind = M_ACK;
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

-- One link state for both sides. Each side sees RETRAIN entry and exit in a
-- step of its own, and the other changes together. R_DOWN stands for every
-- state other than ACTIVE and RETRAIN: LinkError, Reset, L1, L2, LinkReset and
-- Disabled.
function settled() : boolean;
begin
  return ad[0].view = phy & ad[1].view = phy;
end;

function exit_requested(i : side_t) : boolean;
begin
  return ad[i].view = R_RETRAIN & !ad[i].wait & !ad[i].failed;
end;

rule "retrain"
  phy = R_ACTIVE & settled()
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

-- LinkError after a timeout, or a PHY that ends the retrain in LinkError or Reset, or a
-- power state or LinkError from ACTIVE
rule "leave ACTIVE and RETRAIN"
  phy != R_DOWN & settled()
==>
begin
  phy := R_DOWN;
  for i : side_t do
    ad[i].view := R_DOWN;
    clear_request(i);
    clear_state(i);
    if !HOLD_OUTSIDE & ad[i].held then
      ad[i].held := false;
      send_nak(i, ad[i].held_msg);
      undefine ad[i].held_msg;
    end;
  end;
end;

rule "train"
  phy = R_DOWN
==>
begin
  phy := R_ACTIVE;
  for i : side_t do
    ad[i].view := R_ACTIVE;
  end;
end;

-- A power state ends through RETRAIN
rule "wake"
  phy = R_DOWN
==>
begin
  phy := R_RETRAIN;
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

  -- A corrupted message is dropped when it arrives
  rule "lose"
    ch[1 - i].n > 0
  ==>
  begin
    remove(1 - i, 0);
  end;

end;

-- Both sides see ACTIVE: the sender inserts parity exactly when the receiver expects it, with
-- the same N
invariant "both sides agree on each direction in ACTIVE"
  forall i : side_t do
    (ad[i].view = R_ACTIVE & ad[1 - i].view = R_ACTIVE) ->
      (ad[i].tx_en = ad[1 - i].rx_en &
       (ad[i].tx_en -> ad[i].tx_code = ad[1 - i].rx_code))
  end;

liveness "the link returns to ACTIVE"
  phy = R_ACTIVE & settled();

cover "a late request reaches a side in RETRAIN"
  exists i : side_t do
    ad[i].view = R_RETRAIN & ch[1 - i].n > 0 & ch[1 - i].q[0].kind = M_REQ & ch[1 - i].q[0].age != 0
  end;
cover "a late answer reaches a waiting requester"
  exists i : side_t do
    ad[i].view = R_RETRAIN & ad[i].wait & ch[1 - i].n > 0 & ch[1 - i].q[0].kind != M_REQ &
    ch[1 - i].q[0].age != 0
  end;
cover "a late request is held at retrain entry"
  exists i : side_t do
    phy = R_RETRAIN & ad[i].held & ad[i].held_msg.age != 0
  end;
cover "parity on in both directions with different N"
  phy = R_ACTIVE & settled() & ad[0].tx_en & ad[1].tx_en & ad[0].tx_code != ad[1].tx_code;
