Verification
============

The simulator runs the tests but counts no line or branch coverage, so
Verilator runs the same testbenches a second time for the figures. Each run
uses the testbench as it stands, with the bound checkers in and assertions on,
and passes only with the same ``PASSED`` line and no ``FAILED`` line as in the
simulator. ``make coverage`` builds every bench once for each parameter set,
runs the coverage list, merges the runs with ``verilator_coverage`` and fails
when a build is below 90% of its lines or of its branches, or when a cover
point is never hit.

What is measured
----------------

We count the RTL of ``rtl/blt_rtl.f`` only. Testbench, checker and model code
is not counted. A point is one block or one branch arm of Verilator's line
coverage. The points of every instance of a module in every bench are merged,
so a line counts as hit when any instance ran it.

- A line is a source line inside a block or a branch arm, and it is hit when
  a point that contains it was hit.
- A branch is one arm of an ``if`` (the implied ``else`` included), a ``case``
  item or one side of a ``?:``.

Each build has its own figure, over the code that build contains. The runs of
a reduced build count towards its own figure only. A default run of a unit
bench whose unit has no such build parameter (the deframer for both, the eye
monitor for ``CM2_SEARCH``, the hill climber for ``BG_MONITOR``) counts
towards the reduced build too, because that unit's logic is the same there.

Exclusions are listed with their reasons in ``dv/coverage/exclusions.txt`` and
taken out of every build's figure. Each rule names a file and a pattern in the
source line, so it survives edits that move the code, and a rule that matches
no point is reported. The only exclusions are functions that are called for a
localparam and so run during elaboration.

Runs
----

``make coverage`` runs the unit list, the top-level list, the register list,
the recovery list and the two-part list whole, as they stand, and the runs of
``dv/coverage/coverage.list``, which holds a sample of the training list:

==========================  ======================================================
source                      runs
==========================  ======================================================
unit list                   all 6 (deframer, eye monitor and hill climber benches)
top-level list              all 42, two of them on the partner loopback bench
register list               all 12
recovery list               all 23
two-part list               all 5
training list               ``eye_match`` 1 and 10, ``converge`` 101 and 113,
                            ``partner_max``, ``closed_start``, ``mission_power``
                            301 to 303
==========================  ======================================================

Two runs are added for the reduced builds' own figures: ``restart_causes``
with ``BG_MONITOR`` 0 (seed 133) and with ``CM2_SEARCH`` 0 (seed 134).
The sample keeps one convergence run in the default build and one without the
c(-2) search, every climb corner case and every power run. The other eleven
convergence runs, nine ``eye_match`` runs and the edge search at n = 20 are
left out to keep the time down. Training outputs go to ``build/coverage/train``,
so they never mix with those of ``make test-train``.

Results
-------

Measured by ``make coverage`` in the CI run of ``.ci/run``:

=========  ====  ==========================  ========================
build      runs  lines                       branches
=========  ====  ==========================  ========================
default    83    1,567 of 1,573 (99.6%)      454 of 458 (99.1%)
no_bg      14    1,468 of 1,542 (95.2%)      421 of 444 (94.8%)
no_cm2     12    1,484 of 1,573 (94.3%)      433 of 458 (94.5%)
=========  ====  ==========================  ========================

All 143 cover points were hit. ``build/coverage/report.txt`` lists every
missed point with its source line and the hits of every cover point. The
default build misses two ``default`` items of state cases, the restart count
held at 255 and three single branches (in the bundle launch, the software
request path and the request engine). The reduced builds miss mostly recovery
paths of the request engine, supervisor and receive glue, which only the
default build's recovery runs reach.

Run time
--------

CI runs the 13 coverage builds and the 99 runs as jobs of its one pool,
beside the other checks, so coverage has no run time of its own there. In the
last run of ``.ci/run`` on the 8-core machine, the longest build took
6.1 minutes, most of it in the C++ compile of the link bench's test program,
and the whole pool 16.3 minutes.

Cover points
------------

