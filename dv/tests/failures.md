# Top-level test failures

These are the failures of the tests listed in `dv/tests/known_failures.txt`. Each case gives the
stimulus, what the specification and the testbench model expect, and what the adapter did. You can
repeat a case with `make test TESTS=NAME`, and add `+trace_stream` to the simulator's arguments to
print every unit that the stream monitor decodes. Cycle numbers are from runs with the default
simulator. Under Verilator the random sequence differs, and the same kinds of errors appear at
other cycles.

## Replayed 68B group left incomplete, and the stream rests near a block

Test: `parity_68b_random 1`.

Stimulus: 68B format with retry, dynamic two-stack mode and both stacks loaded at 100%, parity
with N=2 in both directions. The PHY takes A's beats in 80% of cycles at random and B's in 15 of 16
cycles. Random bit errors at 2000 ppm and two corruptions next to a block in each direction start
NAK replays.

Expected: a payload unit is completed before the transmitter leaves a raw cycle empty. In 68B
format with parity on, the stream never rests while fewer than 544 data bytes remain before a
block (Parity, transmit latency with parity).

Seen: the first two errors happen during replays. At cycle 950 B drops `m_raw_valid` for three cycles
with 240 bytes of replayed group 243 on the wire, the rest of the group following later. At cycles
962 and 963 A leaves two raw cycles empty 512 data bytes before a parity block while it replays
units 160 to 169. The run stops with 13 errors of these two kinds (B at 950, 1493 and 1512, A at
962 and 1055).

## Replayed 68B group left incomplete after a retrain

Test: `parity_68b_retrain 1`.

Stimulus: 68B format with retry, one stack loaded at 100%, parity with N=1 in both directions
negotiated in a first retrain, random bit errors at 2000 ppm and three corruptions next to a
block in each direction. Three more retrains are placed a few beats before or just after a
block.

Expected: as above, no raw cycle is left empty while a payload group is partly sent.

Seen: after the first of the three retrains, NAKs at cycles 968 to 972 start replays in both directions. At
cycle 1028 B, and at cycle 1030 A, leaves a raw cycle empty with 240 bytes of a replayed group on
the wire. An earlier version of the test, with other retrain positions, also saw a replayed unit
without its separator NOP.

## No stack is slow to reach RETRAIN

Test: `retrain_slow_stack 1`.

Stimulus: dynamic two-stack mode in standard 256B format, both stacks loaded in both directions.
The sideband model holds every link management message of stack 1 in both directions. In a first
retrain, stack 1 has an L1 request outstanding on both sides with the answers held. In a second,
the held messages keep stack 1 from finishing its repeated ACTIVE handshake, and a third retrain
follows with stack 0 back in ACTIVE. A fourth retrain comes while B's stack 1 receiver is slow
to open after a LinkReset.

Expected: the test needs stack 1 to reach RETRAIN at least 4 cycles after stack 0 in a retrain
that both entered from ACTIVE, so that the check that the exit waits for every stack has a slow
stack to wait for.

Seen: in both retrains entered with both stacks ACTIVE, both stacks show RETRAIN from the third
cycle of raw RETRAIN at the ports, in the same cycle, on both sides. The exit request follows
three cycles later, so the exit check itself passes, and every flit is delivered. This is not an adapter fault. The
specification (Link states, Transitions) moves every ACTIVE stack to RETRAIN on the same
registered raw status and gives no condition that delays one stack, so the case of the
requirement ("one stack slow to reach Retrain") cannot be built at the ports. Exploratory runs
that are not part of the test saw the same with L2 and LINKRESET answers held, and with the L1
answer released a few cycles before the retrain.
`selftest_retrain_exit` shows that the exit check and the lag measurement fire on a scripted
partner whose stack 1 reaches RETRAIN 16 cycles late.

## Resolved

These were reported against earlier versions of the RTL or the specification and no longer fail.
The tests that found them stay in the list and passed in the last run.

- The held advertisement's stall cadence (`case_capx_stall_cadence`,
  `case_capx_hold_release_late`, `case_capx_hold_self_timeout`, `case_capx_lost_stall_four`), the
  advertisement kept from a failed session (`case_capx_stale_advertisement`), the LinkError
  request on an uncorrectable PHY error outside ACTIVE (`regs`) and the finalize word
  (`partner_roles`). The specification now states each of these.
- A bound assertion that stopped every 68B test (`fmt_68b_random`, `latency_68b`, `one_way_68b`,
  `perf_68b`, `bringup_caps_mux`, `case_retry_nak_repeat_68b`, `retimer_credits_68b`), and parity
  that was never negotiated (`parity_std`, `retrain_lat_halves`).
