Larkspur-D2D interface specification
====================================

Larkspur-D2D connects two protocol stacks to one x64 PHY module. Each direction moves one
256-byte beat per clock. The adapter formats flits, protects them with CRC, replays them on error
with a go-back-N scheme over a 64-entry replay buffer, multiplexes the two stacks per flit, manages
the layered link states, negotiates its configuration with the link partner over the sideband and
can insert parity bytes for runtime link testing. This document states what you see at the ports
and registers. It is complete enough to build a reference model from.

The adapter claims conformance to no standard. It follows the adapter architecture described in
*What is the adapter in UCIe* (sections on stack multiplexing, link initialization, the state
machine hierarchy, retry rules and parity) and *UCIe link initialization and parameters explained*
(section 2, parameter exchange). Sideband opcodes, byte layouts and CRC definitions are this
block's own.

Clocking and reset
------------------

The adapter runs on one clock, ``clk`` (533 MHz in the reference flow), with one synchronous,
active-high reset, ``rst``. The APB slave runs on the same clock. The only other timing input is
``tick_toggle``, which toggles once per microsecond in an always-on domain. Every edge of it is one
tick. It passes through a two-flop synchronizer, so a tick is seen two to three cycles after the
edge. Every timeout in this document is a number of ticks. A testbench can toggle the input faster
than once per microsecond to shorten runs.

``s_flit0_ready``, ``s_flit1_ready``, ``m_raw_valid``, ``m_flit0_valid``, ``m_flit1_valid`` and
``m_sb_valid`` are register outputs gated by ``rst``, so they are low from the first cycle in which
``rst`` is high through the first cycle after it falls. ``raw_state_req`` is a registered level
without that gate. It still shows its last request in the first cycle of reset and is NOP from the
second cycle in which ``rst`` is high through the first cycle after ``rst`` falls. No port accepts
a transfer while the logic behind it is in reset. Received raw beats and sideband messages are
ignored during reset. ``s_apb_pready`` is low while ``rst`` is high, so an APB access during
reset waits in its access phase until reset ends. Outside reset ``s_apb_pready`` is high in every
access phase, and an access whose setup phase is the first cycle after reset ends completes
normally. An access that is in its setup or access
phase while ``rst`` is high completes in the first cycle after reset ends. A read then returns
the reset value of its offset, with ``s_apb_pslverr`` as for any read of that offset, and a write
takes effect in that cycle. Reset clears every register to its reset value, the negotiated
configuration, the retry state and the replay buffer's bookkeeping (the RAM contents are not
cleared and are never read before being written). There is one clock domain, so a reset of the adapter is a reset of all of
it. The link partner sees the effect through the PHY, which must take the raw interface through
RESET before the adapter can use it again.

Because the gated outputs and ``s_apb_pready`` follow ``rst`` in the same cycle, ``rst`` must
arrive at the adapter no later than 20% of the clock period after the clock edge.

Ports
-----

Flit port transmit (one per stack, N is 0 or 1)
   A beat is taken when valid and ready are both high.

   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description
   ============================ ===== ====== ==================================================
   ``s_flitN_valid``            in    1      Beat offered
   ``s_flitN_ready``            out   1      Register output gated by ``rst`` (see `Clocking
                                             and reset`_). Low in reset, while the stack is not
                                             ACTIVE, while the lane queue cannot take a beat,
                                             while the stack enters a power state (see `Link
                                             states`_) and near a parity block in 68B format
                                             (see `Parity`_)
   ``s_flitN_data``             in    2048   Byte i is bits 8i+7 to 8i
   ``s_flitN_lane_valid``       in    4      Lane i is bytes 64i to 64i+63. Must be 1111 in
                                             the 256B formats and in raw format. In 68B format
                                             it is 0001, 0011, 0111 or 1111 (packed from lane
                                             0), one 64-byte flit payload per lane
   ============================ ===== ====== ==================================================

   In the 256B formats a beat is a 256-byte flit image. The protocol layer drives zero on the
   bytes that the adapter owns (header, CRC and reserved bytes, see `Flit formats`_), and the
   adapter ignores them.

Flit port receive (one per stack)
   Valid-only. The protocol layer must accept every beat.

   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description
   ============================ ===== ====== ==================================================
   ``m_flitN_valid``            out   1      Beat delivered. Register output gated by ``rst``
   ``m_flitN_data``             out   2048   Flit image or lanes
   ``m_flitN_lane_valid``       out   4      Lanes that carry data
   ============================ ===== ====== ==================================================

   In standard 256B format a flit arrives whole with lane valids 1111. In the latency-optimized
   formats a first half (bytes 0 to 127) can arrive alone on lanes 0 and 1 (0011), and its second
   half later on lanes 2 and 3 (1100). When a first half is open, the next beat with lanes 2 and 3
   valid completes it, and lanes 0 and 1 of the same beat begin the next flit. A beat with 1111
   can therefore carry the second half of one flit and the first half of the next. Nothing else
   for the same stack comes between the halves of a flit. In 68B format lane i carries the
   payload of flit i of a received group, so lanes are not packed on receive. All the flits of one
   group for one stack arrive in the same beat. In raw format every raw beat arrives whole.

Flit port state (one per stack)
   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description
   ============================ ===== ====== ==================================================
   ``flitN_state_req``          in    4      Request from the protocol layer: NOP, ACTIVE, L1,
                                             L2, LINKRESET or DISABLED
   ``flitN_state_sts``          out   4      Stack status
   ``flitN_rx_active_req``      out   1      The adapter asks the protocol layer to open its
                                             receiver
   ``flitN_rx_active_ack``      in    1      The protocol layer's receiver is open
   ``flitN_pm_nak``             out   1      One-cycle pulse: the partner refused this stack's
                                             L1 or L2 request
   ``flitN_fmt``                out   3      Negotiated format, valid once the exchange is done
   ``flitN_mux``                out   2      Negotiated multiplexing mode
   ============================ ===== ====== ==================================================

Raw interface
   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description
   ============================ ===== ====== ==================================================
   ``m_raw_valid``              out   1      Register output gated by ``rst``. Never depends
                                             on ``m_raw_ready`` in the same cycle
   ``m_raw_ready``              in    1      The PHY takes the beat
   ``m_raw_data``               out   2048   Held while valid and not ready
   ``s_raw_valid``              in    1      Received beat, no backpressure
   ``s_raw_data``               in    2048   Received data
   ``raw_state_req``            out   4      NOP, ACTIVE, RETRAIN, L1, L2, LINKRESET, DISABLED
   ``raw_linkerror_req``        out   1      Level. The adapter asks the PHY for LINKERROR
   ``raw_state_sts``            in    4      PHY status: RESET, ACTIVE, RETRAIN, L1, L2,
                                             LINKRESET, DISABLED or LINKERROR
   ``raw_phy_retrain_req``      in    1      Level. The PHY asks for a retrain
   ``raw_phy_ce``               in    1      Pulse. PHY correctable error, logged
   ``raw_phy_ue``               in    1      Pulse. PHY uncorrectable error, logged. Outside
                                             RESET the adapter requests LINKERROR
   ``raw_train_retry_ok``       in    1      Training result: retry is supported at the trained
                                             speed and width. Sampled when the exchange starts
   ============================ ===== ====== ==================================================

Sideband
   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description
   ============================ ===== ====== ==================================================
   ``m_sb_valid``               out   1      Register output gated by ``rst``. Message held
                                             until ready
   ``m_sb_ready``               in    1      Serializer takes the message
   ``m_sb_data``                out   64     Message
   ``s_sb_valid``               in    1      Received message, no backpressure
   ``s_sb_data``                in    64     Message
   ============================ ===== ====== ==================================================

APB and interrupt
   ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``, ``s_apb_paddr`` (12 bits),
   ``s_apb_pwdata`` (32), ``s_apb_pstrb`` (4), ``s_apb_pprot`` (3, ignored), ``s_apb_prdata``
   (32, out), ``s_apb_pready`` (out, the inverse of ``rst``) and ``s_apb_pslverr`` (out) form an
   AMBA APB4 slave with a 4 KB window. ``irq`` is a registered level output.

State codes
   The raw and stack state buses share one encoding. A request of 0 means no request.

   ======== ================ ==============================================
   Code     State            Used on
   ======== ================ ==============================================
   0000     RESET (NOP)      status; as a request, no request
   0001     ACTIVE           request and status
   0011     ACTIVE.PMNAK     not used by this block
   0100     L1               request and status
   1000     L2               request and status
   1001     LINKRESET        request and status
   1010     LINKERROR        raw status, stack status
   1011     RETRAIN          raw request and status, stack status
   1100     DISABLED         request and status
   ======== ================ ==============================================