The cover points are in two bound checkers, one on the top level and one on
the hill climber, so they also run in the simulator. Cover properties and two
covergroups (the marker offset at lock, one bin per offset, and the restart
cause, one bin per code) are taken from the top-level ports and the nets
between the units. The marker offset is the deframer's own offset register,
because no port shows it. Hits are summed over every build.

============================================  =============================  =============
cover point                                   taken from                     hits
============================================  =============================  =============
marker offset at lock, 112 bins (0 to 111)    deframer lock and offset       2 to 218 each
increment answered updated                    request field, tap status      1,021
increment answered maximum                    request field, tap status      183
decrement answered updated                    request field, tap status      1,075
decrement answered minimum                    request field, tap status      188
preset answered updated                       request field, tap status      115
maximum at the per-tap limit                  tap status, coefficients       8
maximum at the sum limit                      tap status, coefficients       175
minimum at the per-tap limit                  tap status, coefficients       8
minimum at the sum limit                      tap status, coefficients       180
CRC error mid-handshake                       deframer CRC error             353
request timeout                               request engine                 56
request retry                                 request engine                 42
restart cause 1, request engine failed        supervisor cause               2
restart cause 2, lock not acquired            supervisor cause               10
restart cause 3, lock lost                    supervisor cause               7
restart cause 4, timer                        supervisor cause               10
restart cause 5, software RESTART             supervisor cause               35
restart cause 6, transmit-domain reset        supervisor cause               4
restart cause 7, partner READY or fault       supervisor cause               9
blind recovery pass                           supervisor training start      15
climb ends converged                          hill climber ports             375
climb ends on the window budget               hill climber ports             43
climb ends on the handshake budget            hill climber ports             14
closed eye (minimum 0, figure above 0)        eye monitor result             26
build without the background monitor          parameter, cycles              720,427
build without the c(-2) search                parameter, cycles              516,096
receive reset alone under traffic             resets, lock, bundle mode      90
transmit reset alone under traffic            resets, lock, bundle mode      216
============================================  =============================  =============

The climb-end points sum the top level and the hill-climber bench, which is
the only bench that reaches the two budgets. A reset point is a cycle of the
other domain's clock in which one domain is in reset while the other is out
of reset and carries traffic (our deframer locked, or training or mission
frames being sent).

Four request and reply pairs have no cover point, because the specification
rules them out: a preset is always answered with updated, an increment is
refused only with maximum and a decrement only with minimum.

Findings
--------

Every test of the coverage list passes under Verilator as it does in the
simulator, and no test fails in Verilator alone. Three differences between
the two simulators needed care:

- Verilator stops at a ``%+0d`` format, which the register tests used for two
  offsets. Those messages now use ``%0d`` in both simulators.
- Cover properties written inside a generate loop are merged into one point by
  Verilator, so the marker offsets and restart causes are covergroup bins.
- ``@random_init`` maps to Verilator's random initial values
  (``--x-initial unique`` with ``+verilator+rand+reset+2``), which start every
  variable of the bench without an initializer at random, not only those of
  ``blt_top``. Random stimulus also follows Verilator's own ``$urandom``
  sequence, so the random tests see other draws than in the simulator.

Formal proofs
-------------

SymbiYosys proves the properties that simulation reaches least often, one
proof per unit or crossing in ``dv/formal``. Each proof has a harness that
instantiates the unit with its ports connected by name, drives every input it
does not constrain as a free input, and states the properties as immediate
assertions over auxiliary registers. Every harness starts in reset, and a
reset may be asserted again in any later cycle. The same properties are
written as concurrent assertions in the bound checkers, so every simulation
checks them too.

``make formal`` runs all proofs in parallel and fails unless every one ends
PASS. A proof that runs out of time, or an induction that does not close,
gives UNKNOWN or ERROR and fails the target. All proofs below are unbounded.

==============  =========================================================  =============  ========
proof           property                                                   engine         run time
==============  =========================================================  =============  ========
request engine  at most one request level out, a level changes only        abc pdr        5 s
                through hold, a request edge only after a good frame
                reported not updated for the last request while hold
                went out (the blind preset excepted), and one command
                outstanding, ended by exactly one result
