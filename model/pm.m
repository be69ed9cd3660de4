-- Power entry of one stack, message level
-- rumur options: --deadlock-detection stuck

-- Each side's protocol layer changes its request, and the link retrains, at
-- any time until one freeze step, after which only the adapters move. A quiet
-- end on which both sides agree is a rest state. Any other state without a
-- move holds a request or a closed port that nothing will release, which the
-- handshake timer would turn into LINKERROR, so the verifier reports it as a
-- deadlock.

-- A message leaves when the sideband engine takes it, and each direction
-- delivers in order without loss. Draining the lane queue and the
-- unacknowledged units is one step that can come at any time after the port
-- closes. The raw interface stays ACTIVE apart from retrains, as when the other
-- stack carries traffic.

const
  CHAN_DEPTH : 2;           -- messages in flight per direction

  -- Rule switches. Each of them changed gives a counterexample, DROP_UNSENT
  -- only together with OLD_RULE.
  OLD_RULE : false;              -- both sides request and both answer, as first specified
  OTHER_STATE_NAK : true;        -- a stack with a request of its own refuses one for another state
  DRAIN_BEFORE_GRANT : true;     -- a grant waits for the drain before LM_RSP leaves
  GRANT_IGNORES_NAK : true;      -- a PM-NAK meeting a granted LM_RSP for that state changes nothing
  REMEMBER_REFUSAL : true;       -- a refused state is not requested again until the layer changes
  DROP_UNSENT : true;            -- a request that has not left is dropped when the layer changes
  RETRAIN_KEEPS_ENTRY : true;    -- a request that has left, or a grant, survives a retrain

  -- Environment
  RETRAINS : true;          -- the link can retrain, one side first

type
  side_t : 0..1;
  slot_t : 0..CHAN_DEPTH-1;
  state_t : enum { S_ACTIVE, S_L1, S_L2, S_RETRAIN };
  kind_t : enum { M_REQ, M_RSP, M_PMNAK };
  own_t : enum { OWN_NONE, OWN_WAIT, OWN_SENT, OWN_VOID };
  ans_t : enum { ANS_NONE, ANS_DRAIN, ANS_RSP, ANS_PMNAK };
  link_t : enum { K_ACTIVE, K_ENTER, K_RETRAIN, K_EXIT };

  msg_t : record
    kind : kind_t;
    st : state_t;
  end;

  chan_t : record
    n : 0..CHAN_DEPTH;
    q : array [slot_t] of msg_t;
  end;

  stack_t : record
    raw : boolean;          -- this side sees the raw interface ACTIVE
    layer : state_t;        -- the protocol layer's request, never S_RETRAIN
    st : state_t;           -- stack status
    tx : boolean;           -- ACTIVE: port open; otherwise RSP(ACTIVE) received
    drained : boolean;      -- closed in ACTIVE with the queue drained, false otherwise
    rx_wake : boolean;      -- power state: the partner's REQ(ACTIVE) answered
    own : own_t;            -- OWN_WAIT: closed, request not yet left
    own_st : state_t;       -- undefined while OWN_NONE
    ans : ans_t;            -- answer to the partner's power request
    ans_st : state_t;       -- undefined while ANS_NONE
    refused : boolean;
    refused_st : state_t;   -- undefined unless refused

    -- First rule only
    entering : boolean;
    entry_st : state_t;     -- undefined unless entering
    own_done : boolean;
    peer_done : boolean;
  end;

var
  ad : array [side_t] of stack_t;
  ch : array [side_t] of chan_t;   -- ch[i] carries side i's messages
  link : link_t;
  frozen : boolean;

function power(s : state_t) : boolean;
begin
  return s = S_L1 | s = S_L2;
end;

function rx_open(i : side_t) : boolean;
begin
  return ad[i].st = S_ACTIVE | ad[i].st = S_RETRAIN | ad[i].rx_wake;
end;

procedure send(i : side_t; k : kind_t; s : state_t);
begin
  assert ch[i].n < CHAN_DEPTH "sideband overflow";
  ch[i].q[ch[i].n].kind := k;
  ch[i].q[ch[i].n].st := s;
  ch[i].n := ch[i].n + 1;
end;

