Design review
=============

The plan was reviewed before design work by readers who had only the requirements and the plan.
Each row below is a fault they showed with a failing case, the change made to the plan, and the
test that would have failed on the old plan. A second reading of the plan added the rows marked
R2. A known failure is a test listed in ``dv/tests/known_failures.txt``. The last column of every
table gives the state of the row in the release pass, the runs that the README's release section
lists. The rows added for the two-module build give their state on the commit that added them
or last changed them, and none of their tests is a known failure.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - DR-1
     - One-way traffic. The receiving side has no payload, so no header carries its ack. The sender fills its window, replays on timeout and retrains forever.
     - hang
     - The arbiter sends a NOP carrying the ack or NAK whenever no payload is ready and an ack is owed, at any phase.
     - ``one_way`` (standard 256B) and ``one_way_68b`` pass, with no timer replay.
     - Passed in ``make test`` of the release pass
   * - DR-2
     - The arbiter takes a word in the cycle the 64th unacknowledged unit is written. The registered hold cannot stop it, so it overwrites a live replay entry or is lost.
     - data corruption
     - A payload word is issued only when the unacknowledged count plus the words in T1 and T2 stays below 64.
     - ``window_stalled_acks`` and ``window_stalled_acks_two_stack``, with the window assertions of the transmit retry checker and the stream monitor's count of unacknowledged units.
     - Passed in ``make test`` of the release pass
   * - DR-3
     - After a retrain the stack handshakes take longer than the replay threshold. Timer replays go to closed receivers, or the count rolls over and retrains again.
     - data loss, hang
     - The replay timer and count advance only while the transmitter may send and restart at the post-retrain replay. A unit for a closed receiver is refused without an ack.
     - ``retrain_outstanding``, and the refusal cases of the receive retry unit testbench.
     - Passed in ``make test`` of the release pass
   * - DR-4
     - A replay ends with a stack-0 unit and new stack-0 traffic follows directly in static mode.
     - rule violation
     - One NOP slot follows the last replayed unit before new traffic.
     - ``static_nak_one_idle`` and ``dynamic_nak_limit50``, checked by the stream monitor and the partner's slot checks.
     - Passed in ``make test`` of the release pass
   * - DR-5
     - The replay's leading NOP takes the explicit number, the NAKed unit carries an ack and the receiver never leaves its episode.
     - hang
     - A NOP always carries the ack or NAK. The first payload flit after a replay start or ACTIVE entry carries the explicit number.
     - ``std_errors``, ``nak_in_replay`` and ``case_retry_skip_explicit``.
     - Passed in ``make test`` of the release pass
   * - DR-6
     - A first half is released, then a retrain comes before the second half. The replay delivers the first half twice or loses the second half.
     - data corruption
     - The marker is set when a first half is released and cleared when its second half is delivered.
     - ``retrain_lat_halves`` (parity N=2 splits halves across beats, four retrains cut between halves), and the retrain cases of the receive retry unit testbench.
     - Passed in ``make test`` of the release pass
   * - DR-7
     - Replays and fill NOPs are not charged against retimer credits, and beats flushed at a retrain are never refunded.
     - data loss
     - One credit counter charged at the T2 select for every slot. It restarts from the advertised credits at every ACTIVE entry, so flushed beats need no refund.
     - ``retimer_credits`` and ``retimer_credits_68b``, with ``retimer_retrain_drain``, ``retimer_retrain_drain_68b`` and ``retimer_retrain_in_flight`` for the retrain. Credits now restart at ACTIVE entry, so beats lost in flight cost nothing.
     - Passed in ``make test`` of the release pass
   * - DR-8
     - Idle only at phase 0 forces hundreds of NOPs with parity on, past any credit count.
     - data loss
     - Empty raw cycles are allowed at any phase, and one unit's cost is kept in reserve.
     - ``retimer_credits_parity`` (256B, N=1) and ``retimer_credits_parity_68b`` require parity blocks and credit exhaustion at a nonzero phase, with no unit left half sent and no overrun.
     - Passed in ``make test`` of the release pass
   * - DR-9
     - A retrain, then one stack goes to LINKRESET. The replay waited for every stack to be ACTIVE again and never starts.
     - hang
     - The transmitter resumes when every stack that went to RETRAIN has left it. Units of a stack in LINKRESET or DISABLED are sent and consumed without delivery.
     - ``linkreset_after_retrain``, and the LinkReset-during-retrain case of the state machine unit testbench.
     - Passed in ``make test`` of the release pass
   * - DR-10
     - Five stages before the raw port plus a straddling tail give 6 or 7 cycles of transmit latency.
     - target miss
     - T1 takes a beat straight from the flit port when the queue is empty. Parity insertion adds no stage.
     - ``latency_std``, ``latency_raw``, ``latency_lat`` and ``latency_68b`` pass, and ``latency_parity`` measures at most 5 cycles to the last byte in every format with N=1, 2 and 4.
     - Passed in ``make test`` of the release pass
   * - DR-11
     - 68B receive with parity N=4: a group waits two beats for its tail, and a separate unpacking stage gives 8 cycles.
     - target miss
     - Unpacking is wiring after the gearbox, so 68B uses the same five receive stages.
     - ``latency_parity`` measures each 68B flit from the last beat of its group at most 5 cycles, and ``parity_68b_n4`` passes.
     - Passed in ``make test`` of the release pass
   * - DR-12
     - A 68B group is 17 chunks, so with the first byte 4 cycles after acceptance its last flit leaves at cycle 5. A parity block inside the group or just ahead of it pushes that flit to cycle 6, and at N=4 every such group misses.
     - target miss
     - The arbiter sends a payload group only where at least 272 data bytes remain before the next block, sends NOP groups closer to it, and lowers the flit port's ready there. Reviewed before its RTL (rows P below).
     - ``latency_parity`` (every format, N=1, 2 and 4, every resting phase) and ``selftest_parity_68b_rule``, whose planted fault the monitor's rule check reports.
     - Passed in ``make test`` of the release pass
   * - R2-1
     - Parity N=1 at phase 64: the last ack rides in a NOP whose tail waits in the gearbox, the partner never checks it and retrains.
     - hang
     - An ack-carrying NOP must be completed like payload. An ack counts as sent only when the whole slot that carried it has left.
     - ``parity_ack_nop_phase``: one-way traffic with N=1 rests at phases 64, 128 and 192, and the last ack always reaches the partner. The formatter unit testbench checks must-complete tails and the ack-done report at every phase.
     - Passed in ``make test`` of the release pass
   * - R2-2
     - One-way traffic: the last ack NOP is flushed at a retrain. The replayed unit is a duplicate, so the ack never repeats.
     - hang
     - A received duplicate makes the receiver owe an ack, so it sends the current ack again.
     - ``case_retry_dup_ack_in_episode``, ``retrain_outstanding`` and the duplicate cases of the receive retry unit testbench.
     - Passed in ``make test`` of the release pass
   * - R2-3
     - The 3-bit credit return wraps when 8 or more credits are freed between headers.
     - data loss
     - NOPs from a retimer carry the full 16-bit count, and a retimer sends one at least every four credits and after a retrain.
     - ``retimer_credit_steps`` and ``retimer_credit_steps_68b`` return 8 credits between two headers, and ``retimer_retrain_drain`` and ``retimer_retrain_drain_68b`` drain the retimer during a retrain.
     - Passed in ``make test`` of the release pass
   * - R2-4
     - Latency-optimized halves of two flits share a beat and look like one flit to the protocol layer.
     - data corruption
     - Lanes 2 and 3 always finish an open first half, and lanes 0 and 1 of that beat begin the next flit.
     - ``parity_lat_split`` (parity at phase 128 puts halves of two flits in one receive beat, 1022 such beats), ``fmt_lat_random`` and ``fmt_latspare_random``.
     - Passed in ``make test`` of the release pass
   * - R2-5
     - A stack goes through LINKRESET during a retrain and becomes ACTIVE before the replay, which then delivers its old flits to a reset protocol layer.
     - data corruption
     - The stack's queued flits are discarded, and it neither requests nor answers ACTIVE while any of its old units is unacknowledged.
     - The LinkReset-during-retrain case of the state machine unit testbench, and ``linkreset_after_retrain``.
     - Passed in ``make test`` of the release pass