Format and mode codes
   ``flitN_fmt``: 0 raw, 1 standard 256B, 2 latency-optimized, 3 latency-optimized with spare
   bytes, 4 68B. ``flitN_mux``: 0 single stack, 1 static two-stack, 2 dynamic two-stack.

Flit formats
------------

Header
   Every format except raw starts each flit with a 16-bit header, sent little-endian (byte 0 is
   bits 7 to 0).

   ======= ========== ========================================================================
   Bits    Field      Meaning
   ======= ========== ========================================================================
   1:0     type       0 NOP, 1 payload, 2 and 3 reserved (a flit with a reserved type is
                      treated as a CRC failure)
   2       stack      Destination stack
   3       numkind    0: the number is the flit's explicit sequence number. 1: the number is
                      an ack or NAK
   11:4    number     Sequence number, or the acknowledged sequence number
   12      nak        With numkind 1: the number is a NAK
   15:13   credit     Cumulative retimer credit count modulo 8. An adapter sends 0
   ======= ========== ========================================================================

Layouts
   ================== =========================================================================
   Format             Bytes of one flit
   ================== =========================================================================
   raw                0 to 255 protocol data. No header, CRC or retry. Single stack only
   standard 256B      0 and 1 header, 2 to 251 payload, 252 to 255 CRC-32 over bytes 0 to 251
   latency-optimized  0 and 1 header, 2 to 123 payload, 124 to 127 CRC-32 over bytes 0 to 123,
                      128 to 249 payload, 250 and 251 reserved (zero), 252 to 255 CRC-32 over
                      bytes 128 to 251
   latency-optimized  As latency-optimized, with bytes 250 and 251 carrying payload
   with spare bytes
   68B                Per 68B flit: 0 and 1 header, 2 to 65 payload, 66 and 67 CRC-16 over bytes
                      0 to 65. Four flits back to back form a 272-byte group
   ================== =========================================================================

   On the flit port, the image of a 256B-format flit holds the payload at the same byte
   positions as on the wire. In 68B format, lane i of the port carries bytes 2 to 65 of flit i.

CRC-32
   The CRC-32 equals zlib's ``crc32`` over the covered bytes in stream order (reflected
   polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF). It is stored little-endian,
   so the first CRC byte holds bits 7 to 0.

CRC-16
   The CRC-16 uses polynomial 0x1021, initial value 0xFFFF, no reflection (bit 7 of each byte
   first) and no final XOR. Its check value over the ASCII string ``123456789`` is 0x29B1. It is
   stored big-endian, so byte 66 holds bits 15 to 8.

NOP flits
   A NOP has type NOP, stack 0, numkind 1, the current ack number and NAK bit, and an all-zero
   body. A retimer partner puts its full 16-bit cumulative credit count in NOP body bytes 2 and
   3 (little-endian), in addition to the 3-bit count in every header. In 68B format a NOP lane is
   a 68B flit of type NOP with zero payload, except that a retimer partner puts its full count in
   bytes 2 and 3 of the flit, as in a 256B NOP. NOPs never reach a flit port.

68B groups
   A group is the unit of retry in 68B format. Its four payload lanes fill one replay entry, and
   it carries one sequence number. Flits 0 and 2 of a group carry numkind 0 and the group's
   sequence number. Flits 1 and 3 carry numkind 1 with the ack or NAK. This holds whatever the
   kinds of the flits. A group that is not full is completed with NOP flits. A group without any
   payload flit takes no sequence number; its flits 0 and 2 carry the next unused number, which
   the receiver ignores. A CRC failure in any flit fails the whole group, and the receiver
   delivers a group only when all four CRCs pass.

Stream, phase and idle
----------------------

The stream is the sequence of flits, 68B groups and parity blocks that the transmitter sends.
Only valid raw beats carry stream bytes, 256 per beat, so byte counts advance only on valid
beats. Both sides count stream bytes from zero each time the raw interface enters ACTIVE, and
both cut the stream at the same fixed positions: 256 bytes per flit, 272 per group, and parity
blocks where `Parity`_ places them. The phase is the stream offset modulo 256. It is always a
multiple of 16. Sixteen 68B groups fill seventeen beats.

The transmitter may leave any raw cycle empty, at any phase, with one exception. A payload unit
or a NOP sent to carry an ack or NAK must be completed before the transmitter idles. When
nothing else is ready in the cycle after such a unit and the unit does not end on a beat
boundary, the transmitter sends a fill NOP directly behind it, whose first bytes complete the
beat. The tail of a fill NOP may wait in the transmitter for any time. A fill NOP is also sent
where the slot rules allow no payload flit, so that a stack limited to alternate slots is not
stalled.

In raw format there is no stream framing. Each flit port beat becomes one raw beat.

Multiplexing and slot rules
---------------------------

A slot is one 256-byte flit, or one 68B flit inside a group. Empty raw cycles and parity blocks
are not slots, so the flits on the two sides of a block are adjacent. A latency-optimized flit is
one slot even when its halves arrive in different beats.

============== ==================================================================================
Mode           Rule
============== ==================================================================================
single stack   Every slot may carry the negotiated stack
static         No two adjacent slots carry the same stack. NOP slots fill the gaps
dynamic        A stack whose partner receiver advertised a 50% limit never gets two adjacent
               slots. When both stacks are at 100% and both have data, slots alternate
============== ==================================================================================

NOP slots belong to no stack and separate any two stack slots. In 68B format adjacency runs
across the flits of a group and across groups. The receiver checks the partner against the
limits that it advertised itself (static alternation, and in dynamic mode its own 50% limits).
A violation is logged as an uncorrectable error and the flit is still delivered.

In the 256B formats of the one-module build, a slot of a stack that may not take two adjacent
slots owes a NOP slot behind it. The transmitter sends that NOP in the next cycle in which it
could send a payload flit, when neither stack has a flit waiting then. Cycles in which it is held
(``m_raw_ready`` low, no retimer credit, a full window or a replay) do not count, so a loaded link
loses no slot to the rule. When the unit before it does not end on a beat boundary, the NOP is
the fill NOP that completes it, paid from the credit reserve, and otherwise it needs credit like
any NOP. The owed NOP lapses once any other slot follows. A lone flit of that stack on an idle
link therefore never waits for a NOP slot. At ``MODULES`` = 2 the rule is not used. A lone flit
takes module 0's slot when the last slot sent was not its own stack's, and otherwise module 1's
slot behind a NOP in module 0's slot of the same unit, which leaves in the same raw beat.

A received flit that fails its CRC or has a reserved type is a slot whose stack is unknown. It is
not checked, and like a NOP slot it separates the slots on its two sides. In 68B format each flit
is judged by its own CRC, so the good flits of a failed group are still checked.

The transmitter sends a NOP that carries the ack or NAK whenever it has no payload to send and
an ack is owed (see the acks and NAKs part of `Retry`_).

Retimer credits
   When the partner advertised itself as a retimer, the transmitter paces the stream by the
   partner's credit count (9 bits, advertised in the capability word). A credit stands for 256
   data bytes. Every flit or group sent costs its size in credits (a group costs 17/16 of a
   credit), including replays, NOPs and fill NOPs. Parity bytes cost nothing, so a retimer
   partner must hold 64 x N bytes beyond its advertised credits when parity is on. Credits return
   through the 3-bit header field and the 16-bit count in NOP bodies. Without credit the
   transmitter leaves raw cycles empty. A retimer partner must send a NOP with its full count at
   least once for every four credits it frees, because the 3-bit field cannot tell a change of 8.

   The transmitter sends a flit or group only when its credits also cover one fill NOP behind it,
   the credit reserve. The exception is the fill NOP that completes the last beat of a unit (see
   `Stream, phase and idle`_), which the reserve pays for. A flit or group that will end on a beat
   boundary, with no other flit or group in the transmit pipeline, needs no reserve.

   A retimer partner must advertise at least the counts below, because the tail of a fill NOP
   that waits in the transmitter holds credit too. The tail is charged, but the partner frees a
   credit only for 256 data bytes that it has taken, and the next unit still needs its own cost
   and the reserve. With a lower count the transmitter can stop at some stream position with
   that tail waiting. It then sends nothing until the partner's replay timer expires and the
   partner retrains the link, and if the partner has no unacknowledged unit of its own, the link
   stays stopped.

   ============== ========================= ============= =====================================
   Format         Without parity, or N = 4  N of 1 or 2   Most credit held before a unit that
                                                          needs the reserve
   ============== ========================= ============= =====================================
   256B formats   1                         3             1 at N of 1 or 2
   68B            3                         4             14/16, 22/16 at N = 2, 26/16 at N = 1
   ============== ========================= ============= =====================================

   In the 256B formats without parity or at N = 4 every flit ends on a beat boundary, so no fill
   NOP and no reserve is needed. At N of 1 or 2 the blocks move the flits off the boundary.
   In 68B format a group and the reserve cost 34/16. Without parity or at N = 4 a tail of 15/16
   is followed by a group that ends on the boundary and needs no reserve. At N of 1 or 2 the
   parity bytes leave up to 12/16 (N = 1) or 8/16 (N = 2) of the data bytes sent short of a
   whole credit, in addition to the tail.

   A retrain empties the retimer's buffer, and beats in flight are lost. When the raw interface
   enters ACTIVE, the transmitter therefore restarts from the advertised credits, and a retimer
   partner restarts its cumulative count at zero and sends a NOP with its full count before it
   returns any credit. No credit is lost or counted twice across a retrain.

