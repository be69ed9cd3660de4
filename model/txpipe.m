-- Transmit retry pipeline, cycle level

-- One firing of the clock rule is one clock cycle. Its parameters are the
-- inputs of that cycle: what the arbiter loads into T1, and an ack, a NAK or
-- a timer expiry. The registered hold, leaving and regaining ACTIVE are rules
-- of their own between cycles.

const
  SEQ_N : 8;          -- 3-bit sequence numbers
  WIN : 4;            -- replay entries, indexed by seq % WIN
  ALTERNATE : true;   -- 256B formats; false models 68B, where every group is explicit

  -- Rule settled by this model; false gives its counterexample back
  LEAD_SETS_EXPLICIT : true;

type
  seq_t : 0..SEQ_N-1;
  cnt_t : 0..WIN;
  entry_t : 0..WIN-1;
  count_t : 0..3;
  phase_t : enum { RP_IDLE, RP_WAIT, RP_LEAD, RP_UNIT };

  -- one pipeline stage
  stage_t : record
    valid : boolean;
    unit : boolean;   -- payload unit, as opposed to a NOP word
    seq : seq_t;      -- defined for units only
    explicit : boolean;
  end;

var
  quiet : boolean;    -- once set: no hold, new words, NAKs, timer expiries or link drops
  rest : boolean;     -- ghost, moved only at rest
  active : boolean;   -- tx_may_send
  retrain_req : boolean;
  hold : boolean;     -- registered hold for the current cycle

  -- T1, owned by the arbiter
  t1_valid : boolean;
  t1_unit : boolean;
  t1_sep : boolean;

  -- T2, and T3 with T4 folded into one stage: both only delay a word
  t2 : stage_t;
  t3 : stage_t;

  -- window
  next_seq : seq_t;
  una : seq_t;
  win_used : cnt_t;
  ram : array [entry_t] of seq_t;      -- ghost owner of each entry, undefined when free
  tag_sep : array [entry_t] of boolean;

  -- RAM read port output: the entry presented in the previous cycle
  rd_valid : boolean;
  rd_seq : seq_t;
  rd_data : seq_t;

  -- replay sequencer
  phase : phase_t;
  rp_ptr : seq_t;
  rp_first : boolean;
  rp_sep_sent : boolean;
  explicit_next : boolean;
  count : count_t;

  -- ghost: receiver's expected number and the last unit loaded into T2
  rx_exp : seq_t;
  last_seq : seq_t;

function seq_dist (a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_N - b) % SEQ_N;
end;

function replay_busy () : boolean;
begin
  return phase != RP_IDLE;
end;

procedure clear_stage (var s : stage_t);
begin
  s.valid := false;
  undefine s.unit;
  undefine s.seq;
  undefine s.explicit;
end;

procedure start_replay (from : seq_t);
begin
  if count = 3 then
    count := 0;
    retrain_req := true;
  else
    count := count + 1;
    phase := RP_LEAD;
    rp_ptr := from;
    rp_first := true;
    rp_sep_sent := false;
    explicit_next := true;
  end;
end;

procedure load_unit (var s : stage_t; n : seq_t);
begin
  s.valid := true;
  s.unit := true;
  s.seq := n;
  s.explicit := explicit_next | !ALTERNATE;
  if !s.explicit then
    assert !isundefined(last_seq) & n = (last_seq + 1) % SEQ_N
      "implicit number is not the previous unit plus one";
  end;
  last_seq := n;
  explicit_next := !explicit_next;
end;

procedure load_nop (var s : stage_t);
begin
  s.valid := true;
  s.unit := false;
  undefine s.seq;
  undefine s.explicit;
end;

startstate
begin
  quiet := false;
  rest := false;
  active := true;
  retrain_req := false;
  hold := false;
  t1_valid := false;
  undefine t1_unit;
  undefine t1_sep;
  clear_stage(t2);
  clear_stage(t3);
  next_seq := 0;
  una := 0;
  win_used := 0;
  undefine ram;
  undefine tag_sep;
  rd_valid := false;
  undefine rd_seq;
  undefine rd_data;
  phase := RP_IDLE;
  undefine rp_ptr;
  undefine rp_first;
  undefine rp_sep_sent;
  explicit_next := true;
  count := 0;
  rx_exp := 0;
  undefine last_seq;
end;

rule "channel becomes quiet"
  !quiet
==>
begin
  quiet := true;
end;