-- Requests of side i still unanswered: in flight, waiting at the partner, or
-- answered with the answer in flight
function outstanding(i : side_t) : 0..4;
var c : 0..4;
begin
  c := 0;
  for k : slot_t do
    if k < ch[i].n & ch[i].q[k].kind = M_REQ then c := c + 1; endif;
    if k < ch[1-i].n & ch[1-i].q[k].kind != M_REQ then c := c + 1; endif;
  endfor;
  if ad[1-i].ans != ANS_NONE then c := c + 1; endif;
  return c;
end;

procedure clear_entry(i : side_t);
begin
  ad[i].entering := false;
  undefine ad[i].entry_st;
  ad[i].own_done := false;
  ad[i].peer_done := false;
end;

procedure clear_own(i : side_t);
begin
  ad[i].own := OWN_NONE;
  undefine ad[i].own_st;
end;

procedure forget_refusal(i : side_t);
begin
  ad[i].refused := false;
  undefine ad[i].refused_st;
end;

procedure reopen(i : side_t);
begin
  ad[i].tx := true;
  ad[i].drained := false;
end;

procedure close_port(i : side_t);
begin
  if ad[i].tx then
    ad[i].tx := false;
    ad[i].drained := false;
  endif;
end;

-- Enter a power state, from ACTIVE or from RETRAIN
procedure enter(i : side_t; s : state_t);
begin
  assert ad[i].drained | ad[i].st = S_RETRAIN "power state entered with flits in the queue";
  ad[i].st := s;
  ad[i].tx := false;
  ad[i].drained := false;
  forget_refusal(i);
  clear_entry(i);
end;

procedure refuse(i : side_t; s : state_t);
begin
  if REMEMBER_REFUSAL & ad[i].layer = s then
    ad[i].refused := true;
    ad[i].refused_st := s;
  endif;
  clear_entry(i);
  reopen(i);
end;

-- The partner's request for a power state
procedure take_power_request(i : side_t; s : state_t);
var grant : boolean;
begin
  if power(ad[i].st) then
    error "power request in a power state";
  endif;
  if ad[i].ans != ANS_NONE then
    error "second power request before the answer";
  endif;
  ad[i].ans_st := s;
  if ad[i].st = S_RETRAIN then
    ad[i].ans := ANS_PMNAK;
  elsif OLD_RULE then
    grant := ad[i].layer = s & (!ad[i].entering | ad[i].entry_st = s);
    if grant then
      close_port(i);
      ad[i].entering := true;
      ad[i].entry_st := s;
      ad[i].ans := ANS_RSP;
    else
      ad[i].ans := ANS_PMNAK;
    endif;
  else
    grant := ad[i].layer = s &
             !(OTHER_STATE_NAK & ad[i].own != OWN_NONE & ad[i].own_st != s);
    if grant then
      if ad[i].own = OWN_WAIT then
        clear_own(i);
      endif;
      close_port(i);
      if ad[i].drained | !DRAIN_BEFORE_GRANT then
        ad[i].ans := ANS_RSP;
      else
        ad[i].ans := ANS_DRAIN;
      endif;
    else
      ad[i].ans := ANS_PMNAK;
    endif;
  endif;
end;

-- The partner's answer to side i's own request
procedure take_answer(i : side_t; k : kind_t; s : state_t);
begin
  if ad[i].own = OWN_NONE | ad[i].own = OWN_WAIT then
    error "answer without a request";
  endif;
  if ad[i].own_st != s then
    error "answer for another state";
  endif;
  if ad[i].own = OWN_VOID then
    clear_own(i);
    return;
  endif;
  clear_own(i);

  if s = S_ACTIVE then
    if k = M_PMNAK then
      error "ACTIVE refused";
    endif;
    ad[i].tx := true;
    if ad[i].st = S_RETRAIN then
      ad[i].st := S_ACTIVE;
    elsif ad[i].rx_wake then
      ad[i].st := S_ACTIVE;
      ad[i].rx_wake := false;
    endif;
  elsif ad[i].st = S_RETRAIN then
    -- The request has left, so the stack was drained before the retrain
    if k = M_RSP then
      enter(i, s);
    endif;
  elsif OLD_RULE then
    if ad[i].st != S_ACTIVE then
      error "power answer in a power state";
    endif;
    if k = M_RSP then
      ad[i].own_done := true;
      if ad[i].peer_done then
        enter(i, s);
      endif;
    else
      refuse(i, s);
    endif;
  elsif ad[i].st = S_ACTIVE then
    if k = M_RSP then
      enter(i, s);
    elsif !(GRANT_IGNORES_NAK & ad[i].ans = ANS_RSP & ad[i].ans_st = s) then
      refuse(i, s);
    endif;
  elsif ad[i].st != s then
    error "answer for another power state than the one entered";
  endif;