Parity placement and the 68B transmit rule
------------------------------------------

Placing parity blocks changed the transmit gearbox and added a rule to the arbiter, so the change
was reviewed before its RTL by a reader who had only the requirements, the plan and the
specification. The rows marked P are the faults it showed.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - P-1
     - 68B with N=4. An ack-carrying NOP group is picked in the cycle before a beat is taken. The registered ready did not see that pick, so the beat lands behind a forced fill group with the block and a drain, and its last flit leaves after 7 or 8 cycles.
     - target miss
     - The ready is low whenever fewer than 34 data chunks remain before the block, counted before this cycle's pick, and the arbiter adds NOP groups so the stream never rests there. Transmit latency is specified on an idle link.
     - ``latency_parity`` (68B rows, flits taken on an idle link at every resting phase), and the arbiter's checker assertions on the ready around blocks.
     - Passed in ``make test`` of the release pass
   * - P-2
     - 68B without parity. A NOP group picked in the cycle before a beat is taken leaves a full residue, and the drain delays the next group's last flit to 6 cycles.
     - target miss
     - The latency limit is specified on an idle link, on which every earlier word has entered the output buffer. A stream is serial, so a beat taken behind other words waits for them.
     - ``latency_68b`` measures on an idle link as specified.
     - Passed in ``make test`` of the release pass
   * - P-3
     - A block due exactly at the current position counted as 4096N chunks left, so a payload group went out behind the block and its last flit took 6 cycles (N=4, every 17th block).
     - target miss
     - A block due at the current position counts as no data left, so a NOP group carries it.
     - The stream monitor's 68B rule check in every parity test, and ``selftest_parity_68b_rule``.
     - Passed in ``make test`` of the release pass
   * - P-4
     - With N=4 in 256B the block fills a whole beat, so the first byte of the next flit leaves after 5 cycles, against the stated 4.
     - spec gap
     - The specification gives 4 cycles, or 5 when a block fills the rest of the first beat.
     - ``latency_parity`` checks the first byte at 4 cycles, or 5 behind a block.
     - Passed in ``make test`` of the release pass
   * - P-5
     - A PAR_ACK is lost on the sideband. The requester times out and does not insert, while the partner strips blocks that never come, so every unit fails its CRC.
     - link outage
     - The requester repeats PAR_REQ every 2048 ticks, the partner answers every request, and a request still unanswered after 8192 ticks requests LINKERROR.
     - ``parity_no_answer`` and the lost-answer and timeout cases of the parity unit testbench.
     - Passed in ``make test`` of the release pass
   * - P-6
     - The raw interface goes from RETRAIN to LINKERROR after one side acked. Parity states cleared only on leaving ACTIVE, so that side still expects blocks after the next bring-up.
     - link outage
     - The states clear on entry to RETRAIN and in every state other than ACTIVE and RETRAIN.
     - The cases of the parity unit testbench that leave ACTIVE for every state, and ``parity_retrain_origin``.
     - Passed in ``make test`` of the release pass
   * - P-7
     - A PAR_REQ arrives while the local PHY is still ACTIVE because the partner's PHY entered RETRAIN first, and it was refused.
     - rule violation
     - Such a request is held and answered on entry to RETRAIN.
     - The held-request cases of the parity unit testbench.
     - Passed in ``make test`` of the release pass
   * - P-8
     - The transmit parity was described as the accumulation of beats that left plus data placed in the same step, which leaves out a residue placed in the step before.
     - false errors
     - The transmit accumulator takes every data byte when it is placed in the gearbox, residue included, and only the bytes behind the block start the next accumulation.
     - Every parity test checks each block's bytes, and the formatter unit testbench checks blocks behind a residue at every phase.
     - Passed in ``make test`` of the release pass
   * - P-9
     - A credit was 256 stream bytes, but parity bytes cost nothing, so a retimer could receive a block more than its credits cover.
     - spec gap
     - A credit stands for 256 data bytes, and a retimer partner holds 64N bytes beyond its credits when parity is on.
     - The scripted retimer holds 64N bytes beyond its credits in ``retimer_credits_parity`` and ``retimer_credits_parity_68b``.
     - Passed in ``make test`` of the release pass
   * - P-10
     - With only the credit reserve left, the stream must rest where the 68B rule forbids payload.
     - spec gap
     - Credit pacing can hold the stream there, and the ready stays low.
     - ``retimer_credits_parity_68b``.
     - Passed in ``make test`` of the release pass
   * - P-11
     - PARITY code 3 acts as N=4, but PAR_REQ carried the code as written.
     - spec gap
     - Code 3 is sent as 2.
     - The code 3 case of the parity unit testbench.
     - Passed in ``make test`` of the release pass
   * - P-12
     - A replayed 68B group holds a block after flit 0, and a PHY gap between its beats makes flit 0 reach the port 8 cycles after its own last beat.
     - spec gap
     - A 68B flit is delivered with its group, so receive latency is measured from the group's last beat. With back-to-back beats every flit also stays within 7 cycles of its own last beat.
     - ``latency_parity`` and ``parity_68b_n4`` measure 68B receive latency from the group's last beat.
     - Passed in ``make test`` of the release pass