Retry
-----

Retry is on when both sides support it and the format is not raw. It stays on until the next
raw-interface reset.

Sequence numbers
   Sequence numbers are 8 bits. The first unit after the raw interface leaves RESET is number 0.
   Every payload flit in a 256B format, and every 68B group with at least one payload flit,
   takes the next number and one replay entry. At most 64 units are unacknowledged, and the
   replay entry of an unacknowledged unit is never written.

Explicit numbers and acks
   In the 256B formats, payload flits alternate between carrying their own number (numkind 0)
   and carrying an ack or NAK (numkind 1). The first payload flit after the raw interface
   enters ACTIVE, and the first after a replay starts, carries its own number. A flit that
   carries an ack has the number of the previous payload flit plus one. A NOP always carries
   the ack or NAK. The ack number names the last unit received in order. After reset it is 255.

Acks and NAKs
   A header with numkind 1 that passes its CRC acknowledges every unit up to its number. In 68B
   format the ack of a group is taken from flit 3, or from flit 1 when flit 3 fails its CRC,
   whatever the CRCs of flits 0 and 2. A group whose flits 1 and 3 both fail carries no ack. The
   3-bit credit count is taken from the same header, and the full count of a NOP lane only from a
   group whose four CRCs pass. An ack number outside the range from the oldest unacknowledged unit
   minus one to the newest unit sent is a protocol error: the adapter requests LINKERROR and logs
   an uncorrectable error. A NAK acknowledges up to its number and asks for a replay from the next
   unit.

   The receiver owes an ack when its ack number has changed since the last header that carried
   an ack and left the transmitter whole, when a NAK is waiting, or when it has received a
   duplicate since the last such header. A unit samples the ack number and NAK bit once, a few
   cycles before it is sent. A header counts as sent once the last byte of its flit or group has
   entered the raw transmit buffer.

Receiving units
   The receiver keeps the expected number, which is 0 after reset. For a unit with a good CRC
   and number n, let d be (n minus expected) modulo 256.

   ============ ===========================================================================
   d            Action
   ============ ===========================================================================
   0            Accept: deliver and advance the expected number
   128 to 255   Duplicate: drop without a log, and owe an ack
   1 to 127     Gap: start an error episode
   ============ ===========================================================================

   A CRC failure also starts an error episode and is logged as correctable. A gap is logged as
   correctable only when it starts an episode. The gaps that follow inside an open episode are the
   expected result of the error that opened it and are not logged again, while every CRC failure is
   logged. A duplicate received inside an episode still makes the receiver owe an ack. An episode
   discards everything until a unit arrives with numkind 0, a number equal to the expected one and
   a good CRC. That unit ends the episode and is accepted. In the latency-optimized formats the
   good CRC is that of the first half, and the first half ends the episode (see Latency-optimized
   halves below). Implicit numbers (numkind 1 on a payload flit) follow from the last good payload
   flit, accepted or duplicate. Inside an episode, flits with implicit numbers are discarded.
   There is no NAK withdrawal and no selective NAK.

   An episode start makes a NAK pending. The first unit with an ack header that is sampled while
   the NAK is pending carries the NAK with the ack number of that moment, in flits 1 and 3 of a
   68B group. Units sampled after it carry plain acks. The pending NAK is cleared once a unit with
   a NAK has been sent, unless an episode is open whose ack point is not that NAK's number. The
   next unit carries the NAK again in two cases only: the raw interface leaves ACTIVE before the
   unit that carried it has been sent, or an episode starts after the ack number has moved since
   that unit was sampled. An episode that starts at the number of a NAK that is sampled but still
   pending therefore shares that NAK. The NAK is sent even when its episode has ended before any
   unit sampled it, so the partner replays once for it. No episode sends more than one NAK, and
   every episode sends one unless an earlier episode's NAK clears the pending NAK first.

Replay
   A replay resends every unacknowledged unit from the NAKed point plus one (after a NAK) or from
   the oldest unacknowledged unit (after a timeout or a retrain). It reproduces the original slot
   pattern: one NOP slot before the first replayed unit, one before every unit that had NOP slots
   between it and the previous stored unit when it was first sent, and one after the last
   replayed unit before new traffic. The NOP slots that a replay sends count here too, so a new
   unit that the arbiter first issues behind a replay's NOP slots gets a NOP slot before it when a
   later replay resends it. A unit that is first sent inside a replay (one taken while the raw
   interface was down) gets none. A NAK during a replay restarts it from the new NAKed point,
   unless the replay is already at that unit and its explicit number is still to come, in which
   case the repeated NAK is ignored.
   Acks during a replay free entries, and the replay skips them. A cycle in which the replay
   moves past freed entries sends a fill NOP in place of a unit, so a replayed unit's tail never
   waits behind the skip and the stream does not rest there. The first unit sent after such a
   skip carries its explicit number, so the receiver never derives a wrong implicit number. In
   68B format with parity, the NOP after the last replayed unit is repeated while the stream
   end is within 544 data bytes of the next block, as `Parity`_ requires. With a retimer
   partner, a replayed unit that would leave its tail waiting for credit is completed by a fill
   NOP paid from the credit reserve. A replay can therefore carry extra NOP slots. Extra NOP
   slots never break the slot rules.

Replay timer and count
   The replay timer is a 9-bit count that saturates at 0x1FF. It advances in every cycle in which
   the transmitter may send (see `Link states`_), whether it sends or not, while any unit is
   unacknowledged. It clears on ack progress and at every replay start. When it reaches the
   REPLAY threshold, a replay starts and a correctable error is logged. The replay count is a
   2-bit count of replays since the last ack progress. A replay start that would wrap it from 3
   to 0 requests a retrain instead, logs a correctable error, clears the timer and starts no
   replay.

Retrain and reset
   When the raw interface leaves ACTIVE, everything the transmitter holds after the replay buffer
   is discarded, and beats in flight are lost. The flit port lane queues keep their data, and a
   unit that was already taken from a queue is numbered and stored, and first sent by the replay
   after the retrain. Once
   the transmitter may send again, it replays every unacknowledged unit before new traffic, with
   the timer and count starting from zero. The receiver keeps its expected number and
   first-half marker across a retrain and clears them only when the raw interface is in RESET.

Closed stacks
   A unit for a stack whose receiver is not open is refused: the expected number does not
   advance, no ack covers it, and an uncorrectable error is logged. A unit for a stack that is in
   LINKRESET or DISABLED on the receiving side is consumed without delivery or log, and the
   expected number advances. In 68B format the group is refused if any of its payload flits
   would be refused.

Latency-optimized halves
   In the latency-optimized formats each 128-byte half of a flit has its own CRC-32. The header,
   and with it the flit's number, is in the first half. The receiver judges a flit by its first
   half as described under Receiving units, whether both halves arrive in one beat or, at phase
   64 or 128, in two beats. A first half that passes its CRC and carries the expected number is
   released at once, even inside an error episode, and sets the first-half marker to that
   number. It also ends an open episode. The receiver keeps no copy of a first half, so a
   replayed flit that arrives split could never end the episode otherwise.

   The expected number advances only when the second half is delivered, which clears the marker.
   If the second half fails its CRC, an error episode starts and a NAK is owed, even when the
   first half of the same flit has just ended the previous episode, so the replay does not wait
   for the replay timer. While the marker is set, a first half with the marked number is dropped
   without a log and still ends an open episode, and only the second half of that flit is
   delivered.

   ====================================== ====================================================
   First half                             Action
   ====================================== ====================================================
   CRC failure                            Start an episode. Drop the flit
   Expected number, marker clear          Release it, set the marker, end an open episode
   Expected number, marker set to it      Drop it, end an open episode
   Anything else                          As under Receiving units. Drop the flit
   ====================================== ====================================================

   ====================================== ====================================================
   Second half                            Action
   ====================================== ====================================================
   CRC failure                            Start an episode if none is open. The marker stays
   Good, first half released or marked    Deliver it, advance the expected number, clear the
                                          marker
   Good, flit dropped                     Drop it
   ====================================== ====================================================

