# Top-level test failures

These are the failures of the tests listed in `dv/tests/known_failures.txt`. Each case gives the
stimulus, what the specification and the testbench model expect, and what the adapter did. You can
repeat a case with `make test TESTS=NAME`, and add `+trace_stream` to the simulator's arguments to
print every unit that the stream monitor decodes. Cycle numbers are from runs with the default
simulator. Under Verilator the random sequence differs, and the same kinds of errors appear at
other cycles.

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

- A PAR_REQ resend that waited in the sideband through a retrain and was acked in the next one,
  so that A expected parity that B did not insert (`parity_stale_request`). Every retrain now
  sends a request, one that asks for no parity when the enable is clear, and the receiver
  follows its latest answer.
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
- Replayed 68B groups left incomplete and empty cycles near a block during replays
  (`parity_68b_random 1`, `parity_68b_retrain 1`), and empty cycles inside units that a replay
  reached by skipping acknowledged units at a nonzero phase, with two stack 1 units in adjacent
  static slots (`parity_latspare_random 2` and `3`, `parity_std_errors 6` and `8`,
  `parity_lat_random 6`). These passed with both simulators after the replay skip NOP and the
  repeated trailing NOP were added. `parity_std_errors 3`, which failed only in the Verilator
  build and has no row of its own, was not run again.
- A burst of 13 units that took 45 cycles against a retimer (`retimer_retrain_drain_68b 1`) and
  empty raw cycles inside a latency-optimized unit with parity (`parity_lat_random 1`), both only
  in the Verilator build. Both pass with both simulators.
- A burst of 13 groups that took 37 cycles against a retimer partner in 68B format
  (`retimer_credit_steps_68b`). The test assumed that two credits cover everything held back at
  rest, which the credit rules of the specification do not give in 68B format, and now sizes the
  burst from the charged bytes and the partner's returns. The same change found a credit reserve
  one chunk too large in the 256-byte formats, which was fixed.
- A new 68B group left incomplete for a cycle when a NAK arrived against a retimer partner with
  only the credit reserve left (`retimer_parity_68b_replay_end`). The replay's leading NOP waited
  for a full credit while the arbiter was stopped. It may now use the reserve behind a new unit,
  as it already could behind a replayed one.
- Empty raw cycles while a replay skipped acknowledged units, the stream resting near a parity
  block after a replay, and a replayed unit without its separator NOP (`parity_68b_random`,
  `parity_68b_retrain`, `parity_latspare_random` 2 and 3, `parity_std_errors` 6 and 8,
  `parity_lat_random` 1 and 6).
- The four receive path faults shown by `rx_68b_nak_flit1`, `rx_reserved_type`,
  `rx_lat_slot_block` and `rx_parity_beat_after_active`.

## Notes on the model cases

`case_retry_dup_ack_in_episode 1` needed one change to reach its state: the adapter sends no NOP
after the third flit while the reverse protocol layer is idle, so the test first corrupts B's ack
of the third flit. The timer replay then supplies the NOP that the case corrupts. The case from the
transmit pipeline model (unit stored as a replay starts) is a unit-level case of the transmit retry
block and has no top-level test. The stream monitor checks its effect on the wire (explicit and
implicit numbers).

## Failures on further seeds

These come from runs of the listed tests on seeds other than the listed ones.

### Receive gearbox assertion at a retrain

`retrain_lat_halves 6` in the Verilator build stopped on the bound assertion
`a_skip_moves_with_beat` of `lk_rxgearbox_chk` two cycles after a mid-traffic retrain, while the
default simulator passed. The assertion now also allows the cycle in which the gearbox clear is
high, since the receive gearbox clears from a flop of the raw status, and the same run passes in
the Verilator build.