Replays near parity blocks
--------------------------

A replay can end close to a parity block in 68B format, and acks during a replay can leave the
replay with nothing to send in a cycle. Both left the stream resting where the specification
forbids it, so the replay sequencer now sends a fill NOP in a cycle that skips freed entries and
repeats its trailing NOP while the stream end is within 544 data bytes of a block, from a
registered look-ahead of the arbiter. This added a rule between the arbiter and the transmit
retry unit. The change was reviewed against the specification and its RTL by a reader who had no
part in it, working every N, stream ends at 0 to 51 chunks before a block, NAKs, acks, credit
pacing and retrains during the repeat, the 256B formats, static mode with one stack idle, and
idle-link latency. It showed no fault in the RTL. The rows marked C are what it found.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - C-1
     - A NAK restarts a replay that resumed after a retrain and covers units flushed in flight, so units appear on the wire for the first time inside the second replay. The stream monitor took the first of them for new traffic without its separator.
     - false test failure
     - The stream monitor treats a unit never seen before that directly follows the previous unit while a replay runs as part of the replay.
     - ``parity_68b_retrain`` seed 11.
     - Passed in ``make test`` of the release pass
   * - C-2
     - The repeated trailing NOP was reached once in 32 top-level runs, so the rule was hardly shown end to end.
     - test gap
     - Cover points for a repeat alone and with a NAK, an ack or low credit, and a directed test that ends replays at chosen distances before a block for N of 1, 2 and 4.
     - The cover points of ``dv/testplan.rst`` counted by ``make coverage``, and the directed test named there.
     - Passed in ``make coverage`` of the release pass
   * - C-3
     - The specification promised a separator before every unit first sent behind a replay, but a unit taken while the raw interface was down and first sent inside the resume replay gets none.
     - spec gap
     - The rule names only units that the arbiter first issues behind a replay's NOP slots.
     - The separator model of the stream monitor, in every replay test.
     - Passed in ``make test`` of the release pass