Parity
------

With parity on in a direction, the transmitter inserts 64 x N parity bytes after every
256 x 256 x N bytes of stream data, with N of 1, 2 or 4. Raw format has no stream framing, so no
parity is inserted or expected in raw format. Data here means flit and group bytes,
NOPs and fill NOPs included. Bit 0 of parity byte k (k from 0 to 64N - 1) is the XOR of every bit
of every data byte of the block whose offset in the block is congruent to k modulo 64N. Bits 7 to
1 are zero. Both sides restart their counts whenever the raw interface enters ACTIVE, so the first
block follows the first 65536N data bytes after ACTIVE entry.

Because 64N divides 256, a block always starts at a phase that is a multiple of 64N and never
spans two beats, and the offset of a data byte in its block is congruent to its position in its
raw beat modulo 64N. In the 256B formats a block always falls between two flits. In 68B format a
block can fall inside a group, at any 16-byte boundary of it, and the rest of the group follows
the block. Both gearboxes realign in 64-byte steps around each block.

The receiver strips the parity bytes and compares them with its own accumulation. A mismatch in
bit 0 of any parity byte, or a parity byte with any of bits 7 to 1 set, is logged as a correctable
error (CE bit 4) and changes nothing else: the data, the retry state and the link state are not
affected.

Transmit latency with parity
   A 68B group that is placed in the same gearbox step as a parity block can need three beats
   and miss the transmit latency limit. In 68B format with parity on, the transmitter therefore
   sends a payload group only where at least 272 data bytes remain before the next block. A
   block that is due at the current position counts as no data bytes remaining. Where fewer
   remain, it sends a NOP group (four fill NOP flits, or an ack-carrying group when an ack is
   owed) whether or not payload is waiting, and that group carries the block. While fewer than
   544 data bytes remain and no payload group is sent, it also sends NOP groups, so the stream
   never rests there, and ``s_flitN_ready`` is low. This holds during and after a replay too: a
   replay that ends there repeats its last NOP group until the stream is past the block. This
   adds at most two NOP groups per block.
   Credit pacing can hold the stream at such a position, and the ready stays low there.
   Replayed groups and NOP groups can contain a block. In the 256B formats no such rule is
   needed, because a flit and the block ahead of it always fit in two beats.

Flit port ready near a block
   The transmitter applies the rule above to its own stream end, which leads the raw TX port.
   In cycle t both ``s_flitN_ready`` are low if the stream end of cycle t-2 leaves fewer than 544
   data bytes before the next block. The stream end includes every group that the transmitter
   has sent or taken into its pipeline, new, replayed or NOP, and it can be up to seven groups
   ahead of the port: three in the pipeline registers and four whose first bytes wait behind the
   beat on ``m_raw_data``. The ports do not show where in that range it is, so the cycles in
   which the ready must be low cannot be computed exactly from them, and the bounds below are
   the tightest that they give. Groups are numbered from ACTIVE entry, and A(k) is the first
   cycle in which a byte of group k is valid on ``m_raw_data``.

   ======================================= ====================================================
   Bound                                   Reason
   ======================================= ====================================================
   Group k is in the stream end by cycle   A new group reaches ``m_raw_data`` 4 cycles after it
   A(k) - 2                                is taken into the pipeline, a replayed group 2
                                           cycles after it enters the stream end, and both
                                           later under backpressure
   Group k is not in the stream end before At most seven groups of the stream end have had no
   cycle A(k - 7)                          byte on ``m_raw_data``
   Both readies are low in at least one    G is the last group that ends at or before the
   cycle t with A(G - 7) + 2 <= t <= A(G)  block. For one cycle the stream end is the end of
                                           G, which is within 544 data bytes of the block
   ======================================= ====================================================

   The last row holds when groups G - 7 to G are sent in one ACTIVE period. The ready can be low
   in other cycles for other reasons, and no cycle is named in which it must be high.

Negotiation
   Parity is negotiated in every retrain and only there. To enable it, set PARITY.enable on both
   adapters and request a retrain once RESULT.valid is set. In the first cycle of every retrain each
   adapter samples its PARITY register and its negotiated format, which counts as raw while the
   capability exchange has not finished, and sends PAR_REQ with its request number. With the enable
   set, the N code of PAR_REQ is the PARITY N code (code 3 is sent as 2). With the enable clear, and
   always in raw format, it is 3, which asks for no parity. A write to PARITY during a retrain takes
   effect in the next one.

   The partner answers with PAR_ACK when the request asks for parity, its own sampled enable is set
   and its format is not raw, and with PAR_NAK otherwise. The answer carries the request number of
   the PAR_REQ that it answers. A direction inserts parity only after a request that asks for parity
   was acked. A receiver follows its latest answer in the retrain: after a PAR_ACK it expects parity
   with the N of the request it acked, and after a PAR_NAK it expects none. The requester sends
   PAR_REQ again every 2048 ticks until it gets an answer, because a lost answer would leave the two
   sides disagreeing. The adapter does not request the retrain exit until its request is answered.
   When 8192 ticks pass after the request became due without an answer, it requests LINKERROR and
   logs a handshake timeout (UE bit 2).

   The request number is 8 bits. It is 0 in the first request after reset and advances by one,
   modulo 256, with the request of every retrain, which keeps its number even when the retrain ends
   before its PAR_REQ has left. The resends of a request carry its number. An answer counts when it
   arrives in RETRAIN while a request is outstanding whose first PAR_REQ has left, and carries that
   request's number. One that arrives before that PAR_REQ has left can be dropped. Any other PAR_ACK
   or PAR_NAK is dropped without a log and changes nothing. An answer that waited in the sideband
   through a retrain therefore never answers the next request.

   An adapter answers PAR_REQ only in RETRAIN. One that arrives in any other state (the partner's
   PHY entered RETRAIN first, from ACTIVE or from a power state) is held and answered in the first
   cycle of the next RETRAIN. When more than one arrives outside RETRAIN, the last one is held. A
   held PAR_REQ is dropped, and one that arrives is not held, while the raw interface is in RESET,
   and a held one is also dropped when CAP_RESTART arrives, because its sender has been reset since.
   A current request dropped this way is answered at its next resend. A PAR_REQ that arrives while
   this adapter's answer to an earlier one has not yet been sent can go without an answer of its
   own, because the requester's next resend gets one.

   Parity states clear when the raw interface enters RETRAIN and whenever it is in a state other
   than ACTIVE or RETRAIN, so each retrain negotiates them again. An answer decided in the first
   cycle of RETRAIN, to a held request, takes effect after the clear of that cycle. STATE bits 12
   and 13 show the states. Because L1 and L2 clear the states, a link that goes from a power state
   back to ACTIVE without passing through RETRAIN runs without parity until its next retrain.

Agreement of the two sides
   The rules above make the two sides agree on each direction at every ACTIVE entry, whatever
   the sideband delays or loses, provided that the link gives three properties:

   * The sideband keeps the order of each direction (see `Sideband messages`_).
   * The PHY leaves RETRAIN for ACTIVE only after both adapters have requested ACTIVE.
   * Once one side's raw interface has left RETRAIN, neither side's enters RETRAIN again before
     the other side's has left it too.

   Without the third, a side that sees one long RETRAIN while the other sees two sends no second
   request, and its transmit state from the first period outlives the other side's clear.

   In a retrain an adapter sends copies of its current request only, and every copy of an
   earlier request left before them, so the partner's last answer before ACTIVE is an answer to
   the current request. The requester takes an answer to the same request, decided with the same
   sampled enable. A late request can still be answered, but only before the current one, and a
   late answer carries an older number and is dropped. A request is sent even with the enable
   clear, because otherwise a late request could be the last one that the partner answers.

   Numbers repeat after 256 requests and start again at 0 after a reset. A message that waits in
   the sideband through 256 retrains, or through the reset of either adapter, can carry the
   number of a current request, and the two sides can then disagree until the next retrain. The
   same holds for a request held from before the partner's reset when both copies of the
   partner's CAP_RESTART are lost and this side's raw interface does not pass through RESET
   before the next RETRAIN. While the two sides disagree, the receiver takes data for parity
   bytes or parity bytes for data, so CRC checks fail and the units are replayed until the
   replay count rolls over and the retrain that follows negotiates again.