-- arb: 0 nothing, 1 payload word, 2 payload word with its separator flag, 3 NOP word
-- event: 0 none; 1..WIN+1 ack of unit una - 2 + event; WIN+2..2*WIN+2 the same as a
-- NAK; 2*WIN+3 replay timer expiry
ruleset arb : 0..3; event : 0..2*WIN+3 do
  rule "clock"
    active
    & (!quiet | (arb = 0 & event <= WIN+1))
    & (event >= 1 & event <= 2*WIN+2 ->
         (event - 1) % (WIN+1) <= seq_dist(rx_exp, una))
    & (event = 2*WIN+3 -> win_used > 0)
  ==>
  var
    old_phase : phase_t;
    old_win_used : cnt_t;
    old_rp_ptr : seq_t;
    old_explicit : boolean;
    take : boolean;
    advance : boolean;
    ack : 0..WIN+1;
    nak : boolean;
    timeout : boolean;
    freed : cnt_t;
    w : entry_t;
    new_t2 : stage_t;
    write_now : boolean;
  begin
    old_phase := phase;
    old_win_used := win_used;
    if !isundefined(rp_ptr) then
      old_rp_ptr := rp_ptr;
    end;
    old_explicit := explicit_next;
    ack := 0;
    nak := false;
    timeout := event = 2*WIN+3;
    if event >= 1 & event <= 2*WIN+2 then
      ack := (event - 1) % (WIN+1) + 1;
      nak := event > WIN+1;
    end;
    clear_stage(new_t2);
    write_now := false;
    advance := !hold & active;

    -- T2 takes the T1 word whenever hold is low, as the arbiter drops it then.
    -- A word issued just before a replay starts is stored ahead of the replay.
    take := t1_valid & advance;
    assert !(take & old_phase = RP_UNIT) "T1 word during a replay";
    if take then
      if t1_unit then
        assert win_used < WIN "T2 meets a full window";
        w := next_seq % WIN;
        assert isundefined(ram[w]) "write to the entry of an unacknowledged unit";
        ram[w] := next_seq;
        tag_sep[w] := t1_sep;
        write_now := true;
        load_unit(new_t2, next_seq);
        next_seq := (next_seq + 1) % SEQ_N;
        win_used := win_used + 1;
      else
        load_nop(new_t2);
      end;
    end;

    -- Replay sequencer; it yields the T2 slot to a T1 word
    if advance & !take & old_phase = RP_LEAD then
      -- A unit stored ahead of the replay used up the explicit number
      load_nop(new_t2);
      if LEAD_SETS_EXPLICIT then
        explicit_next := true;
      end;
      phase := RP_UNIT;
    elsif advance & !take & old_phase = RP_UNIT then
      if seq_dist(rp_ptr, una) > old_win_used then
        -- acknowledged meanwhile: continue at the oldest, with an explicit number
        rp_ptr := una;
        explicit_next := true;
      elsif seq_dist(rp_ptr, una) = old_win_used then
        load_nop(new_t2);
        phase := RP_IDLE;
        undefine rp_ptr;
        undefine rp_first;
        undefine rp_sep_sent;
      elsif tag_sep[rp_ptr % WIN] & !rp_first & !rp_sep_sent then
        load_nop(new_t2);
        rp_sep_sent := true;
      else
        assert rd_valid & rd_seq = rp_ptr "replay word not ready";
        assert rd_data = rp_ptr "replay word read from the wrong entry";
        load_unit(new_t2, rp_ptr);
        rp_ptr := (rp_ptr + 1) % SEQ_N;
        rp_first := false;
        rp_sep_sent := false;
      end;
    end;

    -- Pipeline shift; the receiver takes the word leaving T4
    if advance then
      if t3.valid & t3.unit then
        if t3.seq = rx_exp then
          rx_exp := (rx_exp + 1) % SEQ_N;
        else
          assert seq_dist(t3.seq, rx_exp) >= SEQ_N / 2 "unit skipped on the link";
        end;
      end;
      t3 := t2;
      t2 := new_t2;
    end;

    -- Acks free entries; a NAK or the timer starts a replay
    if ack > 0 then
      freed := ack - 1;
      assert freed <= old_win_used "ack outside the window";
      for k : 0..WIN-1 do
        if k < freed then
          undefine ram[(una + k) % WIN];
          undefine tag_sep[(una + k) % WIN];
        end;
      end;
      una := (una + freed) % SEQ_N;
      win_used := win_used - freed;
      if freed > 0 then
        count := 0;
      end;
      if nak then
        if (old_phase = RP_LEAD | old_phase = RP_UNIT) & old_rp_ptr = una & old_explicit then
          -- repeat of a NAK that the running replay already answers
        elsif win_used > 0 then
          start_replay(una);
        else
          explicit_next := true;
        end;
      end;
    end;
    if timeout then
      start_replay(una);
    end;

    -- RAM read for the next cycle; the cycle that starts a replay from idle may be writing
    if (old_phase = RP_LEAD | old_phase = RP_UNIT) & (phase = RP_LEAD | phase = RP_UNIT)
       & !write_now then
      rd_valid := true;
      rd_seq := rp_ptr;
      if isundefined(ram[rp_ptr % WIN]) then
        undefine rd_data;
      else
        rd_data := ram[rp_ptr % WIN];
      end;
    else
      rd_valid := false;
      undefine rd_seq;
      undefine rd_data;
    end;

    -- Arbiter, from this cycle's registers; T1 keeps its word only under hold
    if !hold then
      if (arb = 1 | arb = 2) & !hold & old_phase = RP_IDLE
         & old_win_used + (take & t1_unit ? 1 : 0) < WIN then
        t1_valid := true;
        t1_unit := true;
        t1_sep := arb = 2;
      elsif arb = 3 & !hold & old_phase = RP_IDLE then
        t1_valid := true;
        t1_unit := false;
        undefine t1_sep;
      else
        t1_valid := false;
        undefine t1_unit;
        undefine t1_sep;
      end;
    end;
  end;