end;

procedure deliver(i : side_t);
var m : msg_t;
begin
  m := ch[1-i].q[0];
  for k : slot_t do
    if k + 1 < ch[1-i].n then
      ch[1-i].q[k] := ch[1-i].q[k+1];
    endif;
  endfor;
  ch[1-i].n := ch[1-i].n - 1;
  undefine ch[1-i].q[ch[1-i].n];

  if m.kind = M_REQ then
    if m.st = S_ACTIVE then
      -- ACTIVE and RETRAIN answer with the receiver open, a power state wakes
      send(i, M_RSP, S_ACTIVE);
      if power(ad[i].st) then
        if ad[i].rx_wake then
          error "second wake request";
        endif;
        ad[i].rx_wake := true;
        if ad[i].tx then
          ad[i].st := S_ACTIVE;
          ad[i].rx_wake := false;
        endif;
      endif;
    else
      take_power_request(i, m.st);
    endif;
  else
    take_answer(i, m.kind, m.st);
  endif;
end;

-- The raw interface leaves ACTIVE for RETRAIN at side i
procedure retrain(i : side_t);
begin
  ad[i].raw := false;
  if ad[i].st = S_ACTIVE then
    ad[i].st := S_RETRAIN;
    ad[i].tx := false;
    ad[i].drained := false;
    forget_refusal(i);
    clear_entry(i);
    if ad[i].own = OWN_WAIT then
      clear_own(i);
    endif;
    if ad[i].ans = ANS_DRAIN then
      ad[i].ans := ANS_PMNAK;
    endif;
    if !RETRAIN_KEEPS_ENTRY then
      if ad[i].own = OWN_SENT then
        ad[i].own := OWN_VOID;
      endif;
      if ad[i].ans = ANS_RSP then
        ad[i].ans := ANS_PMNAK;
      endif;
    endif;
  endif;
end;

-- No ACTIVE handshake under way on either side
function settled() : boolean;
begin
  for i : side_t do
    if ad[i].st = S_RETRAIN | ad[i].rx_wake | (power(ad[i].st) & ad[i].tx) |
       (ad[i].own != OWN_NONE & ad[i].own_st = S_ACTIVE) then
      return false;
    endif;
  endfor;
  return true;
end;

startstate "both sides ACTIVE and open"
  for i : side_t do
    undefine ad[i];
    ad[i].raw := true;
    ad[i].layer := S_ACTIVE;
    ad[i].st := S_ACTIVE;
    ad[i].tx := true;
    ad[i].drained := false;
    ad[i].rx_wake := false;
    ad[i].own := OWN_NONE;
    ad[i].ans := ANS_NONE;
    ad[i].refused := false;
    clear_entry(i);
    undefine ch[i];
    ch[i].n := 0;
  endfor;
  link := K_ACTIVE;
  frozen := false;
end;

rule "the protocol layers and the link stop changing"
  !frozen
==>
  frozen := true;
end;