Sideband messages
-----------------

Each message is 64 bits.

======= =========== ==========================================================================
Bits    Field       Meaning
======= =========== ==========================================================================
5:0     opcode      See below
6       stack       Stack of a link management message, otherwise 0
62:7    payload     Per opcode; unused bits are 0 on send and ignored on receive
63      parity      Even parity: the XOR of all 64 bits is 0
======= =========== ==========================================================================

======= ============ =========================================================================
Opcode  Name         Payload
======= ============ =========================================================================
0x01    ADV_CAP      Bits 24:0 the advertised capability word
0x02    FIN_CAP      Bits 24:0 the resolved capability word
0x03    ADV_STALL    None. Restarts the partner's exchange timer
0x04    FIN_STALL    None. Restarts the partner's exchange timer
0x05    CAP_RESTART  None. The sender's reset has ended or its raw interface has entered RESET.
                     Sent twice
0x08    LM_REQ       Bits 3:0 the requested stack state
0x09    LM_RSP       Bits 3:0 the granted stack state
0x0A    LM_PMNAK     Bits 3:0 the refused power state
0x10    PAR_REQ      Bits 1:0 the N code, 3 for no parity, bits 9:2 the request number
0x11    PAR_ACK      Bits 9:2 the request number of the answered PAR_REQ
0x12    PAR_NAK      Bits 9:2 the request number of the answered PAR_REQ
======= ============ =========================================================================

The adapter relies on the sideband to deliver the messages of each direction in the order in which
they were sent. The sideband can lose a message but must never repeat one. A received message with
bad parity or an unknown opcode is dropped and logged as a correctable error. Link management and
parity messages are sent before stall messages, and stall messages before ADV_CAP, FIN_CAP and
CAP_RESTART, which leave in the order in which they arose. When both a link management and a
parity message wait, they take turns. These rules apply to every waiting message, also to one
that is held back because an earlier message of its own class has not left yet (a PAR_NAK behind
a PAR_REQ, for example).

Capability exchange
-------------------

Capability word
   ====== ================ ==================================================================
   Bit    Name             Meaning when set
   ====== ================ ==================================================================
   0      fmt_raw          Raw format
   1      fmt_std          Standard 256B format
   2      fmt_lat          Latency-optimized format
   3      fmt_latspare     Latency-optimized format with spare bytes
   4      fmt_68b          68B format
   5      retry            Retry
   6      mux_static       Static two-stack multiplexing
   7      mux_dynamic      Dynamic two-stack multiplexing
   8      stack0           Stack 0 enabled
   9      stack1           Stack 1 enabled
   10     limit0           The sender's stack 0 receiver accepts at most 50%
   11     limit1           The sender's stack 1 receiver accepts at most 50%
   12     retimer          The sender is a retimer
   21:13  credits          The retimer's credits, one per 256 bytes of its buffer
   22     dp               The sender is the downstream port
   23     streaming        The sender is in streaming mode
   24     modules          The sender's module count minus one (see `Two-module build`_)
   ====== ================ ==================================================================

Local capabilities
   The adapter builds its word from CAP_EN and CTRL when the raw interface enters ACTIVE from
   RESET. Retry is advertised when CAP_EN.retry is set and ``raw_train_retry_ok`` is high. A
   format other than raw is advertised only together with retry. An adapter advertises retimer
   0 and credits 0. Changes to CAP_EN, CTRL.dp and CTRL.streaming take effect at the next
   exchange.

Sequence
   The downstream port (CTRL.dp set) sends ADV_CAP, waits for the upstream port's ADV_CAP,
   resolves, sends FIN_CAP with the result and applies it. The upstream port waits for the
   downstream port's ADV_CAP, answers with its own ADV_CAP (this design does not revise it),
   waits for FIN_CAP, checks it against its own resolution and applies it. The upstream port
   sends its ADV_CAP even when it already knows the resolution fails, so both sides fail
   together. In streaming mode (CTRL.streaming set on both sides) both send ADV_CAP at once,
   neither sends FIN_CAP, each applies its own resolution of the two words, and CTRL.dp is
   ignored.

   An ADV_CAP that arrives while the local raw interface is still in RESET is kept for the
   exchange, so a small skew between the two sides costs nothing. A kept ADV_CAP belongs to the
   partner's current session only, and a later ADV_CAP replaces it. It is dropped when a
   CAP_RESTART arrives, when the local raw interface passes through any state other than RESET
   and ACTIVE, and when it has waited 8192 ticks with the local raw interface in RESET, because
   the partner's exchange has timed out by then. A replacing ADV_CAP starts the wait again. An
   ADV_CAP or FIN_CAP that the current step does not expect fails the exchange.

   The adapter sends CAP_RESTART twice when its reset ends and whenever its raw interface enters
   RESET from another state, and it sends its next ADV_CAP or FIN_CAP only after both. The two
   copies follow the class order of `Sideband messages`_, so link management, parity and stall
   messages that wait can leave between them. A received CAP_RESTART drops a kept ADV_CAP and a
   held PAR_REQ (see `Parity`_) and has no other effect, so the second copy only matters when the
   first is lost. A partner that
   resets and returns therefore announces itself before its new ADV_CAP even when one of the two
   messages is lost to a sideband error, and the first exchange after its return resolves on its new
   capabilities, however soon it returns. This relies on a CAP_RESTART reaching the partner before
   the link, trained again, shows ACTIVE there, because a sideband message takes far less time than
   training. When both copies are lost, only the other rules above drop the kept word.

   With CTRL.cap_hold set the adapter holds its ADV_CAP back and sends ADV_STALL every 2048
   ticks, the first 2048 ticks after the hold starts, until the bit is cleared. The period is a
   quarter of the timeout, so the partner survives the loss of one stall message. The adapter
   never sends FIN_STALL, and it treats a received FIN_STALL like ADV_STALL.

FIN_CAP word
   The FIN_CAP word has exactly one format bit set, the retry bit as resolved, the bit of the
   chosen mode (none for single stack), the enabled stack bits, dp set and the common modules
   bit. All other bits are zero. The upstream port compares all 25 bits with its own resolution.

Resolution
   The common word is the AND of the two words.

   1. If both advertise raw, the format is raw, retry is off, and the mode is single stack with
      stack 0 if it is common, otherwise stack 1. No common stack is a failure.
   2. Otherwise the format is the first one of latency-optimized with spare bytes,
      latency-optimized, standard 256B and 68B that both advertise, counting formats only when
      both also advertise retry. No such format is a failure.
   3. Retry is on when both advertise it and the format is not raw.
   4. The mode is dynamic when both advertise dynamic and both stacks are common, otherwise static
      when both advertise static and both stacks are common, otherwise single stack with stack 0
      when it is common, otherwise stack 1. No common stack is a failure.
   5. The partner's limit bits set this transmitter's 50% limits, its retimer bit turns on credit
      pacing, and its credits field gives the initial credits.

   A DP meeting a DP, streaming straps that differ, and a FIN_CAP that differs from the upstream
   port's own resolution are failures too.

Timeout
   Ticks are counted while the raw interface is ACTIVE and the exchange is unfinished. Each
   ADV_STALL or FIN_STALL from the partner restarts the count. A side that holds its own
   advertisement with CTRL.cap_hold keeps its count at zero. RETRAIN pauses the count. A raw
   state other than ACTIVE, RETRAIN or RESET ends an unfinished exchange without a log. At 8192 ticks (8.2 ms at 1 us per
   tick, inside 8 ms -0%/+50%) the exchange fails. A failure requests LINKERROR and logs an
   uncorrectable error. The result holds until the raw interface returns to RESET, so a retrain
   does not repeat the exchange.

Link states
-----------

The adapter keeps a mirror of the raw interface state and one state machine per stack. A stack
that the exchange did not enable stays in RESET, except that it enters LINKERROR when the raw
interface reports LINKERROR.

