Design review
=============

The plan was reviewed before design work by readers who had only the requirements and the plan.
Each row below is a fault they showed with a failing case, the change made to the plan, and the
test that would have failed on the old plan. A second reading of the plan added the rows marked
R2. A known failure is a test listed in ``dv/tests/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 30

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
   * - DR-1
     - One-way traffic. The receiving side has no payload, so no header carries its ack. The sender fills its window, replays on timeout and retrains forever.
     - hang
     - The arbiter sends a NOP carrying the ack or NAK whenever no payload is ready and an ack is owed, at any phase.
     - ``one_way`` (standard 256B) passes. ``one_way_68b`` delivers everything but is a known failure of the arbiter's bound checker.
   * - DR-2
     - The arbiter takes a word in the cycle the 64th unacknowledged unit is written. The registered hold cannot stop it, so it overwrites a live replay entry or is lost.
     - data corruption
     - A payload word is issued only when the unacknowledged count plus the words in T1 and T2 stays below 64.
     - ``window_stalled_acks`` and ``window_stalled_acks_two_stack``, with the window assertions of the transmit retry checker and the stream monitor's count of unacknowledged units.
   * - DR-3
     - After a retrain the stack handshakes take longer than the replay threshold. Timer replays go to closed receivers, or the count rolls over and retrains again.
     - data loss, hang
     - The replay timer and count advance only while the transmitter may send and restart at the post-retrain replay. A unit for a closed receiver is refused without an ack.
     - ``retrain_outstanding``, and the refusal cases of the receive retry unit testbench.
   * - DR-4
     - A replay ends with a stack-0 unit and new stack-0 traffic follows directly in static mode.
     - rule violation
     - One NOP slot follows the last replayed unit before new traffic.
     - ``static_nak_one_idle`` and ``dynamic_nak_limit50``, checked by the stream monitor and the partner's slot checks.
   * - DR-5
     - The replay's leading NOP takes the explicit number, the NAKed unit carries an ack and the receiver never leaves its episode.
     - hang
     - A NOP always carries the ack or NAK. The first payload flit after a replay start or ACTIVE entry carries the explicit number.
     - ``std_errors``, ``nak_in_replay`` and ``case_retry_skip_explicit``.
   * - DR-6
     - A first half is released, then a retrain comes before the second half. The replay delivers the first half twice or loses the second half.
     - data corruption
     - The marker is set when a first half is released and cleared when its second half is delivered.
     - ``retrain_lat_halves`` is a known failure, because it needs parity to split halves across beats. The receive retry unit testbench covers retrains with a released first half.
   * - DR-7
     - Replays and fill NOPs are not charged against retimer credits, and beats flushed at a retrain are never refunded.
     - data loss
     - One credit counter charged at the T2 select for every slot, with refunds for flushed beats.
     - ``retimer_credits`` passes. ``retimer_credits_68b`` is a known failure.
   * - DR-8
     - Idle only at phase 0 forces hundreds of NOPs with parity on, past any credit count.
     - data loss
     - Empty raw cycles are allowed at any phase, and one unit's cost is kept in reserve.
     - ``retimer_credits_68b`` (known failure). ``retimer_credits_parity`` runs without parity, which is not built, so it does not show this case yet.
   * - DR-9
     - A retrain, then one stack goes to LINKRESET. The replay waited for every stack to be ACTIVE again and never starts.
     - hang
     - The transmitter resumes when every stack that went to RETRAIN has left it. Units of a stack in LINKRESET or DISABLED are sent and consumed without delivery.
     - ``linkreset_after_retrain``, and the LinkReset-during-retrain case of the state machine unit testbench.
   * - DR-10
     - Five stages before the raw port plus a straddling tail give 6 or 7 cycles of transmit latency.
     - target miss
     - T1 takes a beat straight from the flit port when the queue is empty. Parity insertion adds no stage.
     - ``latency_std``, ``latency_raw`` and ``latency_lat`` pass at 4 cycles. ``latency_68b`` and ``latency_parity`` are known failures.
   * - DR-11
     - 68B receive with parity N=4: a group waits two beats for its tail, and a separate unpacking stage gives 8 cycles.
     - target miss
     - Unpacking is wiring after the gearbox, so 68B uses the same five receive stages.
     - ``latency_68b`` and ``parity_68b_n4`` are known failures. Parity is not built.
   * - R2-1
     - Parity N=1 at phase 64: the last ack rides in a NOP whose tail waits in the gearbox, the partner never checks it and retrains.
     - hang
     - An ack-carrying NOP must be completed like payload. An ack counts as sent only when the whole slot that carried it has left.
     - The formatter unit testbench checks must-complete tails and the ack-done report at every phase. No top-level test reaches a nonzero phase with parity yet.
   * - R2-2
     - One-way traffic: the last ack NOP is flushed at a retrain. The replayed unit is a duplicate, so the ack never repeats.
     - hang
     - A received duplicate makes the receiver owe an ack, so it sends the current ack again.
     - ``case_retry_dup_ack_in_episode``, ``retrain_outstanding`` and the duplicate cases of the receive retry unit testbench.
   * - R2-3
     - The 3-bit credit return wraps when 8 or more credits are freed between headers.
     - data loss
     - NOPs from a retimer carry the full 16-bit count, and a retimer sends one at least every four credits and after a retrain.
     - The receiver takes the full count from NOP bodies. No test frees more than 7 credits between headers yet.
   * - R2-4
     - Latency-optimized halves of two flits share a beat and look like one flit to the protocol layer.
     - data corruption
     - Lanes 2 and 3 always finish an open first half, and lanes 0 and 1 of that beat begin the next flit.
     - ``fmt_lat_random`` and ``fmt_latspare_random`` pass with a scoreboard that joins halves by this rule. Split beats need parity, so ``retrain_lat_halves`` is a known failure.
   * - R2-5
     - A stack goes through LINKRESET during a retrain and becomes ACTIVE before the replay, which then delivers its old flits to a reset protocol layer.
     - data corruption
     - The stack's queued flits are discarded, and it neither requests nor answers ACTIVE while any of its old units is unacknowledged.
     - The LinkReset-during-retrain case of the state machine unit testbench, and ``linkreset_after_retrain``.
