Larkspur-D2D user guide
=======================

Larkspur-D2D sits between two protocol stacks and the raw PHY port of an x64 die-to-die module.
Each clock it moves one 256-byte flit in each direction at 533 MHz, or 512 bytes over two bonded
modules when you build it with ``MODULES`` = 2. The ports, formats, protocols and registers are
specified in ``doc/interface.rst``, and that document decides wherever this guide or a test seems
to disagree with it. The README gives the block diagram, the features, the commands and the
results, and this guide gives what lies behind them: how you run each check, how a run is
judged, how the figures were measured and the full text of each known issue. The design review
table is ``doc/design_review.rst``.

The adapter
-----------

The adapter has one clock (``clk``, 533 MHz), one synchronous reset (``rst``) and a
one-microsecond ``tick_toggle``. Its ports fall into four groups:

================================= =============================================================
Port group                        Ports
================================= =============================================================
Flit ports, one per stack         ``s_flitN_*`` (transmit), ``m_flitN_*`` (receive), the stack
                                  state request and status, ``flitN_fmt`` and ``flitN_mux``
Raw PHY interface                 ``m_raw_*``, ``s_raw_*``, ``raw_state_req``,
                                  ``raw_state_sts``, ``raw_linkerror_req`` and the PHY's
                                  retrain, error and training inputs
Sideband                          ``m_sb_*`` and ``s_sb_*``, one 64-bit message per transfer
Registers                         an APB4 slave with a 4 KB window (``s_apb_*``) and ``irq``
================================= =============================================================

The configuration is negotiated with the partner over the sideband, from the registers and the
straps that your software sets:

================================= =============================================================
Setting                           Values
================================= =============================================================
Flit format                       raw, standard 256B, latency-optimized with or without spare
                                  bytes, 68B
Stack multiplexing                single stack, static two-stack, dynamic two-stack, with an
                                  optional 50% receiver limit per stack
Retry                             on or off (on needs the PHY's training result)
Port role                         downstream or upstream port (CTRL.dp), or streaming
Parity                            off, or blocks of 64 x N bytes with N of 1, 2 or 4, negotiated
                                  in every retrain
Partner                           an adapter, or a retimer that paces the stream by credits
================================= =============================================================

The software register header is ``sw/lk_regs.h``. The ID register reads 0x4C4B0100.

Two-module build
~~~~~~~~~~~~~~~~

``lk_adapter`` takes a parameter, ``MODULES``, of 1 (the default, the release 1.0 adapter) or 2.
With 2 the adapter drives two bonded x64 modules that the PHY trains and deskews as one raw
interface, and moves 512 bytes per clock in each direction. Each module carries its own stream of
headers, CRCs, 68B groups and parity blocks, in lockstep with the other. A retry unit is one slot
on each module, so the window, the sequence numbers and the ack loop are those of one module.
Only the data and lane valid ports change width, and two registers (MODULES and MOD_LOG) are
mapped. The specification is the section "Two-module build" of ``doc/interface.rst``.

================================= =============================================================
Port or setting                   ``MODULES`` = 2
================================= =============================================================
``s_flitN_data``,                 4096 bits, module slot m on bytes 256m to 256m+255
``m_flitN_data``
``s_flitN_lane_valid``,           8 bits, module slot m on lanes 4m to 4m+3
``m_flitN_lane_valid``
``m_raw_data``, ``s_raw_data``    4096 bits, module m on bits 2048m to 2048m+2047
Capability word                   bit 24 is the module count minus one, and a partner with
                                  the other count fails the exchange
Registers                         MODULES (0x048) reads 1, MOD_LOG (0x04C) logs CRC and
                                  parity errors per module
Replay buffer                     64 entries of 512 bytes, 16 RAM macros
================================= =============================================================

Setting up
----------

You need the tools listed in ``tools/README.rst``, which also gives their versions and says which
tool runs each step. Synthesis, layout and the gate-level test read the asap7 platform of
OpenROAD-flow-scripts, so you set ``FLOW_HOME`` to its ``flow`` folder before you run them. The
testbench needs zlib (Debian package zlib1g-dev) for its CRC-32 reference, Verilator needs the z3
solver for ``randomize()``, and ``make model`` needs the Debian package rumur. The CI script
``.ci/run`` installs zlib1g-dev and z3 itself.

Every build goes under ``build/`` (``BUILD``), and ``make clean`` removes it.

Running the tests
-----------------

``make test`` runs every top-level test of ``dv/tests/list.txt`` at one module, every test of
``dv/tests/list_m2.txt`` at two modules, and every unit testbench of ``dv/unit/list.txt``. The
top-level tests run in the default simulator (``SIM=sim``) or in Verilator (``SIM=verilator``),
``TEST_JOBS`` at a time (every core by default), and the unit testbenches always run in Verilator.
Each top-level run starts the adapters from a random state drawn from the test seed. With
``SIM_START=x`` the default simulator starts them unknown instead.

You choose what runs with these variables:

======================= ===================================================================
Variable                Effect
======================= ===================================================================
``MODULES=1`` or ``2``  Only the top-level tests of that size (the unit testbenches still
                        run unless ``TESTS`` is set)
``TESTS="a b"``         Only the named top-level tests. A name that is in no list of the
                        sizes that run fails the run
``UNITS="rx txfmt"``    Only the named unit testbenches. A unit testbench that depends on the
                        size has a second row whose name ends in 2 (``txfmt2``)
``SEED=n``              Seed n in place of the listed seeds, for both kinds of test
``TEST_TIMEOUT``        Wall-clock limit of one run, 600 s by default
======================= ===================================================================

``TESTS`` and ``UNITS`` can be combined. When neither is set, ``make test`` runs everything. For
example, ``make test MODULES=2 TESTS=std_random`` builds the two-module testbench and runs
``std_random`` with its listed seed.

A run passes only when it exits with code 0, prints TEST PASSED and never prints TEST FAILED, so a
run that does not build, crashes, prints no verdict or runs past ``TEST_TIMEOUT`` fails. Each size
prints its own counts, the unit testbenches print theirs, and the last line gives the sum
(``N passed, M failed``). A missing result counts as a failure. A test listed in
``dv/tests/known_failures.txt`` (one module and the unit testbenches) or
``dv/tests/known_failures_m2.txt`` (two modules) still runs, and its failure is printed as a known
failure but does not fail the run.

The log of each top-level run is ``build/test/NAME.SEED.log`` at one module and
``build/test-m2/NAME.SEED.log`` at two modules, and the testbench build log is ``build.log`` in
the same folder. A unit testbench logs to ``build/test/unit-NAME/run.SEED.log``. Every ``make
test`` removes both folders before it starts, so copy a log that you want to keep before the next
run.

``make unit-sim`` runs the unit testbenches (``UNITS`` and ``SEED`` as above) in the simulator of
the top-level tests instead of Verilator, so that you can compare the two simulators. It is not
part of CI. ``make unit-ram`` runs the RAM wrapper unit test alone, with seed ``RAM_UNIT_SEED``
(1 by default).

Verilator compiles the C++ of every testbench file by file at ``-O1``, because its default ``-Os``
spent minutes on each of the large sequential functions of the gearbox slices. The ``rx`` unit
testbench is compiled at ``-O0``, because its initial block becomes one function of about 92,000
lines. Its build then takes about a third of the processor time, and each of its seeds runs for
about 30 s instead of 3 s. The first build of each testbench therefore takes minutes.

Other checks
------------

``make lint`` runs Verilator ``-Wall`` and slang on ``rtl/lk_adapter.f`` at both sizes, with the
waivers of ``rtl/lint.vlt``, and then checks the format of every RTL file. ``make elab`` has
synthesis read the whole design at both sizes and fail on a latch, a combinational loop, an
undriven or multiply driven net and the other rules that ``tools/README.rst`` lists.

``make model`` checks the Murphi models of ``model/`` (the retry protocol at one and two modules,
the transmit retry pipeline, the capability exchange and the parity negotiation). Each model must
end within ``MODEL_TIMEOUT`` (300 s), and ``MODEL_THREADS`` sets the verifier's threads (0 for
every core). ``model/README.rst`` says what each model covers and leaves out.