Bring-up
   After reset, with CTRL.link_en set, the adapter requests ACTIVE on the raw interface. The PHY
   trains and reports ACTIVE, and the capability exchange runs. Each enabled stack then comes up
   on its own. When the protocol layer requests ACTIVE, the adapter sends LM_REQ(ACTIVE) for the
   stack. When the partner's LM_REQ(ACTIVE) arrives, the adapter raises ``flitN_rx_active_req``,
   waits for ``flitN_rx_active_ack`` and then sends LM_RSP(ACTIVE). The adapter sends the stack's
   flits only after the partner's LM_RSP(ACTIVE) has arrived. The status is ACTIVE once both have
   happened and only while the raw interface is ACTIVE. Every request waits at most 8192 ticks
   for its answer. A timeout requests LINKERROR.

Transmit permission
   The transmitter may send while the raw interface is ACTIVE, no stack is still in RETRAIN and
   LINKERROR is not requested. Without the permission it sends no new unit.

Transitions
   ============== ========== ==============================================================
   Transition     Direction  Rule
   ============== ========== ==============================================================
   RETRAIN        bottom-up  Raw RETRAIN moves every ACTIVE stack to RETRAIN. The adapter
                             requests the exit only when every such stack is there and its
                             parity request is answered. When the raw interface is
                             ACTIVE again, each stack repeats its ACTIVE handshake with its
                             receiver left open
   LINKERROR      bottom-up  Raw LINKERROR moves every stack to LINKERROR and wins over every
                             other transition. A stack enters LINKERROR only this way, also
                             when the adapter requested it (see LINKERROR request below).
                             It ends only when the raw interface goes to RESET
   L1, L2         top-down   The protocol layer requests it, and one LM_REQ and its answer
                             take both sides there (see Power states below). When every
                             enabled stack is in a power state, the adapter requests L1 (L2
                             when all are in L2) on the raw interface. The adapter relies on
                             the PHY to enter L1 or L2 only when both adapters request it. A
                             request for ACTIVE wakes the link
   LINKRESET,     top-down   Negotiated per stack with LM_REQ and LM_RSP and propagated to the
   DISABLED                  raw interface when every enabled stack has it, DISABLED over
                             LINKRESET. Raw LINKRESET or DISABLED moves every stack with it.
                             The stack's queued transmit flits are discarded. It requests
                             ACTIVE again only when none of its old units is unacknowledged
   ============== ========== ==============================================================

   Retrain is requested by ``raw_phy_retrain_req``, by CTRL.retrain and by a replay count
   rollover. A retrain request is held until the raw interface leaves ACTIVE.

   With no stack enabled (for example after a raw LINKRESET or DISABLED that ended an unfinished
   exchange), the adapter never requests LINKRESET or DISABLED, and in raw LINKRESET or DISABLED
   it requests no other state. The raw interface then leaves that state only when the partner's
   side takes it through RESET.

Power states
   A stack whose protocol layer requests L1 or L2 while it is ACTIVE closes its transmit side
   (its flit port ready falls while the status stays ACTIVE). It sends LM_REQ once its lane queue
   is empty and none of its units is unacknowledged, so no flit that the port took is held
   through the power state. Until the adapter takes the request for the sideband, which is at the
   latest when it is presented on ``m_sb_data``, a change of the protocol layer's request
   withdraws it and reopens the port. A withdrawn request is never sent. A request that was taken
   stands until its answer, whatever the protocol layer requests.

   The partner answers LM_RSP if its stack is ACTIVE, its protocol layer requests the same state
   and no request of its own for another state is under way, and LM_PMNAK otherwise. Before
   LM_RSP it closes its transmit side and drains in the same way. If its protocol layer's request
   changes or its raw interface leaves ACTIVE during that drain, it answers LM_PMNAK and reopens.
   An answer is decided when the adapter loads it for the sideband and does not change after
   that. A request of its own for the same state that was not yet taken is dropped, and the answer
   stands in for it.

   The answering stack enters the state in the cycle after the adapter takes its LM_RSP for the
   sideband, and starts no request in that cycle. The requesting stack enters in the cycle after
   the LM_RSP arrives. When the two requests cross, each side answers the other's and enters on
   the first LM_RSP that it sends or receives. An answer to its own request that arrives after
   that, or after its own LM_RSP for the same state was decided, changes nothing.

   An LM_PMNAK to the stack's own request pulses ``flitN_pm_nak`` and reopens its port, and the
   stack stays ACTIVE. It does not request that state again until its protocol layer's request
   changes or the stack leaves ACTIVE, but it still answers the partner's requests.

   A RETRAIN keeps a request that was taken and an LM_RSP that was decided, and the stack enters
   the power state from RETRAIN on them. An LM_PMNAK that arrives in RETRAIN pulses nothing and
   is not remembered. While such a request or answer is open, the stack does not repeat its
   ACTIVE handshake.

   A stack in L1 or L2 that receives LM_REQ(ACTIVE) answers it as in bring-up and sends its own
   LM_REQ(ACTIVE), whatever its protocol layer requests.

LINKERROR request
   Each cause in `Errors`_ whose action is LINKERROR raises ``raw_linkerror_req``. The request
   changes no stack state. Until the raw interface reports LINKERROR, the adapter behaves as
   follows:

   * Each stack keeps its state, apart from the transitions that the raw status, the partner's
     requests or the answers to its own earlier requests cause. Its receiver stays as it was, so
     the units that arrive are still delivered until the raw status leaves ACTIVE.
   * Both flit ports' ready are low, and the transmitter has no permission to send.
   * No stack sends a request of its own. A request that is not yet queued for the sideband
     engine waits, and entering LINKERROR drops it. A stack whose handshake timed out keeps its
     request open and does not ask again. Answers to the partner's requests are still sent.

Handshake rules
   The adapter registers ``raw_state_sts`` and ``raw_phy_ue`` once, so every reaction to a PHY
   status change or error starts one cycle after it. It registers ``flitN_state_req`` and
   ``flitN_rx_active_ack`` the same way, so every reaction to them also starts one cycle later.
   ``raw_state_req`` is a registered level and is NOP when no transition is wanted.
   ``raw_linkerror_req`` stays high until the raw interface reports LINKERROR and a stack
   requests ACTIVE again, or until the raw interface is in RESET.

   Received beats follow the status of their own cycle instead. A beat is taken when
   ``s_raw_valid`` is high in a cycle in which ``raw_state_sts`` is ACTIVE, and a beat in any other
   cycle is ignored. Every taken beat counts in the stream position and in the parity check, so the
   PHY can deliver a beat in the first cycle in which it shows ACTIVE. When the status leaves
   ACTIVE, the units completed by the beats of its last two ACTIVE cycles are still inside the
   receiver and are dropped like beats in flight. With retry on, the partner replays them.

   Each side has at most one link management request outstanding per stack, and every request
   gets exactly one answer, in order. A request stays outstanding until its answer arrives, also
   after its stack has entered a power state. A request that the sender abandons (because the
   stack went down meanwhile) is void: its answer is discarded. An ACTIVE request that arrives
   while the stack enters LINKRESET or DISABLED is answered with LM_PMNAK carrying ACTIVE. The
   answer to an L1, L2, LINKRESET or DISABLED request grants the higher of the two sides'
   requested states when both asked for LINKRESET or DISABLED.

   The adapter's reset and a raw RESET end every link management request and answer in both
   directions. An answer that arrives while no request of its stack is outstanding, or that
   names another state than the outstanding ACTIVE, L1 or L2 request, is dropped without effect.
   A lost link management message is recovered only by the handshake timeout, which requests
   LINKERROR.

   After a stack was taken down by the partner, the raw interface or LINKERROR, a request for
   ACTIVE that the protocol layer kept asserted does not count. The protocol layer must return
   to NOP and request ACTIVE again.

Errors
------

==================================== ================================ ================
Condition                            Action                           Log
==================================== ================================ ================
CRC failure or reserved type         error episode, one NAK           CE bit 0
sequence gap                         error episode, one NAK           CE bit 1
replay timer expiry                  replay                           CE bit 2
replay count rollover                retrain request                  CE bit 3
parity mismatch                      none                             CE bit 4
sideband parity or unknown opcode    message dropped                  CE bit 5
PHY correctable error                none                             CE bit 6
ack outside the window               LINKERROR                        UE bit 0
capability exchange timeout          LINKERROR                        UE bit 1
state or parity handshake timeout    LINKERROR                        UE bit 2
failed resolution, DP meeting DP     LINKERROR                        UE bit 3
partner slot rule violation          flit delivered                   UE bit 4
unit for a closed stack receiver     refused, no ack                  UE bit 5
PHY uncorrectable error              LINKERROR                        UE bit 6
unit of a stack in LINKRESET or      consumed without delivery        none
DISABLED
==================================== ================================ ================

Registers
---------