Units for layout
----------------

A block is laid out alone only up to 40,000 cells, so every module that holds logic of its own
must stay under that size, and a larger module may hold only instances and wiring. The transmit
gearbox, the arbiter, the transmit formatter and the receive deformatter were re-cut for this.
The gearbox became a control unit and four slices of four byte columns each, because every byte
column of a chunk passes the same muxes and a parity class never leaves its column. The arbiter's
T1 data path became bit slices with their own select pick, and the formatter and deformatter keep
only instances. The change was reviewed before its RTL by a reader who had no part in it, working
parity blocks at N of 1, 2 and 4 at several window positions, 68B groups across beats, late header
and CRC bytes in the residue, replays, flushes, a full output buffer and the arbiter's straight
path. The rows marked U are what it found.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - U-1
     - 68B with N of 4, a residue of 15 chunks and a block one chunk into the group. The slices keep the residue parity patch, but the flag that says a block sits in the residue stays in the control unit. Two drains later the patch flips bit 0 of two payload bytes of flit 3, whose CRC then fails.
     - data corruption
     - Each slice receives the residue block flag with the other geometry.
     - ``parity_68b_n4`` and ``parity_68b_random``, and the transmit formatter unit testbench.
     - Passed in ``make test`` of the release pass
   * - U-2
     - The PHY's ready is low with one beat in the output buffer when a unit is consumed. With only the consume, drain and pop strobes a slice cannot tell which entry to write.
     - data corruption
     - The control unit gives the slices one write enable for each output buffer entry.
     - ``std_ready15`` and every test with PHY backpressure.
     - Passed in ``make test`` of the release pass
   * - U-3
     - The slices need the format and parity decode (late byte chunks, the accumulator clear, the parity class fold of N of 1 and 2), which the proposal left in the control unit.
     - data corruption
     - The slices receive the decode flops from the control unit.
     - ``latency_parity``, ``parity_std`` and ``parity_lat_split``.
     - Passed in ``make test`` of the release pass
   * - U-4
     - The CRC check unit of the deformatter reads the format from a port that the unit constraints start at 30% of the period. Through the first CRC stage this misses by 97.5 ps, and merged with the R0 unit it passes 40,000 cells.
     - timing
     - The check unit keeps its own format flop, and the R0 unit stays separate.
     - ``make synth UNIT=`` of both units.
     - Passed in ``make synth UNIT=lk_rxcheck`` and ``UNIT=lk_rxalign`` on the release's RTL
   * - U-5
     - The layout models a unit's minimum input delay as a flop on the unit's own clock tree. Units laid out alone have different tree latencies, so a path from a unit with a short tree into one with a long tree can pass both checks and still fail hold in the adapter.
     - timing
     - Not fixed in the units. The model assumes that the adapter's top-level clock tree balances insertion delay across units, and the layout table reports each unit's clock latency so that the balance is known. The assumption is a known issue.
     - ``make pnr``, latency columns of the layout table.
     - Open, a known issue. ``make pnr`` of the release pass gives the latencies