responder       each request edge applied exactly once (one code in its    smtbmc         104 s
                direction with updated, or refused and unchanged with      bitwuzla,
                maximum or minimum), nothing changed but by an edge, a     k-induction,
                preset edge or a fallback, coefficients inside the tap     k = 3
                limits and SUM_MAX while valid, and maximum or minimum
                exactly where the tap limit or the running sum refuses
bundle launch   toggle and bundle change together at a launch, launches    abc pdr        3 s
                12 cycles apart, a reset clears the toggle and keeps the
                bundle
bundle capture  a capture samples a bundle unchanged over the last two     abc pdr        70 s
                transmit edges (both clocks and both resets free)
bundle driver   the driver takes only a launched load, whole, at most      abc pdr        6 s and
                once and in order, and an undisturbed load reaches the                    6 s
                driver within 10 transmit cycles unless a later launch
                comes first
hill climber    an accepted move, and every preset after the first,        smtbmc yices,  3 s each
                raises the recorded metric, which changes at no other      k-induction,
                time than a run start (both builds of CM2_SEARCH)          k = 3
deframer        lock exactly on LOCK_GOOD consecutive good frames in       abc pdr        63 s
                candidate, loss exactly on LOSS_BAD consecutive bad
                frames in lock, fields only from a good frame in lock,
                frame ends at least 12 cycles apart
==============  =========================================================  =============  ========

The run times are those of each proof in one ``make formal`` on 8 cores,
which took 105 s in all with the proofs running in parallel and two
simulations sharing the machine. In the CI run of ``.ci/run`` the five proof groups
(request engine, responder, bundle, hill climber, deframer) took 3 s, 76 s,
48 s, 3 s and 36 s, and ``make formal`` about 75 s in all.

Assumptions
~~~~~~~~~~~

- Request engine and hill climber: none beyond the reset at the start. The
  climber's handshake results, window results and lock losses are free, and
  both builds of ``CM2_SEARCH`` are proved.
- Responder: frame-good pulses are at least 12 cycles apart, which the
  deframer proof shows for its frame ends. A CRC error or a lock loss between
  two frames is a pulse that does not come, so the harness keeps its own last
  good request and computes the edges from it. The limits, SUM_MAX and the
  presets are held constant, with every preset and RECOVERY_PRESET inside the
  tap limits and SUM_MAX, as the specification requires of software. Limits
  written while in use are left to the simulation checker. The fallback's
  slot tick, training state and FALLBACK_SLOTS are free, and after each
  fallback pulse the harness expects RECOVERY_PRESET, valid, with all
  statuses not updated, and tap edges refused until a preset edge is served.
  The induction is helped by assertions that tie the responder's internal
  registers to the harness.
- Bundle crossing: the proof has three parts. The first takes the bundle
  launch alone and shows what the other two assume of it: the toggle and the
  bundle change together at a launch, launches are at least 12 cycles apart,
  a reset clears the toggle and keeps the bundle (a launch at the edge just
  before the reset included), and the first launch after a reset may come at
  once. The slot tick and the frame end are assumed low while the receive
  domain is in reset, because both come from reset registers.
- The capture part replaces the launch by that behaviour, with free launch
  times and data, and wires the two reset synchronizers and the capture as in
  the top level. Both clocks toggle freely at the steps of the proof, with any
  phase, and neither gets more than two rising edges ahead of the other. This
  covers the phase slips of the 200 ppm offset within the latency of the
  crossing, but not a drift of many cycles. Each reset pin may fall at any
  step and stays low for at least four edges of both clocks.
- The driver part runs the transmit domain alone on its own clock. A launch
  may arrive at any transmit edge, at least 10 transmit cycles after the last
  one (12 receive cycles, less two for phase and slips), and the first
  synchronizer stage may take its toggle, or the clearing of the toggle by a
  receive reset, one cycle late. A load counts as undisturbed when it was
  launched with the transmit domain out of reset for three cycles and neither
  reset pin falls before it is due.