The registers are 32 bits wide at byte offsets in a 4 KB window. Unmapped and unaligned offsets
read as zero and complete with ``s_apb_pslverr`` high. The read data is sampled in the setup
phase of the transfer. Writes to read-only offsets are ignored without an
error. Byte strobes apply to every writable field.

=========== ============ ======= ===========================================================
Offset      Name         Access  Fields (reset value)
=========== ============ ======= ===========================================================
0x000       ID           RO      0x4C4B0100
0x004       CTRL         RW      bit 0 dp (0), bit 1 streaming (0), bit 2 cap_hold (0),
                                 bit 3 link_en (1), bit 4 retrain (write 1 to request a
                                 retrain, reads 0). The adapter requests ACTIVE from raw
                                 RESET, LINKRESET, DISABLED and LINKERROR only while
                                 link_en is set. Clearing it does not stop a running link,
                                 a retrain or a wake from L1 or L2
0x008       CAP_EN       RW      bits 11:0 in the capability word layout, bits 31:12 read
                                 zero (0x3FE: every
                                 format but raw, retry, static, dynamic, both stacks, no
                                 limits)
0x00C       PARITY       RW      bit 0 enable (0), bits 2:1 N code: 0 for N=1, 1 for N=2,
                                 2 for N=4 (0). Code 3 is stored as written and acts as N=4
0x010       REPLAY       RW      bits 8:0 replay timer threshold (0x100). It must be at
                                 least the ack round trip of the link in cycles. A shorter
                                 one replays units whose acks are on their way, and a much
                                 shorter one (4 against a 48-cycle round trip) makes every
                                 fourth expiry a retrain, so the link carries nothing
0x020       CE_LOG       RW1C    bits 6:0 correctable error bits (0), bits 31:7 read zero
0x024       CE_IRQ_EN    RW      bits 7:0 interrupt enables for CE_LOG (0), bits 31:8 read
                                 zero. Bit 7 has no source
0x028       UE_LOG       RW1C    bits 6:0 uncorrectable error bits (0), bits 31:7 read zero
0x02C       UE_IRQ_EN    RW      bits 7:0 interrupt enables for UE_LOG (0), bits 31:8 read
                                 zero. Bit 7 has no source
0x030       REPLAY_CNT   RO/WC   replays started, saturating (0). Any write clears it,
                                 whatever its byte strobes
0x034       NAK_CNT      RO/WC   units sent with a NAK, saturating (0). Any write clears
                                 it, whatever its byte strobes
0x040       RESULT       RO      bits 2:0 format, bit 3 retry, bits 5:4 mode, bits 7:6 stack
                                 enables, bits 9:8 partner limits, bit 10 partner retimer,
                                 bits 19:11 partner credits, bit 31 valid
0x044       STATE        RO      bits 3:0 raw status, bits 7:4 stack 0, bits 11:8 stack 1,
                                 bit 12 parity inserted on transmit, bit 13 parity expected
                                 on receive
=========== ============ ======= ===========================================================

``irq`` is high one cycle after any bit is set in both CE_LOG and CE_IRQ_EN, or in both UE_LOG
and UE_IRQ_EN.

Concurrent events
   ==================================================== ===========================================
   Events in the same cycle                             Outcome
   ==================================================== ===========================================
   hardware sets a log bit, software writes 1 to clear  the bit stays set
   a counter increments, software writes it             the counter reads 1
   an ack and a NAK in received headers                 headers are processed in stream order
   a NAK arrives during a replay                        the replay restarts from the NAKed point
   the replay timer fires while a NAK arrives           one replay starts, from the NAKed point
   a retrain and a replay start                         the retrain wins; the replay runs after it
   a retrain request while LINKERROR is requested       LINKERROR wins
   DISABLED and LINKRESET requested for the raw port    DISABLED wins
   ==================================================== ===========================================

Latency and throughput
----------------------

Transmit latency is measured from the cycle in which the flit port takes a beat to the cycle in
which the raw beat carrying the flit's last byte is valid on ``m_raw_data``, on an idle link. The
link is idle when, in the cycle the beat is taken, every earlier flit, group and NOP has entered
the output buffer (a fill NOP tail may wait in the gearbox), the output buffer is empty,
``m_raw_ready`` stays high and the window has room for a unit. With a retimer partner the
transmitter must also hold credit for two units beyond the reserve. The latency is at most 5 cycles in every format and phase, parity on
or off, for every 256-byte flit and every 64-byte flit of a 68B group. The first byte of the
first flit of a flit port beat leaves 4 cycles after the handshake, or 5 when a parity block fills
the rest of the raw beat ahead of it. The other flits of the beat follow it in stream order, so in
68B format a later flit of the beat can start in the next raw beat.

Receive latency is measured from the cycle in which ``s_raw_valid`` carries the raw beat holding
the flit's last byte to the cycle in which the flit is valid on the flit port. It is at most 7
cycles, and at most 5 for a latency-optimized first half. In 68B format a flit is delivered with
its group, so its latency is measured from the beat that holds the last byte of the group. When
the beats of a group arrive back to back, every 68B flit also reaches the port at most 7 cycles
after the beat holding its own last byte, with or without a parity block inside the group.

The payload-slot fraction is the share of the 256B slots of raw beats accepted by the PHY that
carry payload flits (one slot per beat at one module, two at two modules). The goodput is the
same share counting each payload flit once, in the slot of its first transmission. Because every
flit is delivered, this equals the count of flits delivered for the first time, apart from the
flits still in flight when the measurement ends.

Two-module build
----------------

``lk_adapter`` takes a parameter, ``MODULES``, of 1 or 2. With 1 (the default) it is the
one-module adapter that the sections above describe. With 2 it drives two bonded x64 modules and
moves 512 bytes per clock in each direction. The PHY trains both modules, deskews them and
presents one raw state machine and one beat per cycle, so the adapter still sees one raw
interface, twice as wide. Everything above holds at ``MODULES`` = 2 except where this section
says otherwise. The one-module build is unchanged by the parameter, apart from the flit port rule
for partial units below, which holds in both builds.

Ports
   Only the data and lane valid ports change width. The sideband, APB, interrupt, timebase and
   every state port are the same in both builds.

   ============================ ===== ====== ==================================================
   Port                         Dir   Width  Description at ``MODULES`` = 2
   ============================ ===== ====== ==================================================
   ``s_flitN_data``             in    4096   Module slot m is bytes 256m to 256m+255
   ``s_flitN_lane_valid``       in    8      Lane i is bytes 64i to 64i+63, so module slot m
                                             is lanes 4m to 4m+3
   ``m_flitN_data``             out   4096   As ``s_flitN_data``
   ``m_flitN_lane_valid``       out   8      As ``s_flitN_lane_valid``
   ``m_raw_data``               out   4096   Module m is bits 2048m to 2048m+2047
   ``s_raw_data``               in    4096   As ``m_raw_data``
   ============================ ===== ====== ==================================================

Module streams
   Each module carries its own stream, exactly as a one-module link does, with its own headers,
   CRCs, 68B groups, fill NOPs and parity blocks. One ``m_raw_valid`` and one ``s_raw_valid``
   cover both modules, so every valid beat carries 256 stream bytes on each module. Both streams
   therefore have the same byte count, the same phase and the same block positions, and an
   empty raw cycle is empty on both. In raw format a flit port beat of 4096 bits becomes one raw
   beat, and the lane valids must be all ones.

Units and slot order
   A unit is two slots, one on each module, that are issued, numbered, stored and replayed
   together: two 256-byte flits in the 256B formats, or two 68B groups in 68B format. The slot
   order of the link is module 0's slots of a unit, then module 1's, then the next unit. In 68B
   format that is flits 0 to 3 of module 0's group, then flits 0 to 3 of module 1's group. The
   slot rules of `Multiplexing and slot rules`_ apply over this order, so adjacency runs across
   the module boundary inside a unit and from module 1's last slot to module 0's first slot of
   the next unit. In static mode, and for a stack limited to 50%, a stack therefore gets at most
   one of a unit's two slots in the 256B formats and at most four of its eight 68B flits.

Transmit beats
   In the 256B formats a beat offers one flit (lane valids 00001111) or two (11111111). In 68B
   format it offers one to eight 64-byte flit payloads, packed from lane 0. The flits of a beat
   are placed in lane order into the slot order, and those that do not fit the current unit
   leave in the next one. The receive side of the flit port is unchanged in kind: a flit leaves
   on the lanes of the module slot in which it arrived, with no compaction, so a beat can carry
   module 1's slot alone (11110000). The protocol layer assembles each module slot on its own.
   The flits of one stack are in stack order when read module slot by module slot in slot
   order, beat by beat.