ruleset i : side_t do

  ruleset s : state_t do
    rule "the protocol layer changes its request"
      !frozen & s != S_RETRAIN & ad[i].layer != s
    ==>
      ad[i].layer := s;
      if ad[i].refused & ad[i].refused_st != s then
        forget_refusal(i);
      endif;
    end;
  end;

  rule "a retrain starts on this side"
    RETRAINS & !frozen & link = K_ACTIVE & settled()
  ==>
    link := K_ENTER;
    retrain(i);
  end;

  rule "the retrain reaches this side"
    link = K_ENTER & ad[i].raw
  ==>
    link := K_RETRAIN;
    retrain(i);
  end;

  rule "the retrain ends on this side"
    (link = K_RETRAIN | link = K_EXIT) & !ad[i].raw
  ==>
    ad[i].raw := true;
    if link = K_RETRAIN then
      link := K_EXIT;
    else
      link := K_ACTIVE;
    endif;
  end;

  rule "a power request starts"
    ad[i].st = S_ACTIVE & ad[i].own = OWN_NONE & ad[i].ans != ANS_DRAIN & ad[i].ans != ANS_RSP &
    power(ad[i].layer) & !(ad[i].refused & ad[i].refused_st = ad[i].layer) &
    !ad[i].own_done & (!ad[i].entering | ad[i].entry_st = ad[i].layer)
  ==>
    close_port(i);
    ad[i].own := OWN_WAIT;
    ad[i].own_st := ad[i].layer;
    if OLD_RULE then
      ad[i].entering := true;
      ad[i].entry_st := ad[i].layer;
    endif;
  end;

  -- With the first rule an answered partner still drops its own request, so
  -- a layer that asks ACTIVE after the answer leaves the partner waiting.
  rule "a power request is dropped before it leaves"
    DROP_UNSENT & ad[i].own = OWN_WAIT & ad[i].layer != ad[i].own_st
  ==>
    clear_own(i);
    clear_entry(i);
    reopen(i);
  end;

  rule "an answered entry is dropped before the own request starts"
    OLD_RULE & DROP_UNSENT & ad[i].entering & ad[i].own = OWN_NONE & ad[i].ans = ANS_NONE &
    !ad[i].own_done & ad[i].layer != ad[i].entry_st
  ==>
    clear_entry(i);
    reopen(i);
  end;

  rule "the queue drains"
    ad[i].st = S_ACTIVE & !ad[i].tx & !ad[i].drained
  ==>
    ad[i].drained := true;
  end;

  rule "a power request leaves"
    ad[i].own = OWN_WAIT & (ad[i].layer = ad[i].own_st | !DROP_UNSENT) & ad[i].drained
  ==>
    send(i, M_REQ, ad[i].own_st);
    ad[i].own := OWN_SENT;
  end;

  rule "a grant is decided after the drain, or withdrawn"
    ad[i].ans = ANS_DRAIN & (ad[i].drained | ad[i].layer != ad[i].ans_st)
  ==>
    if ad[i].layer != ad[i].ans_st then
      ad[i].ans := ANS_PMNAK;
      reopen(i);
    else
      ad[i].ans := ANS_RSP;
    endif;
  end;

  rule "an answer leaves"
    ad[i].ans = ANS_RSP | ad[i].ans = ANS_PMNAK
  ==>
    if ad[i].ans = ANS_RSP then
      send(i, M_RSP, ad[i].ans_st);
      if OLD_RULE then
        ad[i].peer_done := true;
        if ad[i].own_done then
          enter(i, ad[i].ans_st);
        endif;
      elsif ad[i].st = S_ACTIVE | ad[i].st = S_RETRAIN then
        enter(i, ad[i].ans_st);
      endif;
    else
      send(i, M_PMNAK, ad[i].ans_st);
    endif;
    ad[i].ans := ANS_NONE;
    undefine ad[i].ans_st;
  end;

  rule "a stack in a power state asks to wake"
    power(ad[i].st) & ad[i].own = OWN_NONE & !ad[i].tx &
    (ad[i].layer = S_ACTIVE | ad[i].rx_wake)
  ==>
    send(i, M_REQ, S_ACTIVE);
    ad[i].own := OWN_SENT;
    ad[i].own_st := S_ACTIVE;
  end;

  -- A granted answer goes ahead of the ACTIVE request, as the sideband engine
  -- sends answers first
  rule "a retrained stack asks for ACTIVE"
    ad[i].st = S_RETRAIN & ad[i].raw & ad[i].own = OWN_NONE & ad[i].ans != ANS_RSP
  ==>
    send(i, M_REQ, S_ACTIVE);
    ad[i].own := OWN_SENT;
    ad[i].own_st := S_ACTIVE;
  end;

  rule "a message arrives"
    ch[1-i].n > 0
  ==>
    deliver(i);
  end;

end;