end;

-- The registered hold from the formatter changes between cycles
rule "hold changes"
  !quiet | hold
==>
begin
  hold := !hold;
end;

-- The raw interface leaves ACTIVE: everything after T1 is flushed
rule "raw interface leaves ACTIVE"
  !quiet & active
==>
var
  w : entry_t;
begin
  -- The word in T1 still moves on: it is numbered and stored, and the replay
  -- after the retrain sends it
  if t1_valid & t1_unit then
    assert win_used < WIN "T2 meets a full window";
    w := next_seq % WIN;
    assert isundefined(ram[w]) "write to the entry of an unacknowledged unit";
    ram[w] := next_seq;
    tag_sep[w] := t1_sep;
    next_seq := (next_seq + 1) % SEQ_N;
    win_used := win_used + 1;
  end;
  t1_valid := false;
  undefine t1_unit;
  undefine t1_sep;
  active := false;
  clear_stage(t2);
  clear_stage(t3);
  phase := RP_WAIT;
  undefine rp_ptr;
  undefine rp_first;
  undefine rp_sep_sent;
  rd_valid := false;
  undefine rd_seq;
  undefine rd_data;
  undefine last_seq;
  retrain_req := false;
end;

-- tx_may_send rises: replay every unacknowledged unit
rule "transmitter may send again"
  !active
==>
begin
  active := true;
  count := 0;
  explicit_next := true;
  if win_used > 0 then
    phase := RP_LEAD;
    rp_ptr := una;
    rp_first := true;
    rp_sep_sent := false;
  else
    phase := RP_IDLE;
  end;
end;

-- Acks still arrive from the receive pipeline while the link is down
ruleset ack : 1..WIN do
  rule "ack while the link is down"
    !active & ack <= seq_dist(rx_exp, una)
  ==>
  begin
    for k : 0..WIN-1 do
      if k < ack then
        undefine ram[(una + k) % WIN];
        undefine tag_sep[(una + k) % WIN];
      end;
    end;
    una := (una + ack) % SEQ_N;
    win_used := win_used - ack;
    count := 0;
  end;
end;

-- Everything drained and acknowledged with the environment quiet. The rule
-- moves a ghost bit, so a state that only loops on itself anywhere else is
-- reported as a deadlock.
rule "at rest"
  quiet & win_used = 0 & !t1_valid & !t2.valid & !t3.valid
==>
begin
  rest := !rest;
end;

-- Safety
invariant "window never exceeded"
  win_used <= WIN & seq_dist(next_seq, una) = win_used;

invariant "a unit in T1 always finds a free entry"
  t1_valid & t1_unit -> win_used < WIN;

invariant "entries hold exactly the unacknowledged units"
  forall k : entry_t do
    ((k + WIN - una % WIN) % WIN < win_used) = !isundefined(ram[k])
    & (!isundefined(ram[k]) -> ram[k] % WIN = k)
  end;

-- Progress: everything offered can be sent and acknowledged
liveness "pipeline drains and every unit is acknowledged"
  !quiet | (win_used = 0 & !t1_valid & !t2.valid & !t3.valid);

cover "T1 waits on a full window" t1_valid & t1_unit & win_used = WIN - 1 & hold;
cover "unit in T1 as a replay starts" phase = RP_LEAD & t1_valid & t1_unit;
cover "replay pointer behind the oldest unit" phase = RP_UNIT & seq_dist(rp_ptr, una) > win_used;
cover "retrain with a full window" !active & win_used = WIN;
cover "rollover requests a retrain" retrain_req;