Parity negotiation in every retrain
-----------------------------------

A PAR_REQ resend that waited in the sideband through a retrain was acked in the next one, so the
answering side expected parity that the requester did not insert (``parity_stale_request``). The
rule changed so that every retrain sends exactly one request, one that asks for no parity when
the enable is clear, and the receive state follows the latest answer. The changed rule was read by
a reader who had no part in it, after its first RTL was written, working delayed and lost
messages, resends, software writes, resets, power states and skewed RETRAIN periods through the
specification and the parity model. The rows N-1 to N-4 are what it found, and each fix is in
the specification, the model and the RTL. A second reader, with no part in the change either,
worked the revised text through the same cases and through copies of the model with a RESET
state, separate raw views per side and the third link property alone, and found no corruption or
hang. It found the two wording faults N-5 and N-6.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - N-1
     - The partner's PAR_REQ number 0 with code 3 is held while this side is ACTIVE. The partner is reset, its numbers restart, and in the next retrain it asks for parity with number 0. This side answers the held request with PAR_NAK 0, which the partner takes for the answer to its new request, and then acks the new request and expects parity that the partner does not insert.
     - data corruption
     - A held PAR_REQ is dropped, and an arriving one is not held, while the raw interface is in RESET, and a held one is dropped when CAP_RESTART arrives.
     - ``parity_held_partner_reset``, ``parity_held_in_reset``, the held-request cases of the parity unit testbench and the model switch HOLD_SURVIVES_RESET.
     - Passed in ``make test`` of the release pass
   * - N-2
     - An answer that waits in the sideband through the reset of either adapter can carry the number of a current request, because the numbers restart at reset. A PAR_ACK to a request with code 3 turned the transmit state on.
     - data corruption
     - The number limit names the reset of either adapter. A PAR_ACK to a request with code 3 turns nothing on.
     - ``parity_ack_no_parity_request``, and the model switches ACK_OFF_ENABLES and LATE_STALE together. The reset limit is a known issue.
     - Passed in ``make test`` of the release pass. The reset limit is a known issue
   * - N-3
     - One side's PHY leaves RETRAIN and enters it again before the other side's has left it. That side sends a new request, the other sees one long RETRAIN and sends none, and its transmit state from the first period outlives the first side's clear.
     - data corruption
     - The specification states a third link property: the RETRAIN periods of the two sides pair up.
     - The testbench PHY's check of the link properties, and the model switch UNPAIRED_RETRAIN.
     - Passed: the PHY's check ran in every test of ``make test`` in the release pass
   * - N-4
     - The specification said that a link woken from a power state runs without parity until the next retrain, which contradicts a negotiation in every retrain when the wake passes through RETRAIN.
     - wording
     - The sentence now applies to a wake that does not pass through RETRAIN.
     - ``parity_l1_wake``.
     - Passed in ``make test`` of the release pass
   * - N-5
     - Parity is enabled on both sides and the retrain is requested before the capability exchange has finished. The specification sampled only PARITY, so a reader expects an ack, but the format sampled with it still counts as raw and both sides send code 3.
     - wording
     - The specification says that the format is sampled with PARITY and counts as raw until the exchange finishes, and asks for the retrain once RESULT.valid is set.
     - None at the top level. The parity unit testbench's raw-format case.
     - Passed in ``make test`` of the release pass
   * - N-6
     - A held request is acked in the first RETRAIN cycle, the same cycle in which the states clear. A model that applies the clear last ends with the receive state off while the partner inserts parity.
     - wording
     - The specification says that an answer decided in the first RETRAIN cycle takes effect after that cycle's clear.
     - The held-request cases of the parity unit testbench.
     - Passed in ``make test`` of the release pass