``make formal`` runs every task of ``formal/*.sby``, ``FORMAL_JOBS`` at a time (2 by default),
each within ``FORMAL_TIMEOUT`` (450 s). The proofs cover the queue, credit, sideband, arbiter,
retry and link state units, and the parity negotiation, timeout and receive check. Tasks whose
names end in ``_m2`` check the transmit and receive retry rules, the latency-optimized halves and
the arbiter's slot rules at two modules. The two two-module arbiter tasks (``lk_txarb_bmc_m2``, a
bounded search of 12 steps, and ``lk_txarb_cover_m2``) are tagged ``long``: the target lists them
as skipped, counted neither as passed nor as failed, unless you set ``FORMAL_LONG=1``. Run by hand,
two at a time, they took 809 s and 788 s, each about 10 to 11 minutes of processor time, so you
must also raise the limit (``FORMAL_LONG=1 make formal FORMAL_TIMEOUT=3600``). ``formal/README.rst`` lists
the properties and their concurrent twins.

Coverage
~~~~~~~~

``make coverage`` measures each build size on its own: it builds the top-level testbench and the
unit testbenches of that size in Verilator with line, branch and cover point coverage, runs every
row of the size's test list (``dv/tests/list.txt`` or ``list_m2.txt``) and every seed of its unit
testbench rows (file lists ending in ``_m2.f`` are the two-module ones), ``COVERAGE_JOBS`` at a
time (every core by default), with the same verdicts and known failures as ``make test``, and
merges the data of the runs that pass. Both sizes run unless you give ``MODULES`` on the command
line, and the results go to ``build/coverage`` (one module) and ``build/coverage-m2`` (two
modules). A size fails on a test failure that is not a known one, below 90% of the lines or of
the branches of ``rtl/``, on a cover point of the test plan for that size that was never hit, on
an exclusion that matches nothing and on any size that cannot be measured. The uncovered lines
and branches of each file are written to ``gaps.txt`` in the size's folder. How lines and branches are counted, and the cover points, are given
in ``dv/testplan.rst``. The exclusions and their reasons are in ``dv/coverage/exclusions.txt``.

``make coverage-build`` runs only the top-level builds. ``make coverage COVERAGE_BUILT=yes`` then runs on
that build, and fails when the build failed or is older than a file of ``rtl/`` or ``dv/``.

Mutants
~~~~~~~

``make mutants`` applies each row of the mutation table (``dv/mutants/table.rst``) to its own
copy of the tree under ``build/mutants`` and runs the test that the row names there,
``MUTANT_JOBS`` rows at a time (every core by default). It fails on a fault that survives and is
not waived, or on a row that cannot be decided. A build error or a wall-clock time-out
(``MUTANT_TIMEOUT``, the test limit by default) is never a catch. ``MUTANT_UNITS=listed`` runs the
rows of the units in ``dv/mutants/units.txt``, as CI does, and ``MUTANT_IDS`` selects rows by id.
The table's ``modules`` column gives the size of each row's test: a top-level test of a size-2
row runs with ``MODULES=2`` from ``dv/tests/list_m2.txt``, and a unit testbench must be of the
row's size, or the row cannot be decided.
A unit's rows join CI when the unit is added to ``dv/mutants/units.txt`` with the tests that show
it passes. ``make mutants`` builds each unit testbench once on the clean tree, and a row that names
one of its listed seeds takes that seed's result from the run of all seeds.

The table is drawn once with ``dv/mutants/draw.sh`` and committed before any run. A row names its
statement by file, one line of context above it and its old text, and a row whose statement is not
found exactly once fails the run. When a statement moves to another file, its row gets a new place
in one line of the table, as the Places section of the mutation table describes.
``dv/mutants/prove.sh`` followed by row ids (``dv/mutants/prove.sh 18 28``) repeats the
equivalence proofs of the rows that the table marks equivalent.

Synthesis
~~~~~~~~~

``make synth`` synthesizes the whole design and times it at 533 MHz at the ASAP7 slow corner,
outside CI. ``UNIT=name`` synthesizes one module alone, ``MODULES=2`` the two-module adapter, and
``SYNTH_THREADS`` sets the threads (every core by default). With ``UNIT`` and ``MODULES=2``, a
module without the ``MODULES`` parameter (a per-module slice such as ``lk_txretry_slice``) is
read as it is, because its logic is the same at both sizes. The target prints the cells, the area,
the latches, the ten worst paths and two setup slacks, one on the netlist and one from the layout
estimate, and fails if either slack is negative. ``tools/README.rst`` lists the files that it
writes under ``build/synth``.

Continuous integration
----------------------

The CI script ``.ci/run`` installs what it needs and runs its steps in four chains side by side,
each with half of the cores as its job count:

#. ``make lint test elab``, with ``TESTS`` set to every top-level test of both lists, so that
   ``make test`` runs the top-level tests of both sizes in the default simulator and no unit
   testbench
#. ``make coverage-build MODULES=1``, then ``make coverage MODULES=1 COVERAGE_BUILT=yes``
#. the same two steps with ``MODULES=2``
#. ``make formal``, then ``make mutants MUTANT_UNITS=listed``

The unit testbenches run only in the two coverage chains, each row at its own size, with the same
verdicts and known failures as in ``make test``. Every testbench is so built once per simulator
and size. Each step writes its own log under ``build/ci``, and ``.ci/run`` prints a line as each
step starts and ends, with its exit code, wall time and processor time. Once every chain has
ended, the logs are printed in the order above, then a passed or failed line for each step, the
run counts of each size's coverage run, and last the count of passed and failed tests of ``make
test``. The run fails when any step fails or leaves no exit code, or when a count is missing.
Because ``make coverage COVERAGE_BUILT=yes`` fails on a failed or stale build, a failed build
fails that size's coverage step too.

Every step but ``make formal`` runs at ``nice -n 10``, which leaves the four proofs about three
quarters of the cores beside the twelve jobs of the other chains. Each proof has a wall-clock
limit of 450 s. The two parity receive tasks (``lk_parity_receive`` and
``lk_parity_receive_cover``) each need about 160 s on an idle machine, and ``lk_txretry_cover``
needed 287 s in two runs beside a trial of ``.ci/run``. On a machine that other jobs load, these
tasks can still run past the limit and fail ``make formal``, because the lower priority of the
other steps does not hold back processes outside the run. You must read such a failure as a
time-out and not as a counterexample.

The time of the four chains, from a trial, is given in the README and under the known issues. The
run of release 1.0, with three chains (coverage of one module only, and the
unit testbenches in ``make test``), took 27.6 minutes on 8 cores, while a layout run on four more
processes and the model checks ran beside it. A second run on the commit that changed only the
README, with nothing else on the machine, finished its chains in 898 s (15.0 minutes). The figures
below are those of release 1.0:

===================================== ===================== =====================
Step (``.ci/run``)                    Processor time        Wall time
===================================== ===================== =====================
``make lint test elab``               3,057 s               1,129 s
``make coverage-build``               741 s                 747 s
``make coverage COVERAGE_BUILT=yes``  2,222 s               905 s
``make formal``                       451 s                 274 s
``make mutants MUTANT_UNITS=listed``  2,836 s               1,310 s
===================================== ===================== =====================

Results
-------

The README holds the results of both builds, one row per figure. This section gives how they were
measured and the detail behind them.

The release pass ran every target once on the release commit's design and testbench, at one
module. The tests ran with a 48-cycle channel round trip and the PHY ready 15 cycles in 16 where a
load is named. Transmit latency is measured on an idle link as the specification defines it. The
payload-slot fraction counts the 256B slots of accepted raw beats that carry payload flits, and
the goodput counts each payload flit once, in the slot of its first transmission (section
"Latency and throughput" of the specification). At two modules the targets are those of the
architecture's budget for the aggregated build.

The figures of the current design come from these runs. One trial of ``.ci/run`` in a
clean clone of commit 38baa3f, with an empty HOME, ran lint, the tests of both lists, elab, the
coverage of both sizes, the proofs and the listed mutants, and passed in 2,509 s on 8 cores. In
that commit the same statement reports the unit that takes a NAK from ``lk_txfmt`` instead of
``lk_txgb_ctl``, and the NAK tests and the formatter unit testbenches passed on this commit's
RTL. ``make synth`` of both sizes ran on commit cd94e19, and ``make pnr`` at one module on commit
c927add, both with this commit's RTL. The throughput, goodput and latency values in the README
were printed by runs of those tests on commit c0b7de0. Each of those tests checks its target,
and the trial passed them.

Coverage
~~~~~~~~

In the trial, ``make coverage`` counted 99.42% of the lines and 99.43% of the branches of
``rtl/`` at one module, and 99.30% and 99.24% at two modules, after the exclusions of
``dv/coverage/exclusions.txt``. Each exclusion gives its reason: eleven constant functions run
only during elaboration (``place_word`` of ``lk_txarb_place`` among them), and two arms of the
raw request decode of ``lk_lsm`` cannot be taken. Every cover point that the test plan gives for
the size was hit, 93 at one module and 106 at two. Only passing runs are merged, so the data of
the known failure ``retrain_slow_stack`` is left out.

Synthesis
~~~~~~~~~

``make synth`` of the whole one-module design gives 308,004 cells (42,270 registers,
56,408.7 um2) and meets 533 MHz at the ASAP7 slow corner, with a worst setup slack of +60.2 ps on
the netlist and +28 ps in the layout estimate, and no latch. Every path under +100 ps ends in the
state machine of stack 0 in ``lk_lsm``, which is listed under the known issues. At two modules it
gives 639,854 cells (81,924 registers, 115,694.5 um2) and misses 533 MHz by 119.1 ps, a known
issue of the two-module build. Small RTL changes far from the worst path have moved the worst
netlist slack by more than 100 ps, so every change needs a new run.

``make synth UNIT=name`` passed for each of the 31 modules other than ``lk_ram_1p`` on the
release 1.0 commit (see the known issues). It has not been run for every module of this RTL, and
the tables under `Layout`_ give the figures of the modules that it was run for after release 1.0.

``make model MODEL_THREADS=4`` on commit cd94e19 found no error in its six models, in 288 s:
capability exchange 5,958,128 states, parity 4,099,122, power entry 67,908, retry 3,550,079,
two-module retry 2,587,761 and transmit pipeline 1,872,752.

Layout
------

``make pnr`` takes the design through OpenROAD-flow-scripts on the asap7 platform, from
``syn/config.mk`` and ``syn/constraints.sdc``, at the WC and BC corners, outside CI. A block is
laid out whole only up to 40,000 cells, so the adapter is laid out unit by unit. Every unit that
``lk_adapter`` instantiates is synthesized, placed and routed alone, ``PNR_JOBS`` units at a time
(3 by default) on ``PNR_CORES`` cores each (3 by default). The largest layouts wait until their
planned memory fits in ``PNR_MEMORY`` GB (20 by default), and ``PNR_TIMEOUT`` (10,800 s) holds for
each unit from its synthesis to its proof. ``make pnr-units PNR_UNITS="lk_sb"`` lays out only the
named units, and ``make pnr-gate`` runs only the gate-level test. Every unit is synthesized, checked
and proved at the module count of the build: with ``MODULES=2`` each unit that takes the
parameter is laid out at two modules, a unit without it as it is, and the results go to
``build/pnr-m2`` instead of ``build/pnr``. ``make pnr`` has not yet run at two modules.

The units use the same SDC as the whole design, at 533 MHz. Its unit defaults give every port a
maximum delay of 30% of the period and a minimum output delay of -20 ps, and a port that carries
an adapter port name takes the budget of its group instead. The minimum input delay of a unit is
40 ps, the clock-to-output of the launching flop. Once the clock tree is built,
``syn/hold_repair.tcl`` counts it from the clock pin of the unit's earliest flop instead of the
ideal edge, because every input of a unit comes from an adapter flop on the same clock tree. This
assumes that the adapter's top-level clock tree balances insertion delay across units, so the
layout table gives each unit's smallest and largest clock latency at both corners, and the flow
prints the spread across units after it.

A unit passes when every net is routed, the router reports no violation, neither corner shows
negative setup or hold slack, and the routed netlist is proven equivalent to the unit's RTL. A
unit of over 40,000 cells is replaced by the units that it instantiates, and it fails unless it
holds only instances and wiring, which the flow checks by synthesizing it with its units as black
boxes. The top level is checked the same way. The target then runs ``std_random`` seed 1
(``GATE_TEST``, ``GATE_SEED``) on the netlist of ``make synth`` from unknown register values, and
a bound checker fails the run if any control output is unknown in a cycle after reset.
``tools/README.rst`` lists the steps and the report that each figure comes from.

Modules over the limit hold only their units. At one module these four are over it:

============== ================================================================================
Module         Laid out as
============== ================================================================================
lk_txarb       two lk_txqueue, lk_txcredit, lk_txarb_ctl and eight lk_txarb_slice
lk_txfmt       lk_txasm and lk_txgearbox
lk_txgearbox   lk_txgb_ctl and four lk_txgb_slice (byte columns 4k to 4k+3 of every chunk)
lk_rxdefmt     lk_rxalign, lk_rxgearbox and lk_rxcheck
============== ================================================================================

``make synth UNIT=name`` puts lk_txarb at 67,161 cells, lk_txgearbox at 85,054 and lk_rxdefmt at
76,761, and each of their units under 40,000 (lk_txgb_slice 22,116, lk_rxcheck 34,667,
lk_rxgearbox 30,153, lk_txasm 11,859). lk_txqueue was at 27,361 when the arbiter was re-cut.
These counts are those of release 1.0.

lk_txretry now holds only instances and wiring: ``lk_txretry_ctl`` (the numbers, window, acks and
NAKs, the timer, the tags and the T2 control) and one ``lk_txretry_slice`` per module (that
module's 2048 bits of replay RAM in four wrappers, its CRC and its T2 data). At one module it is
under the limit and is laid out whole. At two modules it is over it and is laid out as its control
and two slices. Each RAM wrapper has its own kept copy of the address state, so the replay pointer
no longer drives the 16 macro addresses from one register. The cell counts and
netlist slacks of ``make synth UNIT=name``:

================== ====================== ======================
Module             ``MODULES=1``          ``MODULES=2``
================== ====================== ======================
lk_txretry         35,340 (+136.8 ps)     78,805 (+164.1 ps)
lk_txretry_ctl     3,991 (+64.8 ps)       6,663 (+78.4 ps)
lk_txretry_slice   31,232 (+46.6 ps)      the same logic, not run
================== ====================== ======================

lk_txqueue likewise holds only instances and wiring: ``lk_txqueue_ctl`` (pointers, count, ready
and the head count) and eight ``lk_txqueue_slice``, each a 64-bit column of every slot with its
write and read selection. ``make synth UNIT=name`` gives:

================== ====================== ======================
Module             ``MODULES=1``          ``MODULES=2``
================== ====================== ======================
lk_txqueue_ctl     195 (+564.1 ps)        475 (+393.0 ps)
lk_txqueue_slice   3,631 (+287.5 ps)      8,605 (+141.0 ps)
================== ====================== ======================

lk_txqueue itself has not been synthesized alone since the split. At two modules, ``make synth
UNIT=lk_txarb_ctl MODULES=2`` fails by 289.9 ps (a known issue), and
the other units of the two-module build have not been synthesized alone on this commit.

Layout results
~~~~~~~~~~~~~~

The rows below were printed by one call of ``make pnr PNR_JOBS=2 PNR_CORES=2 PNR_MEMORY=12`` on
commit c927add, whose RTL this commit keeps, with the committed settings. It took 30 minutes on an
8-core machine while a trial of ``.ci/run`` ran beside it. Every unit passed, and lk_adapter,
lk_txarb, lk_txfmt, lk_txgearbox and lk_rxdefmt were found to hold only instances and wiring.
Slack and latency are in ps. Its gate-level test, ``std_random`` seed 1 on the netlist of ``make
synth`` from unknown register values, passed, and every control output of both adapters was known
1,882 cycles out of reset. The synthesis that it ran gave 308,004 cells and +60.2 ps on the
netlist (+28 ps in the layout estimate). Every unit was laid out at one module, and none at two.

============== ===== ======== ======== ======= ======= ============== ============= === ====== ==========
Unit           Cells Setup WC Setup BC Hold WC Hold BC Latency WC     Latency BC    DRC Routed Equivalent
============== ===== ======== ======== ======= ======= ============== ============= === ====== ==========
lk_sync        6     1181.3   1250.5   56.1    33.7    16.1 to 19.2   8.6 to 9.9    0   yes    yes
lk_linkin      19    436.7    504.1    72.4    43.1    24.5 to 26.9   12.9 to 13.9  0   yes    yes
lk_parity      7504  586.5    868.5    57.0    35.0    81.7 to 101.9  49.8 to 63.8  0   yes    yes
lk_txqueue     28162 515.7    634.4    52.3    38.1    129.2 to 155.0 79.6 to 99.0  0   yes    yes
lk_txarb_ctl   1216  312.2    540.2    46.3    40.0    31.0 to 40.6   19.4 to 26.3  0   yes    yes
lk_txarb_slice 1497  548.8    949.1    65.8    44.1    65.4 to 74.8   35.1 to 41.3  0   yes    yes
lk_txcredit    294   618.4    1009.2   35.5    36.1    59.7 to 68.1   30.8 to 34.9  0   yes    yes
lk_txretry     35340 412.4    828.5    16.1    21.6    141.7 to 414.6 86.8 to 244.0 0   yes    yes
lk_txasm       11786 236.4    502.4    48.8    38.3    104.6 to 130.3 65.2 to 83.8  0   yes    yes
lk_txgb_ctl    572   363.5    467.3    57.7    34.1    26.8 to 38.8   15.6 to 23.7  0   yes    yes
lk_txgb_slice  22116 543.0    953.7    41.6    33.9    126.6 to 152.2 78.5 to 95.5  0   yes    yes
lk_rxalign     8329  472.5    612.1    54.4    39.2    89.1 to 113.0  54.7 to 71.8  0   yes    yes
lk_rxgearbox   30153 367.9    565.4    84.6    51.2    130.6 to 154.2 80.8 to 98.5  0   yes    yes
lk_rxcheck     34667 576.4    976.4    52.3    27.7    138.1 to 168.1 85.0 to 108.2 0   yes    yes
lk_rxretry     6851  519.0    948.7    49.1    37.4    93.6 to 117.5  55.2 to 72.9  0   yes    yes
lk_rxdemux     8303  493.4    528.8    45.7    34.6    93.3 to 119.6  59.1 to 78.3  0   yes    yes
lk_sb          796   683.5    717.8    58.8    42.3    58.8 to 67.9   31.6 to 36.6  0   yes    yes
lk_capx        667   871.2    1072.7   56.3    34.8    62.2 to 72.3   33.1 to 38.5  0   yes    yes
lk_lsm         959   310.2    694.2    59.5    40.4    33.7 to 45.9   19.8 to 27.9  0   yes    yes
lk_regs        818   144.8    263.5    61.8    38.3    65.8 to 74.3   35.0 to 40.0  0   yes    yes
============== ===== ======== ======== ======= ======= ============== ============= === ====== ==========

The clock latency of lk_txretry includes the clock pins of its replay RAM macros, which its clock
tree reaches about 230 ps (WC) before its flops. The minimum input delays of a unit are counted
from its earliest flop, never from a macro. The spread of clock latency across units is 398.5 ps
at WC and 235.3 ps at BC, from lk_sync to lk_txretry.

Known issues
------------

Each entry below has one row in the known-issues table of the README, in the same order. None of
them is a data corruption, a loss, a duplication, a reorder or a hang in a test of either build,
but the two-module build does not yet meet 533 MHz in synthesis and has not been laid out.

Failing tests
~~~~~~~~~~~~~

* ``retrain_slow_stack`` fails because it never sees a stack slow to reach RETRAIN. It holds stack
  1's link management messages in the sideband across two retrains (once with an L1 answer
  outstanding, once during the repeated ACTIVE handshake), and stack 1 still reaches RETRAIN in
  the same cycle as stack 0 on both sides. The specification moves every ACTIVE stack to RETRAIN
  on the same registered raw status, so it gives no stimulus that makes one stack slow, and the
  requirement that the exit waits for a slow stack cannot be shown at the ports. The exit check
  itself is shown to fire by ``selftest_retrain_exit``, and the link state machine proof of
  ``make formal`` shows that the exit is requested only after every stack that was ACTIVE has
  left ACTIVE.

Two-module build
~~~~~~~~~~~~~~~~

* ``make synth MODULES=2`` misses 533 MHz. On commit cd94e19, whose RTL this commit keeps, it
  gives -119.1 ps of worst setup slack on the netlist (0 ps in the layout estimate, total -11,571
  ps) with 639,854 cells. Every one of the 481 failing endpoints is in ``lk_txarb``, and all but
  one are reached from the lane valids of a flit port. The worst end in ``lk_txarb_ctl``: the
  first-slot decisions made ahead for each kind of head counts (-119.1 ps and -76.1 ps), the end
  room (-115.3 ps), the T1 unit stack, kind and stack (-112.9 ps, -69.9 ps and -56.6 ps) and the
  end phase (-63.9 ps). The T1 data registers of the arbiter slices fail at 430 endpoints (down to
  -88.4 ps), and the credit unit's ``credit_ok`` (-50.7 ps) and the lane queues' read pointers and
  counts (down to -43.6 ps) fail too. The longest path runs through the head-count one-hot of
  ``lk_txarb_place`` and its pair pick. Possible cuts, none built, are arbiter slices of 32 bits
  or a 68B lane decode that relies on packed lanes. ``make synth`` of the one-module build on the
  same commit passes with +60.2 ps (+28 ps in the layout estimate, 308,004 cells).
* ``make pnr`` has not been run at two modules. At that size ``lk_txfmt`` also keeps two OR
  gates of its own (the unit's ack and completion flags across modules), so its check that it
  holds only instances and wiring would fail. At two modules ``lk_txretry`` (78,805 cells)
  is over the 40,000-cell limit and is laid out as its units, and so is ``lk_txqueue``, laid out as its
  control and eight slices.
* The two-module arbiter proof is a bounded search of 12 steps (``lk_txarb_bmc_m2``), not an
  unbounded proof. Its placement table elaborates to about a million bits, building the model
  took 365 s of processor time, and a PDR run did not finish within 25 minutes. The search and
  its cover task each need about 13 minutes, so both are tagged ``long`` and run only with
  ``FORMAL_LONG=1``, outside CI. In CI the slot rules at two modules are left to the concurrent
  twins (``a_slot_rule``, ``a_stack_allowed``, ``a_whole_flit``) in the two-module tests. Not
  proved at two modules at all: ``lk_rxretry`` in 68B format, the numbering and episodes of the
  latency-optimized format, and closed stacks.
* The cover point ``lk_adapter_chk.c_trail_repeat_credit_replay_start`` is judged at one module
  only. Its test, ``retimer_parity_68b_trail_restart``, aims its replay ends by the chunk
  positions of one module and is not in the two-module list. Run at two modules, it found no
  replay end near a block and no credit hold. The point joins the two-module build once the test
  computes its aim from the module count.
* ``make synth UNIT=lk_txarb_ctl MODULES=2`` fails by -289.9 ps (total -65,202 ps, +88 ps in the
  layout estimate). The path runs from ``mode_onehot_reg`` to the pop one-hot through a NAND2x1
  that drives the shared mode one-hot table net, with 174 loads, and 1,159 table ports are at
  -257.1 ps. Copies made in ``lk_txarb_ctl`` alone cannot split the net, because
  ``lk_txarb_place`` takes one mode one-hot port. A fix that gives ``lk_txarb_place`` one copy of
  the one-hot per group of counts, with unmerged register copies in ``lk_txarb_ctl`` and the same
  cycles, is proposed but not built. At one module the unit passes (+251.2 ps). In the whole
  two-module netlist this net is not among the path groups under +100 ps.
* A replay does not clear the flag that owes a NOP slot behind a limited stack's slot (DR-17), so
  an idle link can send one NOP more than needed after a replay, and a lone flit that follows the
  NOP slots of a replay can still wait for a separator. This was found by reading the RTL and is
  not tested. Neither case breaks a slot rule or loses a flit.
* A trial of ``.ci/run`` took 2,509 s (42 minutes) on 8 cores, with ``make pnr`` beside it,
  past the half hour that CI aims at.

Limits of the design
~~~~~~~~~~~~~~~~~~~~

* Parity requests and answers carry an 8-bit number, and every retrain takes a new one, so a
  message that waits in the sideband through 256 retrains, or through the reset of either adapter,
  can be taken for a current one. So can a request held from before the partner's reset when both
  copies of its CAP_RESTART are lost and the raw interface does not pass through RESET before the
  next RETRAIN (found by the parity model with the loss of both copies allowed). The two sides then
  disagree on parity in one direction, the receiver's CRC checks fail, and the replays go on until
  the replay count rolls over and the retrain negotiates again. The testbench sideband drops every
  message when the raw interface enters RESET, so no test reaches these cases. An answer held in
  the sideband across one retrain is dropped (``parity_stale_ack``, ``parity_stale_nak``), and a
  request held across one is answered before the current one (``parity_stale_request``). The
  formal proof that the transmit state turns on only for a request that asked for parity leaves
  out a retrain in which a copy numbered 256 requests earlier leaves with the current number.
* A kept ADV_CAP is dropped by either of the partner's two CAP_RESTART messages
  (``cap_partner_lost_restart`` corrupts the first). When both are lost, only the 8192-tick rule
  drops the word, and a partner that is reset and comes back with other capabilities sooner still
  fails one exchange. The rule also needs a CAP_RESTART to arrive before the retrained link shows
  ACTIVE. In the partner reset tests the testbench sideband takes 16 cycles and training 60, so
  none of them delays a CAP_RESTART past training.
* Power entry relies on the PHY entering L1 or L2 only when both adapters request it, and on a
  sideband that loses no link management message. A lost request or answer is recovered only by
  the 8192-tick handshake timeout, which requests LINKERROR. The power entry model
  (``model/pm.m``) leaves out LINKRESET, DISABLED, LINKERROR, RESET, a retrain during an ACTIVE
  handshake, the other stack, the raw L1 and L2 states and sideband loss. The proof of the link
  state machine checks the drain before a request but not before a grant, because its free inputs
  can raise the unit count behind a closed port, so grants are checked by the bound checker in
  simulation only.
* While ``raw_linkerror_req`` waits for the raw interface to report LINKERROR, no stack sends a
  request and no new unit leaves, but a replay that a NAK started before the request can still
  send its units. A stack's own request that is set up in that time is never sent, so a PHY that
  took over 8192 ticks to report LINKERROR would see UE bit 2 set again.
* A NAK that is still pending when the raw interface leaves ACTIVE is sent after the retrain, and
  can restart the partner's post-retrain replay, so some units are replayed twice. This was found
  by reading the design and is not tested.
* The negotiation relies on three properties of the link that the specification states (the
  sideband keeps each direction in order, the PHY leaves RETRAIN only after both adapters request
  ACTIVE, and neither side enters RETRAIN again before both have left it). The testbench PHY and
  sideband check them in every test, but they are the PHY's and the sideband's to keep, and the
  adapter cannot check them at its ports.

Cases the tests reach only partly
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``nak_in_replay`` and the ``case_retry_nak_repeat`` tests do not reach a NAK during a replay. In
  runs of the whole test list in both simulators the checker counted none in them, because at the
  full rate the replay ends before the NAK for one of its units comes back over the 48-cycle round
  trip. The ``nak_mid_replay`` tests reach the case on purpose by holding A's PHY ready low. Other
  tests reach it by chance: the retimer tests, whose credit pacing stretches the replay, and some
  tests with random errors.
* The PHY model moves both sides into RETRAIN in the same cycle, so no top-level test has a
  PAR_REQ arrive from an adapter while the other side is still in a power state. The scripted
  partner of ``parity_held_partner_reset`` and ``parity_held_in_reset`` sends requests outside
  RETRAIN, and the unit testbench holds a request through L1 and checks its answer on RETRAIN
  entry.
* ``parity_68b_trail_restart`` starts a replay during a repeated trailing NOP group only by holding
  A's PHY ready low from a few groups before the replay end, so that the replay sequencer waits in
  the repeat. About one aimed replay end in four or five lands where the NOP group repeats, and in
  the runs of seeds 1 and 2 in both simulators the test took 10 to 49 replays to reach three
  starts. Without a hold, ``parity_68b_replay_end`` reached the cover point twice in its Verilator
  run and never in the default simulator, with no check that a NAK started those replays.
  ``retimer_parity_68b_trail_restart`` starts replays during a repeat that credit pacing holds
  against a retimer on purpose, but only in replays slowed by the credit feed described in the
  next item (about seven groups each). A start during such a repeat at the full credit rate is
  reached only by chance.
* ``retimer_parity_68b_replay_end`` holds a replay end for credit by stopping the retimer model's
  credit returns. The wire rests only at a beat boundary, so the stream stops behind a partly sent
  NOP group, and the test counts an empty raw cycle behind the last replayed unit, with the NOP
  group on the wire ending within two groups of a block, as the stream held for credit. An empty
  cycle at a group boundary, which the test required before, is reached only where a group
  boundary falls on a beat boundary (one in 16 groups), and is now only printed. Until a replay's
  end is known, the model returns credits only up to 2048 data bytes ahead of the wire, so the
  replays that the test holds are shorter than at the full credit rate.

Checks weaker than their rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* In 68B format with parity, the stream monitor holds every block to the window that the
  specification gives for the flit port readies: both are low in at least one cycle from
  ``A(G - 7) + 2`` to ``A(G)``. The exact cycles in which they must be low cannot be computed from
  the ports, so a ready that is low in that window for another reason (a full lane queue, a stack
  that is not Active) also satisfies the check. ``parity_68b_ready_light`` keeps the lane queue
  from filling and the PHY ready high, so that the rule alone holds the readies low there, and in
  its run of ``make test`` every cycle with stack 0's ready low while Active fell in a window. A
  block within the first eight groups after Active entry is not checked, because the window holds
  only when groups ``G - 7`` to ``G`` are sent in one Active period, and neither is the flit port
  of the scripted partner outside its self-test. The placement rule itself (no new payload group
  with fewer than 272 data bytes before a block, no empty cycle within 544) is checked on the
  wire.
* After ACTIVE entry in the 256B formats, the stream monitor knows that a unit it has never seen on
  the wire begins or continues the replay only when the unit's flit is known to have left the lane
  queue before the entry. It knows this when the stack's ready was low and then high again in the
  same Active stretch before the retrain, or when the flit's first bytes reached the wire. Units
  that follow such a unit with no NOP between them are taken as the replay too. The ports do not
  show when a flit leaves a queue that is not full, so after light traffic the monitor cannot tell
  a flit that was numbered before the retrain from one that waited in its queue, nor a replay's
  leading NOP from a NOP that carries an ack. When no seen unit is replayed and no flit of the
  first unit is known to have left its queue, it takes that unit for new traffic, leaves its
  separator unchecked and does not find a missing trailing NOP behind the replay. With the
  trailing NOP removed in a copy of the RTL, every test of the list whose name holds retrain,
  replay or retimer fails on a stream monitor check (``retimer_retrain_drain`` included), except
  the two ``retimer_credit_steps`` tests, which retrain and replay nothing, and three self-tests
  in which a scripted partner sends. Against a retimer with parity on, a unit never seen that
  follows a NOP begun at a nonzero phase can still belong to the replay, because that NOP can be
  a credit fill, so its separator and a trailing NOP behind it are left unchecked. In 68B format
  the first NOP group after the entry gives the boundary exactly.
* At the start of a stream, the gearbox checker checks only that no chunk has a block ahead, not
  the whole block-ahead mask, because the gearbox slices no longer keep that mask apart from their
  own flops.
* ``make test`` runs the unit testbenches in Verilator only, CI runs them only in its coverage
  chains (also Verilator), and ``make unit-sim``, which runs them in the simulator of the
  top-level tests, is not part of CI. Only the capability exchange,
  sideband and register checkers disable their properties by the sampled reset. The other checkers
  use the current value, so where a testbench releases the reset on a clock edge (as the state
  hierarchy and transmit arbiter unit testbenches do), a property whose condition holds in the last
  cycle of reset would fail in that simulator and pass in Verilator. A run of ``make unit-sim``
  over every listed seed showed no such failure.
* The data of failing runs, known failures included, is not merged into the coverage.

Formal proofs and models
~~~~~~~~~~~~~~~~~~~~~~~~

* ``make formal`` allows 450 s for each proof. The two parity receive tasks need about 160 s on
  an idle machine, and ``lk_txretry_cover`` took 287 s in two runs beside a trial of ``.ci/run``,
  so a loaded machine can push one past the limit (``lk_txretry_cover`` once took 1,154 s
  under heavy load). Such a failure is a time-out, not a counterexample.
* ``make formal`` was not timed with its default two jobs on this version. The last run, with one
  job and ``FORMAL_TIMEOUT=900`` on a machine at a load of 25 to 50, passed 29 tasks in 875 s, and
  the two-module tasks that run in CI add about 105 s of task time. An earlier version took 7.8
  minutes with two jobs, past the five minutes that ``formal/README.rst`` sets for it. The
  arbiter task of that run was named ``prove_m2`` and has been renamed ``bmc_m2`` since, without
  a new run of the target.
* Some concurrent twins of the formal properties are weaker than the proofs, because the bound
  checkers cannot see the proofs' modelled partner: the acceptance model of the receive retry
  proof and the unreturned-bytes rule of the credit proof. ``formal/README.rst`` lists each twin.
  The link state machine proof covers safety only. At two modules, the twin ``a_expected_step``
  of "the ack moves only on passing second halves" sees only that a tail arrived, not its CRCs,
  and no planted fault was simulated against ``a_number_module0``, so it is not shown to fire.
* The retry model covers latency-optimized halves without replay separators, and standard 256B and
  68B with them. With separators on, the halves model did not finish in five minutes.

Mutants
~~~~~~~

* The mutation table holds 47 rows, each a deliberate test bug: 43 are caught by their tests,
  rows 18 and 28 are proved equivalent, and rows 5 and 21 are waived with their reasons. Rows 33
  to 44 were drawn from the lines of the two-module build, and rows 45 to 50 from the lines of the
  power entry, the LINKERROR order, the NAK per episode and the sideband class order. Rows 35, 39
  and 40 run at two modules. In the trial of ``.ci/run``, ``make mutants MUTANT_UNITS=listed``
  decided every row in 2,028 s. The arbiter's unit testbench does not check the slot adjacency
  kept across a retrain, so no test catches row 21.
* A mutation row's context reaches only the step that follows it. When a statement is deleted and
  the same text follows later in that step, the row takes that line without notice. Rows 3
  (``out_valid_reg <= 1'b0;`` in ``lk_sb.v``) and 20 (``slverr_reg <= !mapped;`` in
  ``lk_regs.v``) are such rows: their text comes again further down in the same always block.

Synthesis and layout
~~~~~~~~~~~~~~~~~~~~

* ``make synth`` of the one-module build gives +60.2 ps of worst setup slack on the netlist and
  +28 ps in the layout estimate (308,004 cells). Every path under +100 ps ends in a stack state
  machine of ``lk_lsm``: from the negotiated stack enables into the Active request rearm (+60.2
  ps) and the flush pulse (+99.1 ps). The slack is positive, as the one-module build requires, but
  below the +100 ps that the release 1.1 closure aims at.
* ``make synth UNIT=lk_ram_1p`` fails because the RAM wrapper holds only the macro, so synthesis
  prints no layout estimate for it, and the target fails on the missing note. The wrapper is
  synthesized and laid out inside the retry slices. In release 1.0 ``make synth UNIT=name``
  passed for every other module, and the new ``lk_txretry_ctl`` and ``lk_txretry_slice`` pass at
  one module.
* The layout counts a unit's minimum input delays from its own earliest flop, which assumes that
  the adapter's top-level clock tree balances insertion delay across units. A unit with a short
  tree that drives one with a long tree could pass both unit checks and still fail hold in the
  adapter. The top-level tree and the wiring between units are not laid out. The layout table
  gives each unit's clock latency, and the units' trees differ by up to 398.5 ps at WC, most of it
  in lk_txretry, whose tree the router builds around its RAM macros.