- A flit acknowledged but never delivered around a retrain (`retrain_phy_request`,
  `retrain_register`, `retrain_outstanding`), a flit port ready left high after the stack left
  ACTIVE (`sb_corrupt_lm`), a NAK sent twice in one episode (`lost_nak`), and goodput measured
  over too short a window (`std_goodput_single`).
- A burst of 13 groups that took 37 cycles against a retimer partner in 68B format
  (`retimer_credit_steps_68b`). The test assumed that two credits cover everything held back at
  rest, which the credit rules of the specification do not give in 68B format, and now sizes the
  burst from the charged bytes and the partner's returns. The same change found a credit reserve
  one chunk too large in the 256-byte formats, which was fixed.

## Notes on the model cases

`case_retry_dup_ack_in_episode 1` needed one change to reach its state: the adapter sends no NOP
after the third flit while the reverse protocol layer is idle, so the test first corrupts B's ack
of the third flit. The timer replay then supplies the NOP that the case corrupts. The case from the
transmit pipeline model (unit stored as a replay starts) is a unit-level case of the transmit retry
block and has no top-level test. The stream monitor checks its effect on the wire (explicit and
implicit numbers).

## Failures on further seeds

These come from runs of the listed tests on seeds other than the listed ones. Each failing seed
is now a row of the test list and of the known failures.

### Replay that skips acknowledged units at a nonzero phase

Tests: `parity_latspare_random 2`, `parity_latspare_random 3`, `parity_std_errors 6`,
`parity_std_errors 8`, `parity_lat_random 6`.

Stimulus: latency-optimized format with spare bytes, static two-stack mode, parity N=1 from B to
A, random bit errors at 2,000 ppm. After 13 parity blocks every B>A flit starts at phase 64. A
random error hits the second half of a B>A NOP, so A starts an error episode and sends NAK 42,
while the explicit unit 42 ends the episode at once and A goes on acknowledging 44, 46 and so on,
two units every two cycles.

Expected: B replays from unit 43 and skips the units that the acks free, as the specification
allows. A unit that is started is completed before the transmitter idles (Stream, phase and
idle), and in static mode no two adjacent slots carry the same stack (Multiplexing and slot
rules), so a NOP slot must separate two stack 1 units that the skip brings together.

Seen (seed 2): from cycle 3821 B sends only the odd units 45, 47, ... 63, each with its explicit
number, and leaves the raw cycle after each unit's first 192 bytes empty before sending its last
64 bytes. Units 45 and 47 (both stack 1) sit in adjacent slots. The monitor reports "raw cycle
left empty with a payload unit 192 bytes sent" and "static mode: stack 1 in adjacent slots" from
cycle 3822 until the error limit. Seed 3 shows the same from cycle 3870.

The same gap appears in other formats and modes whenever units start at a nonzero phase. In
`parity_std_errors 6` (standard 256B, single stack, parity N=2 both ways, units at phase 128) a
B>A replay that skips acknowledged units (164, 166, 167, 169, 172 ...) leaves the raw cycle
after the first 128 bytes of a unit empty six times from cycle 3425. In `parity_lat_random 6`
(latency-optimized, dynamic two-stack, parity N=1) an A>B replay that skips units 240, 245, 250
and 252 does the same five times from cycle 2983. `parity_std_errors 8` shows it from cycle 1137
in a B>A replay that skips unit 32. Neither breaks a slot rule, because neither
mode has one that applies, and both scoreboards see every flit delivered in order.

With the Verilator build, `parity_std_errors` seed 3 shows the same gap from cycle 1142 (A>B,
128 bytes of a unit sent). That seed passes with the default simulator, whose random stimulus
differs, so it has no row of its own.

### Receive gearbox assertion at a retrain (not decided)

Test: `retrain_lat_halves 6` with the Verilator build. The default simulator passes this seed.

Stimulus: latency-optimized format, single stack, parity N=2 both ways, the third retrain of the
test in mid-traffic at phase 128, with 24 beats in flight lost in each direction.

Seen: two cycles after the raw interface enters RETRAIN (cycle 2132), the bound assertion
`a_skip_moves_with_beat` of `lk_rxgearbox_chk` in adapter B fails: the announced position of the
next parity block changed in a cycle without a received beat, and neither reset nor the gearbox
clear was seen the cycle before. No received beat follows before the exchange of the retrain, so
nothing at the ports shows whether data would be misplaced. The parity states clear when the raw
interface enters RETRAIN, so the change may be the expected clear reaching the gearbox a cycle
after its own clear, which would make the checker too strict. Deciding needs the timing of the
two clears inside the receive path, which the specification does not give.