-- Nothing left to do: no retrain, message, request or answer under way, every
-- ACTIVE port open with no request to start, and no power state with a wake to
-- start
function quiet() : boolean;
begin
  if link != K_ACTIVE then
    return false;
  endif;
  for i : side_t do
    if ch[i].n != 0 | ad[i].own != OWN_NONE | ad[i].ans != ANS_NONE | ad[i].rx_wake |
       ad[i].entering | ad[i].st = S_RETRAIN then
      return false;
    endif;
    if ad[i].st = S_ACTIVE then
      if !ad[i].tx |
         (power(ad[i].layer) & !(ad[i].refused & ad[i].refused_st = ad[i].layer)) then
        return false;
      endif;
    elsif ad[i].layer = S_ACTIVE then
      return false;
    endif;
  endfor;
  return ad[0].st = ad[1].st;
end;

rule "rest"
  frozen & quiet()
==>
end;

invariant "a port is open only toward an open receiver"
  forall i : side_t do
    (ad[i].st = S_ACTIVE & ad[i].tx) -> rx_open(1-i)
  end;

invariant "both sides enter a power state together"
  (ch[0].n = 0 & ch[1].n = 0 & ad[0].ans = ANS_NONE & ad[1].ans = ANS_NONE) ->
  power(ad[0].st) = power(ad[1].st);

invariant "the two sides never sleep in different power states"
  !(power(ad[0].st) & power(ad[1].st) & ad[0].st != ad[1].st);

invariant "at most one request outstanding per side, and only while it is awaited"
  forall i : side_t do
    outstanding(i) <= 1 &
    ((outstanding(i) = 1) = (ad[i].own = OWN_SENT | ad[i].own = OWN_VOID))
  end;

liveness "every run can come to rest"
  frozen & quiet();

cover "requests for one state cross"
  ch[0].n > 0 & ch[1].n > 0 & ch[0].q[0].kind = M_REQ & ch[1].q[0].kind = M_REQ &
  ch[0].q[0].st = ch[1].q[0].st & power(ch[0].q[0].st);
cover "a request meets a standing request for another state"
  exists i : side_t do
    ad[i].own = OWN_SENT & ch[1-i].n > 0 & ch[1-i].q[0].kind = M_REQ &
    power(ch[1-i].q[0].st) & ad[i].own_st != ch[1-i].q[0].st
  end;
cover "a PM-NAK meets a granted LM_RSP for the same state"
  exists i : side_t do
    ad[i].ans = ANS_RSP & ch[1-i].n > 0 & ch[1-i].q[0].kind = M_PMNAK &
    ch[1-i].q[0].st = ad[i].ans_st
  end;
cover "an LM_RSP reaches a stack that entered on its own LM_RSP"
  exists i : side_t do
    power(ad[i].st) & ch[1-i].n > 0 & ch[1-i].q[0].kind = M_RSP & power(ch[1-i].q[0].st)
  end;
cover "a grant is withdrawn during the drain"
  exists i : side_t do
    ad[i].ans = ANS_DRAIN & ad[i].layer != ad[i].ans_st
  end;
cover "a stack that refused a state grants it"
  !REMEMBER_REFUSAL | exists i : side_t do
    ad[i].refused & ad[i].ans = ANS_RSP & ad[i].refused_st = ad[i].ans_st
  end;
cover "both sides in L2 and one wakes"
  ad[0].st = S_L2 & ad[1].st = S_L2 & (ad[0].own = OWN_SENT | ad[1].own = OWN_SENT);
cover "an LM_RSP reaches a requester in RETRAIN"
  !RETRAINS | exists i : side_t do
    ad[i].st = S_RETRAIN & ch[1-i].n > 0 & ch[1-i].q[0].kind = M_RSP & power(ch[1-i].q[0].st)
  end;
cover "a granted LM_RSP leaves from RETRAIN"
  !RETRAINS | exists i : side_t do
    ad[i].st = S_RETRAIN & ad[i].ans = ANS_RSP
  end;
cover "a power request reaches a stack in RETRAIN"
  !RETRAINS | exists i : side_t do
    ad[i].st = S_RETRAIN & ch[1-i].n > 0 & ch[1-i].q[0].kind = M_REQ & power(ch[1-i].q[0].st)
  end;
