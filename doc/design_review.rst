Design review
=============

The plan was reviewed before design work by readers who had only the requirements and the plan.
Each row below is a fault they showed with a failing case, the change made to the plan, and the
test or run that would have failed on the old plan. A second reading of the plan added the rows
marked R2. Where a test does not exist yet, the row says so.

===== ============================================ ========== ============================================ ==============================
Id    Failing case                                 Severity   Fix                                          Test or run
===== ============================================ ========== ============================================ ==============================
DR-1  One-way traffic. The receiving side has no   hang       The arbiter sends a NOP carrying the ack      no test yet
      payload, so no header carries its ack. The              or NAK whenever no payload is ready and
      sender fills its window, replays on                     an ack is owed, at any phase
      timeout and retrains forever
DR-2  The arbiter takes a word in the cycle the    data       A payload word is issued only when the        no test yet
      64th unacknowledged unit is written. The     corruption unacknowledged count plus the words in
      registered hold cannot stop it, so it                   T1 and T2 stays below 64
      overwrites a live replay entry or is lost
DR-3  After a retrain the stack handshakes take    data loss, The replay timer and count advance only      no test yet
      longer than the replay threshold. Timer      hang       while the transmitter may send and restart
      replays go to closed receivers, or the                  at the post-retrain replay. A unit for a
      count rolls over and retrains again                     closed receiver is refused without an ack
DR-4  A replay ends with a stack-0 unit and new    rule       One NOP slot follows the last replayed        no test yet
      stack-0 traffic follows directly in static   violation  unit before new traffic
      mode
DR-5  The replay's leading NOP takes the explicit  hang       A NOP always carries the ack or NAK. The     no test yet
      number, the NAKed unit carries an ack and               first payload flit after a replay start or
      the receiver never leaves its episode                   ACTIVE entry carries the explicit number
DR-6  A first half is released, then a retrain     data       The marker is set when a first half is       no test yet
      comes before the second half. The replay     corruption released and cleared when its second half
      delivers the first half twice or loses the              is delivered
      second half
DR-7  Replays and fill NOPs are not charged        data loss  One credit counter charged at the T2         no test yet
      against retimer credits, and beats flushed              select for every slot, with refunds for
      at a retrain are never refunded                         flushed beats
DR-8  Idle only at phase 0 forces hundreds of      data loss  Empty raw cycles are allowed at any phase,   no test yet
      NOPs with parity on, past any credit count              and one unit's cost is kept in reserve
DR-9  A retrain, then one stack goes to            hang       The transmitter resumes when every stack     no test yet
      LINKRESET. The replay waited for every                  that went to RETRAIN has left it. Units of
      stack to be ACTIVE again and never starts               a stack in LINKRESET or DISABLED are sent
                                                              and consumed without delivery
DR-10 Five stages before the raw port plus a       target     T1 takes a beat straight from the flit       no test yet
      straddling tail give 6 or 7 cycles of                   port when the queue is empty. Parity
      transmit latency                                        insertion adds no stage
DR-11 68B receive with parity N=4: a group waits   target     Unpacking is wiring after the gearbox, so    no test yet
      two beats for its tail, and a separate                  68B uses the same five receive stages
      unpacking stage gives 8 cycles
R2-1  Parity N=1 at phase 64: the last ack rides   hang       An ack-carrying NOP must be completed like   no test yet
      in a NOP whose tail waits in the gearbox,               payload. An ack counts as sent only when
      the partner never checks it and retrains                the whole slot that carried it has left
R2-2  One-way traffic: the last ack NOP is         hang       A received duplicate makes the receiver      no test yet
      flushed at a retrain. The replayed unit is              owe an ack, so it sends the current ack
      a duplicate, so the ack never repeats                   again
R2-3  The 3-bit credit return wraps when 8 or      data loss  NOPs from a retimer carry the full 16-bit    not built yet
      more credits are freed between headers                  count, and a retimer sends one at least
                                                              every four credits and after a retrain
R2-4  Latency-optimized halves of two flits        data       Lanes 2 and 3 always finish an open first    no test yet
      share a beat and look like one flit to the   corruption half, and lanes 0 and 1 of that beat begin
      protocol layer                                          the next flit
R2-5  A stack goes through LINKRESET during a      data       The stack's queued flits are discarded, and  no test yet
      retrain and becomes ACTIVE before the        corruption it neither requests nor answers ACTIVE
      replay, which then delivers its old flits               while any of its old units is
      to a reset protocol layer                               unacknowledged
===== ============================================ ========== ============================================ ==============================