Two-module aggregation
----------------------

The plan for two bonded modules (``MODULES`` = 2) was read by a reader who had only the
requirements and the plan. It worked a CRC error on one module, a NAK during a replay, a retrain
with a released first half, parity blocks inside 68B groups, the 50% limit across the module
boundary, one idle stack, L1 beside a streaming stack, credit exhaustion and a module-count
mismatch, and recomputed the RAM, ack loop, goodput and 68B figures. Rows DR-13 to DR-16 are what
it found. Row DR-17 was found later by the latency tests of DR-14, and its proposed fix was read by
a second reader with no part in it.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - DR-13
     - A one-module adapter built from the new RTL meets a release 1.0 partner, whose advertisement has zero in the new module field. A plain module count reads that as a mismatch and the link goes to LINKERROR. A new module register would also read nonzero at a reserved offset.
     - hang
     - The capability bit and the MODULES register hold the module count minus one. At one module the two new offsets stay reserved.
     - ``cap_modules_mismatch_dp``, ``cap_modules_mismatch_up`` and ``regs_modules`` in both builds, the existing DP/UP and register tests at one module, the ctl unit testbench at both sizes and the module count of the capability exchange model.
     - Passed in ``make test`` of both sizes and ``make test UNITS=ctl2``
   * - DR-14
     - Two modules, static mode, standard 256B, parity N=1, idle link. A stack offers two flits in one beat, alternation puts them in two units, and the second flit's last byte leaves at cycle 6. The one-module build has the same miss in 68B static mode with four flits in a beat.
     - target miss
     - A stack that can use only part of a unit offers at most that part per beat, in both builds, and the arbiter's checker asserts it (``a_partial0``, ``a_partial1``).
     - ``latency_parity_static`` and ``latency_parity_limit50`` in both builds, and the partial-unit stimulus of the arbiter unit testbench.
     - Rule built and asserted, and the unit testbench shows ``a_partial0`` and ``a_partial1`` firing on each beat that breaks it and at no other time. The latency tests pass in both builds
   * - DR-15
     - Two modules, 68B, static mode. Alternation over lanes gives each stack four of a unit's eight lanes, but the plan said one slot per unit, so a receiver checking the plan's sentence would flag every unit of a compliant partner.
     - rule violation, throughput
     - The rule is alternation over the slot order, which gives each stack one slot of a unit in the 256B formats and four lanes of eight in 68B.
     - ``m2_static_boundary_std``, ``m2_static_boundary_68b``, ``m2_limit50_boundary_std``, ``m2_limit50_boundary_68b``, ``perf_68b_static`` and ``perf_68b_limit50`` at two modules.
     - Passed in ``make test`` at two modules
   * - DR-16
     - With the window full at two modules, 64 units hold 128 flits, which a checker of unacknowledged flits would flag.
     - rule conflict
     - The window invariant is held per retry unit, and each replay entry holds 512 bytes.
     - The window assertion of the transmit retry checker counts units in both builds, with ``window_stalled_acks`` at two modules and the full window of the ``txretry2`` unit testbench.
     - Passed in ``make test`` at two modules and ``make test UNITS=txretry2``
   * - DR-17
     - Static mode or a 50% limit, one module, 256B formats, idle link whose last slot carried stack 0. A lone stack 0 flit must follow a NOP slot, so its last byte leaves at cycle 6. The same tests at two modules showed no last byte later than cycle 5.
     - target miss
     - When the last slot of a unit carries such a stack and, in the next cycle in which the transmitter advances, neither stack has a flit waiting, the transmitter sends one NOP unit behind it. The reading of the proposal found four faults in its first wording, now part of it: the trigger must not count held or stalled cycles, or the 98% and 7.40 targets fail; the NOP that completes a unit not ending on a beat boundary is a fill NOP paid from the credit reserve; a lone flit is placed in module 0's slot only on an idle link; the rule is needed in the 256B formats only. It also found that the idle-link definition should require credit for two units beyond the reserve and room in the window. The rule is built at one module only, because at two modules the NOP slot in front of such a flit is module 0's slot of its own unit and leaves in the same beat. The idle-link definition has both conditions.
     - ``latency_parity_static`` and ``latency_parity_limit50`` in both builds, the arbiter checker's ``a_owed_nop`` and ``c_owed_nop``, and the issue model of the arbiter unit testbench.
     - Built. The latency tests pass in both builds with a transmit latency of at most 5 cycles