Partial units
   A stack that can use only part of a unit offers at most that part per beat. This applies in
   static mode and, in dynamic mode, to a stack whose partner receiver advertised a 50% limit,
   in both builds:

   ============================ ================== ==================
   Format                       ``MODULES`` = 1    ``MODULES`` = 2
   ============================ ================== ==================
   256B formats                 one flit (1111)    one flit
                                                   (00001111)
   68B                          two flits (0011)   four flits
                                                   (00001111)
   ============================ ================== ==================

   Extra flits could leave only in the next unit, one cycle past the transmit latency limit,
   and the stack could not use the bandwidth anyway. A beat that breaks the rule is still
   carried in order, but the latency limit does not apply to it. In both builds the latency
   limit applies to a flit that meets no contention from the other stack.

Numbers, acks and headers
   A unit with at least one payload slot takes the next sequence number and one replay entry of
   512 bytes. A unit of NOP slots takes none. At most 64 units are unacknowledged, so the
   window holds up to 128 flits in the 256B formats and 512 in 68B format.

   In the 256B formats module 0's flit of a numbered unit carries numkind 0 and the unit's
   number, and module 1's flit carries numkind 1 and the ack or NAK, whatever the types of the
   two flits. A NOP on module 0 of a numbered unit therefore carries the explicit number. Both
   flits of a unit of NOPs carry the ack or NAK. The alternation of explicit and implicit numbers
   of the one-module build does not apply. In 68B format each group of a unit carries the unit's
   number in flits 0 and 2 and the ack or NAK in flits 1 and 3, as in the one-module build, and
   both groups carry the same number.

   Every numbered unit carries its number explicitly, so there are no implicit numbers at
   ``MODULES`` = 2, and the rules for the first unit after ACTIVE entry, after a replay start and
   after a skip hold by themselves. The rule that a NOP always carries the ack or NAK applies
   only to a unit of NOPs.

   Every ack-carrying header of a unit carries the same ack or NAK, sampled once for the unit.
   The ack of a unit is read from the first of these headers that passes its CRC (its first-half
   CRC in the latency-optimized formats) and has numkind 1: in the 256B formats module 1's flit,
   then module 0's; in 68B format flit 3 of module 1, flit 3 of module 0, flit 1 of module 1,
   flit 1 of module 0. The CRCs of the other slots do not matter for the ack. A header counts as
   sent once the last byte of its unit has entered the raw transmit buffer.

Receiving units
   A received unit is accepted only when every CRC of both slots passes and no flit has a
   reserved type. Any failure, on either module and in either half, fails the whole unit, a unit
   of NOPs and a duplicate included: its number is not used, it starts an error episode and it is
   logged, as a CRC failure is in the one-module build. A repeated NAK is ignored while a replay
   has yet to send the unit after the NAKed point. The unit's number is module 0's number (flit 0 of module 0's
   group in 68B format), and d is computed from it as under `Retry`_. A unit whose slots are
   both NOPs is dropped after its ack is read. In the 256B formats a numbered unit whose module
   0 header has numkind 1 is treated as a CRC failure.

   A unit that holds a payload flit for a closed stack receiver is refused as a whole: the
   expected number does not advance, no ack covers it and UE bit 5 is logged. The payload flits
   of a stack in LINKRESET or DISABLED are consumed without delivery, and the rest of the unit
   is delivered.

Latency-optimized halves
   The two first halves of a unit are released together, when both first-half CRCs pass and the
   unit carries the expected number. A pair of first halves ends an episode, or is dropped
   because the marker holds its number, only when both first-half CRCs pass. A pair with either
   first half failing starts an episode and is dropped, even when the marker holds its number.
   One first-half marker covers the unit, and it suppresses both first halves when the unit is
   replayed. The two second halves are delivered together when both second-half CRCs pass. If
   either second half fails, neither is delivered, an error episode starts if none is open, and
   the marker stays, so the replayed unit delivers both second halves only. The tables of
   latency-optimized halves under `Retry`_ apply with "first half" read as both first halves of
   the unit and "CRC failure" as a failure of either.

Replay
   A replay resends whole units. The NOP slots that a replay sends before the first replayed
   unit, before each flagged unit and after the last one are NOP units, two NOP slots each, and
   carry the ack or NAK in both headers.

Retimer credits
   A retimer partner keeps one credit pool for the link. Every 256 bytes on either module cost
   one credit, so a unit costs two credits in the 256B formats and 34/16 in 68B format, and
   parity bytes cost nothing. Each module's headers and NOP bodies return credits as in the
   one-module build, each module's count being the running count of the credits returned on
   that module. The transmitter adds the two counts. A retimer partner must send a NOP with its
   full count on a module at least once for every four credits that it returns on that module.
   Both counts restart at zero when the raw interface enters ACTIVE. The reserve is one NOP unit,
   and the partner frees a credit for every 256 data bytes taken from the two modules together.
   Both modules' fill NOP tails can wait, so a retimer partner must advertise at least the
   counts below, for the same reason as in the one-module build.

   ============== ========================= ========= =========
   Format         Without parity, or N = 4  N = 2     N = 1
   ============== ========================= ========= =========
   256B formats   2                         5         6
   68B            6                         7         7
   ============== ========================= ========= =========

   A unit and the reserve cost 4 credits in the 256B formats and 68/16 in 68B format. In the
   256B formats the waiting tails hold 1 credit at N = 2, and 2 credits at N = 1 once three
   blocks have moved the flits 192 bytes off the boundary. In 68B format without parity or at
   N = 4 the two tails hold up to 28/16 before a unit that needs the reserve. At N = 2 a pair
   of 15/16 tails can be followed by a NOP unit that carries a block and so ends off the
   boundary, and at N = 1 the blocks leave up to 8/16 more of the data bytes sent short of a
   whole credit.

Parity
   Each module's stream gets its own parity blocks, at the same positions on both modules. The
   bytes of module m's block cover module m's data bytes only, so a block tests exactly that
   module's lanes. The receiver checks each module on its own. A mismatch on module m logs CE bit
   4 and bit 4+m of MOD_LOG. One negotiation covers the link.

Capability word
   Bit 24 of the capability word, ``modules``, is the sender's module count minus one, so a
   one-module adapter advertises 0 there as release 1.0 did, where the bit was unused. ADV_CAP
   and FIN_CAP carry bits 24:0. Two words that differ in bit 24 fail the resolution (UE bit 3,
   LINKERROR), in both builds and in every mode. FIN_CAP carries the common value in bit 24, and
   the upstream port compares all 25 bits.

Registers
   Two offsets that are reserved in the one-module build are mapped at ``MODULES`` = 2. On the
   one-module build they stay reserved: they read zero and complete with ``s_apb_pslverr`` high,
   as in release 1.0, so software that reads MODULES gets the module count minus one on either
   build.

   =========== ============ ======= ===========================================================
   Offset      Name         Access  Fields (reset value), ``MODULES`` = 2 only
   =========== ============ ======= ===========================================================
   0x048       MODULES      RO      bit 0 module count minus one (1), bits 31:1 read zero
   0x04C       MOD_LOG      RW1C    bit 0 CRC failure on module 0, bit 1 CRC failure on module
                                    1, bit 4 parity mismatch on module 0, bit 5 parity
                                    mismatch on module 1 (0), other bits read zero
   =========== ============ ======= ===========================================================

   A CRC failure on module m sets CE bit 0 and MOD_LOG bit m. A flit with a reserved type sets
   the same bits as a CRC failure of its own slot. MOD_LOG does not drive ``irq``. REPLAY_CNT and
   NAK_CNT count per link.

Targets of the two-module build
   The pipeline and the latency limits are those of the one-module build, measured per flit as
   `Latency and throughput`_ defines them. The payload-slot fraction counts two slots per
   accepted beat.

   ================================================================ ==========================
   Item                                                             ``MODULES`` = 2
   ================================================================ ==========================
   Payload slots, both stacks loaded, standard 256B, PHY ready 15   at least 98% of accepted
   cycles in 16, 48-cycle round trip, no errors                     slots
   Goodput, same load, one flit in 2,000 corrupted at random        at least 90%
   Goodput, same load, one flit in 1,000 corrupted at random        at least 85%
   68B payload flits per accepted beat, same load                   at least 7.40
   Transmit latency, flit port to raw                               5 cycles
   Receive latency, raw to flit port                                7 cycles, 5 for a
                                                                    latency-optimized first half
   ================================================================ ==========================
