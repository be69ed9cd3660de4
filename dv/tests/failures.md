# Top-level test failures

Each case gives the stimulus, what the specification and the testbench model expect, and what the
adapter did. Runs use `+test=NAME +seed=N` from the test lists, with the Verilator build of
`dv/tb.f`. Add `+trace_stream` to print every unit that the stream monitor decodes.

## Stall cadence of a held advertisement is 2,048 ticks

Tests: `case_capx_stall_cadence 1`, `case_capx_hold_release_late 1`,
`case_capx_hold_self_timeout 1`, `case_capx_lost_stall_four 1` (cases from the capability model).

Stimulus: CTRL.cap_hold set on one side, CAP_EN 0x3FE on both, the timebase toggling every two
cycles (one tick per toggle).

Expected: ADV_STALL every 4096 ticks while the advertisement is held.

Seen: ADV_STALL every 2048 ticks (4096 cycles). `case_capx_stall_cadence` sees stalls 2050, 4098,
6146 ... ticks after B's start where the case expects 4096, 8192 and 12288 (+2).
`case_capx_hold_release_late` sees a stall before the release at 4090 ticks,
`case_capx_hold_self_timeout` counts 9 stalls in 20,000 ticks, and in `case_capx_lost_stall_four`
two lost stalls leave a gap of only 6144 ticks, so the expected capability timeout never happens.
The exchange timeout itself counts correctly: `cap_stall_timeout 1` measured 8194 ticks.

## Advertisement kept from a failed session

Test: `case_capx_stale_advertisement 1`.

Stimulus: A is DP with CAP_EN 0x3FE and Active, B's raw status is held at RESET, so B receives A's
ADV_CAP while it is not Active. A times out after 8192 ticks and requests LinkError. The PHY model
takes both raw interfaces to RESET, CAP_EN is rewritten (A 0x1FE, B 0x17E), and B's raw interface
enters Active 40 cycles before A's.

Expected: the new session finishes on both sides with latency-optimized with spare bytes, retry on,
single stack 0.

Seen: B, the UP, sends its ADV_CAP (0x17E) 7 cycles after its raw interface enters Active, before A
has sent anything in the new session, so it answers the advertisement kept from the first session.
A then advertises 0x4001FE and finalizes with 0x400128. B requests LinkError 20 cycles later and
the link stays in LinkError.

## Uncorrectable PHY error outside Active

Test: `regs 1`.

Stimulus: with the link not trained (raw status RESET), pulse `raw_phy_ue` on A.

Expected: the specification says that the error is logged and that the adapter requests LinkError.
It names no raw state in which the request is left out.

Seen: UE_LOG bit 6 is set and the interrupt rises, but `raw_linkerror_req` stays low. With the link
Active the same pulse does take the link to LinkError (`phy_errors_active 1` passes). Either the
specification should limit the request to some raw states or the adapter should request it in
RESET too.

## Finalize word of the capability exchange

Test: `partner_roles 1` with `+fin_no_dp` (round 1, scripted partner as DP, adapter as UP).

Stimulus: the partner finalizes with FIN_CAP payload 0x000122, the result of the resolution
(STD, retry, stack 0) with no strap bits.

Expected: the specification says only that the DP sends FIN_CAP "with the result" and that the UP
checks it against its own resolution. It does not give the bits above the result fields.

Seen: the adapter as UP treats 0x000122 as a mismatch and goes to LinkError. The adapter as DP
sends 0x400122, that is, with the DP strap (bit 22) set. By default the partner now sets bit 22 as
well, so `partner_roles 1` passes. The specification should state the finalize encoding.

## Later list: 68B format stopped by a bound assertion

Tests: `fmt_68b_random 1`, `latency_68b 1`, `one_way_68b 1`, `perf_68b 1`,
`bringup_caps_mux 1` (its 68B row), `case_retry_nak_repeat_68b 1`.

Seen: `lk_txarb_chk` assertion `a_tail_fill` ("open tail left without a FILL while nothing else was
issued") fails and stops the run. `retimer_credits_68b 1` stops on `a_credit_range` ("retimer credit
count went negative or past its limit").

## Later list: parity never negotiated

Tests: `parity_std 1`, `parity_68b_n4 1`, `parity_68b_retrain 1`, `latency_parity 1`,
`retrain_lat_halves 1`.

Stimulus: PARITY.enable set on both sides, then a retrain.

Expected: each side sends PAR_REQ during the retrain and the other answers PAR_ACK, after which both
directions insert parity.

Seen: no PAR_REQ or PAR_ACK is sent (the file list has no parity unit yet), and the retrain exits
without parity.

## Seen on earlier RTL and no longer seen

These were reported against earlier versions of the RTL and do not occur with the current one. The
tests that found them stay in the list.

- A flit that reached the receiver about two cycles before the raw interface left Active was
  acknowledged but never delivered, and its replay was dropped as a duplicate
  (`retrain_phy_request`, `retrain_register`, `retrain_outstanding`, every seed tried).
- `s_flitN_ready` stayed high for one cycle after the stack status left ACTIVE, and for 16,319
  cycles in `sb_corrupt_lm` while the status read RESET with only the transmit side open.
- One error episode put the NAK in two consecutive headers and NAK_CNT read 2 (`lost_nak`).
- `raw_linkerror_req` stayed high for over 200 cycles of raw RESET after a capability timeout.
- Over a 5,000-cycle window `std_goodput_single 1` measured 88.93% goodput A>B. About five
  corruptions fall in such a window, so the test now measures over 30,000 cycles. With the current
  RTL seeds 1 to 3 measure between 94.12% and 95.60%.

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