- The crossing only stores the bundle and compares coefficients for
  equality, so two free coefficient bits and the load flag give enough
  distinct values to show a lost, torn or repeated load. The other bundle
  fields are held at 0.
- Deframer: the whole unit, with the 112-lane marker search and the CRC
  check, takes free decisions and free thresholds.

Names read inside the units
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Most properties are stated on ports. The climber harness reads the recorded
metric, the accept strobe and the preset take inside the climber, the
crossing harness reads the capture strobe inside the bundle capture, and the
deframer harness reads the frame verdict and the candidate entry, as their
simulation checkers do. The responder harness ties the last-request
register, the first pipeline stage, the magnitude sum, the headroom flags
and the fallback hold to its own state. A renamed register must be renamed there too.

Bataan-EQ proofs
~~~~~~~~~~~~~~~~

The Bataan-EQ proofs follow the same rules and run in the same ``make
formal`` (targets ``formal-beq_out`` and ``formal-beq_dfe``). The same
properties are written as concurrent assertions in two bound checkers,
``beq_out_checker`` on ``beq_out`` and ``beq_dfe_checker`` on ``beq_dfe``,
which the top-level testbench compiles through
``dv/checkers/beq_unit_checkers.f``. The DFE checker also compares the error
signs with the serial recursion.

===========  =====================================  ==================  =================  ======  ========
proof        property                               size                mode and depth     result  run time
===========  =====================================  ==================  =================  ======  ========
output       the data port never repeats or loses   8 lanes, numbered   k-induction,       PASS    4 s
select       a valid word, except the drops of a    words on both       k = 40
             switch to the DFE, and each drop       paths
             pulse counts exactly one dropped
             valid word
DFE          the prefix-resolved decisions, the     16 lanes, free y,   4 slice tasks,     PASS    220 s
             previous decision of lane 0 and the    L, P, valid,        bmc depth 2;
             word's own L and P equal the serial    code and enable     word task,
             recursion across words and valid                           k-induction,
             gaps                                                       k = 4
===========  =====================================  ==================  =================  ======  ========

The run times are those of one run of each proof on its own, the DFE proof
with two of its five tasks at a time. The results are on the RTL with 10-bit taps and ``L`` and ``P`` in quarter y
LSBs. Not yet proved formally: that every coefficient set in use lies within
the limits in force for it, and that a set is never split across a word.
The top-level checker and the adaptation tests cover both in simulation.

Notes on the harnesses:

- Output select. The harness numbers every word at the DFE port and models
  the MLSD as a fixed delay of 32 edges from the DFE port. An MLSD word is
  genuine only if the gated MLSD clock ran at every edge from its first MLSD
  stage to its output register, and any other MLSD output is a free value
  marked as not genuine. Each valid word carries a flag that the data port
  took it from the DFE path. When it leaves the MLSD line it must have been
  taken once from the DFE path, taken from the MLSD path, or dropped with one
  drop pulse, and never two of these. The mode request is free. DFE port
  words stay invalid for 8 edges after a reset, as the DFE pipeline
  guarantees. A depth of 40 covers the 32-edge line and the MLSD edges before
  the DFE port.
- DFE. The harness delays each word with its own ``L`` and ``P`` and slices
  it with the formula of the specification, written as ``4y >= P·a(k-1) + t``
  (the same comparison without a subtraction). The solver takes the 192
  threshold compares of a word far faster a few lanes at a time, so four
  bounded tasks each prove the slice maps of four lanes equal to those of the
  specification. The maps are formed from one registered word, so two steps
  reach every value. The word task then walks the DFE's own maps lane by lane
  from the last decision of the last valid word and proves the prefix and the
  outputs by induction.
- Both proofs read names inside the units: the slice maps, the registered
  prefix level, the prefix and the previous decision of the DFE, and the mode
  and switch registers of the output select. A renamed register must be
  renamed there too.