Later findings
--------------

These faults were found in the released design after the reviews above. Each fix is in the
specification and the RTL, and the test named with it fails on the design before the fix. The
proposed fix of PM-1 was also read by a reader with no part in it, who worked its cases by hand
through the specification, and was checked in a model. The last column gives the state on the
commit that added the row.

.. list-table::
   :header-rows: 1
   :widths: 6 28 9 26 21 10

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test
     - State
   * - L-1
     - One module, standard 256B, traffic both ways. The partner sends a header whose ack number is 100 beyond the window. Both stacks entered LINKERROR in the cycle in which ``raw_linkerror_req`` rose, two cycles before the raw interface reported LINKERROR, and units already received were no longer delivered, among them a latency-optimized first half received three cycles before the request.
     - rule violation
     - A stack enters LINKERROR only from the registered raw status, for every cause of the request and at both module counts. Until then every stack keeps its state and its receiver, both flit ports and the transmitter stay closed, and no stack sends a request of its own.
     - The LINKERROR cases of the state machine unit testbench, which wait 30 or 40 cycles for the PHY after each cause. The checker assertions ``a_linkerror_entry0``, ``a_linkerror_entry1``, ``a_linkerror_req_stacks`` and ``a_linkerror_req_quiet``, and the ``lk_lsm`` proof.
     - Passed in ``make test UNITS=lsm``, both ``lk_lsm`` formal tasks and the LINKERROR, timeout and sideband tests of both sizes
   * - L-2
     - DP with CTRL.cap_hold set and ``m_sb_ready`` low from 2,000 ticks after raw ACTIVE, so the first ADV_STALL waits. CTRL.cap_hold is cleared, the PHY retrains, the partner's PAR_REQ arrives 16 cycles into the retrain and ``m_sb_ready`` is high again 200 cycles in. The parity buffer was empty for one cycle after PAR_REQ moved to the output, before the waiting PAR_NAK could enter it, and ADV_CAP went out in that cycle, ahead of PAR_NAK. The link management and stall buffers had the same gap, and the second CAP_RESTART went ahead of a waiting PAR_NAK in the same way.
     - rule violation
     - A message offered at a class input counts as waiting, for the class order and for the turns of link management and parity messages. The output stays registered, and a class that is busy alone sends at the same rate as before.
     - The transmit task of the ``lk_sb`` proof. The checker assertions ``a_prio_stall``, ``a_prio_cap``, ``a_class_order`` and ``a_lm_par_turns``, which fail on the old RTL in the ctl and parity unit testbenches.
     - Passed in the ``lk_sb`` formal tasks, the ctl and parity unit testbenches of both sizes and the sideband, stall, restart and parity tests of both sizes
   * - PM-1
     - One module, standard 256B, stack 0 in traffic both ways. The partner asks L1 and is refused, and 200 cycles later this side's protocol layer asks L1. Its request is granted, but the partner may not ask again after a refusal, and the stack waited for the partner's own request whatever its protocol layer asked. When the layer asks ACTIVE 300 cycles later, ``s_flit0_ready`` stays low and the handshake timer requests LINKERROR 8,192 ticks later (UE bit 2). A partner whose own request waits behind unacknowledged units and is dropped when its layer asks ACTIVE gives the same end.
     - hang
     - One request and its answer take both sides into the power state. The answering side drains before it decides LM_RSP and enters as the answer is taken, the requester as it arrives. The reading of the proposal found seven faults, now part of it: when a request is committed and an answer decided, that a request stays outstanding after entry, that a retrain keeps a taken request or a decided grant, that a woken stack sends its own ACTIVE request, that reset ends every request and a stray answer is dropped, that a refusal ends when the stack leaves ACTIVE, and that a lost message costs a handshake timeout. The model found an eighth: a stack with a request of its own for another state refuses the partner's.
     - The power entry model ``pm.m`` with its switches ``OLD_RULE`` (cases A and B as deadlocks), ``OTHER_STATE_NAK`` and ``RETRAIN_KEEPS_ENTRY``. The scripted-partner cases of the lsm unit testbench (case A, case B, grant after the drain, grant withdrawn, crossing, other state, stale answers, retrain), which fail on the old RTL. The checker's ``a_pm_entry0``, ``a_pm_entry1``, ``a_pm_grant_enters0``, ``a_pm_grant_enters1`` and ``a_pm_request_empty``, and the entry assertions of the ``lk_lsm`` proof. ``l1_one_stack``, ``l1_streaming_share``, ``l1_both_stacks``, ``l2_entry_exit``, ``pm_nak_unacked``, ``pm_nak_crossing`` and ``parity_l1_wake`` in both builds.
     - Built. ``make model``, ``make test UNITS=lsm``, the ``lk_lsm`` proof and cover tasks and the seven tests in both builds pass
   * - L-3
     - One module, 68B, both directions loaded. A unit of NOPs or a duplicate fails its CRC and the next unit ends the episode while the NAK is still on its way through the transmitter. The transmitter marked the NAK it had formed by its ack number, so as the ack moved every unit formed before the first one was reported sent carried the NAK again, with the numbers P, P+1 and P+2. Each restarted the partner's replay, and NAK_CNT rose once. At two modules every format sent two NAK units for such an episode.
     - rule violation, throughput
     - The receive side offers the NAK to one unit from a flop, and the unit that takes it reports so. The NAK is offered again only after the raw interface leaves ACTIVE before that unit is sent, or when an episode starts after the ack has moved past it. NAK_CNT counts units sent with a NAK. The specification states the rule under Receiving units.
     - ``nak_episode_end_std``, ``nak_episode_end_lat`` and ``nak_episode_end_68b`` in both builds (on the old design the 68B test fails at one module and all three at two), ``a_one_nak_per_episode`` in the adapter and receive retry checkers, the one-NAK property of the ``lk_rxretry`` proof, and the shared and renewed NAK rows of the receive retry unit testbench.
     - Passed in ``make test`` of both sizes for the retry, NAK, replay, CRC, retrain and goodput tests, in ``make test UNITS="rxretry rxretry2 txfmt txfmt2"`` and in the six ``lk_rxretry`` formal tasks
