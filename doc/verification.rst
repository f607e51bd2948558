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
top-level list              all 45, two of them on the partner loopback bench
register list               all 17
recovery list               all 38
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
default    106   1,559 of 1,562 (99.8%)      453 of 456 (99.3%)
no_bg      14    1,457 of 1,531 (95.2%)      419 of 442 (94.8%)
no_cm2     12    1,473 of 1,562 (94.3%)      431 of 456 (94.5%)
=========  ====  ==========================  ========================

All 143 cover points were hit. ``build/coverage/report.txt`` lists every
missed point with its source line and the hits of every cover point. The
default build misses two ``default`` items of state cases and three single
branches: the restart count held at 255, the responder's fallback count held
at its maximum, and one in the software request path. The reduced builds miss mostly recovery
paths of the request engine, supervisor and receive glue, which only the
default build's recovery runs reach.

Run time
--------

CI runs the 13 coverage builds and the 122 runs as jobs of its one pool,
beside the other checks, so coverage has no run time of its own there. In the
last run of ``.ci/run`` on the 8-core machine, the longest build took
10.0 minutes, most of it in the C++ compile of the link bench's test program,
and the longest run 4.5 minutes after a wait of 8.3 minutes for its build.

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

Bataan-EQ coverage
------------------

Bataan-EQ is measured the same way, by ``make coverage-beq`` (also part of
``make coverage`` and CI), over the RTL of ``rtl/beq_rtl.f`` and with its own
exclusions in ``dv/coverage/beq_exclusions.txt``. Each build has its own
figure, and the report fails below 90% of lines or branches in any of them
or when a cover point of the test plan is never hit.

Builds and lane count
~~~~~~~~~~~~~~~~~~~~~

The testbench at 112 lanes is too large for a CI job under Verilator (the
parser alone takes over three minutes, and the C++ compile did not end in 20
minutes), so the top-level runs of every build except the 16-lane one use
``LANES = 32`` (``BEQ_COVERAGE_LANES`` in the Makefile). At 32 lanes the MLSD
has two windows and the adaptation samples two lanes a word, so every
generate branch and loop body of the 112-lane build is present, and the
default and 16-lane builds reach the same lines. The lane count was chosen
from compile times at ``-O1`` with one C++ job on the shared 8-core machine:
4.4 minutes of compiler time at 16 lanes, 5.3 at 32 and 6.7 at 48, so 48
lanes would put every build job past six minutes.

==========  ============================================  ======
build       parameters of the runs                         lanes
==========  ============================================  ======
default     ``beq_default.f``                              32
no_mlsd     ``beq_no_mlsd.f`` (``MLSD = 0``)               32
lanes16     ``beq_lanes16.f`` (``LANES = 16``)             16
post2       ``beq_default.f``, ``FFE_POST = 2``            32
post8       ``beq_default.f``, ``FFE_POST = 8``            32
==========  ============================================  ======

The model writes the cases of the coverage lane count, which the test list
does not have, into ``build/beq/coverage/cases`` (``make
beq-coverage-cases``, ``dv/coverage/beq_cases.py``). They are the cases of the
16-lane family (``l32_agree``, ``l32_h05``, ``l32_gap``, ``l32_random``), the
set change, the adaptation cases of three channels in both modes, the
adaptation scenarios (freeze, commit, limits, cold start, mode switch, gap,
monitor, gears, coefficient reset, a limit written below the live value, a
commit beyond the limits and the same at updates that are no boundaries),
the quarter-LSB MLSD record, the lane-0 gap case and the ``FFE_POST``
cases, each built by the model's own case builders with 32 lanes in place of
112. The cases that hold ``h1`` at a written limit (``adapt_h1_limit``) and
clamp masked integrators at a commit (``adapt_masked_limit``) are built by
the model at 112 lanes only, so the coverage runs do not include them.

Three things differ from the simulator runs:

- Bench files carry no line coverage (``dv/coverage/bench.vlt``).
- The test sequence of the bench is one coroutine of about 16 MB of C++, which
  GCC needs over six minutes for at ``-O1``. The bench is compiled without
  optimization, because its runs last seconds.
- Registers behind the clock gates clear only on the falling edge of the
  synchronized reset. Verilator starts the synchronizer at 0 without an edge,
  so every run that does not ask for a random start begins with all its
  variables at ones (``+verilator+rand+reset+1``), and the synchronizer falls
  when the bench asserts the reset. The ``@random_init`` runs start at random
  as in Bataan-LT, and each passes with its seed.

Runs
~~~~

``dv/coverage/beq_coverage.list`` holds 151 runs: the 16-lane runs of
the test list as they stand, and in the other builds the directed tests of
the test list on the cases of the coverage lane count. The channel agreement
runs are reduced to one channel and the adaptation runs to three, because
the other channels run the same code with other numbers. The convergence and
gain records are left out, and so are the runs at 48 to 96 lanes and at 3, 4,
6 and 7 post-cursor taps, which differ from the measured builds only in
their parameters.

Results
~~~~~~~

Measured by ``make coverage-beq`` on the final RTL (adaptation split into
its integrator, update, limit-room and residual units, MLSD branch distance
in quarter y LSBs, the commit clamp of every integrator), all 151 runs
passing:

=========  ====  ==========================  ========================
build      runs  lines                       branches
=========  ====  ==========================  ========================
default    51    746 of 751 (99.3%)          232 of 234 (99.1%)
no_mlsd    29    644 of 666 (96.7%)          214 of 218 (98.2%)
lanes16    53    736 of 751 (98.0%)          232 of 234 (99.1%)
post2      9     726 of 751 (96.7%)          224 of 234 (95.7%)
post8      9     726 of 751 (96.7%)          224 of 234 (95.7%)
=========  ====  ==========================  ========================

All 58 cover points were hit. Six functions are excluded, each called only
for localparams or declared widths (``reset_value`` and ``entry_of`` of the
adaptation, ``operands_at``, ``depth_of`` and ``base_of`` of the residual
sum, ``line_length`` of the MLSD). Every build misses the same line and two
branches of the adaptation's update unit: a commit at an update edge, no
boundary, that must clamp the loaded, held or active value of the updated
coefficient to the new limits (``early_commit`` at an update, with ``U``
above 1). No case of the coverage list reaches it, although
``adapt_commit_beyond_update`` commits at such updates. The 16-lane build
and the build without the MLSD also miss the clamp of an update to a limit
already in force, which the default build reaches with the same code. The
build without the MLSD misses the disagreement count of the monitor, which
only MLSD words reach, and the DROP_COUNT increment, because words are
dropped only at a switch away from the MLSD. The ``FFE_POST`` builds run
nine tests each and miss the threshold and DROP_COUNT writes, the spaced
monitor windows and the update clamps, which the default build reaches with
the same code.

Run time
~~~~~~~~

CI runs the five builds and 151 runs as jobs of its one pool. A run takes 0
to 9 s, 240 s in all with three jobs. In the ``make coverage-beq`` of the
results above, with three jobs of one C++ job each on the 8-core machine
shared with other work, the builds took 188 to 296 s and the whole target,
with the 32-lane cases that the model writes first, about 9.5 minutes.

Test plan
~~~~~~~~~

The cover points are SV cover properties and one covergroup in
``dv/checkers/beq_cover.sv``, bound to ``beq_top`` by
``dv/checkers/beq_cover_bind.sv`` and added to the coverage builds by
``dv/coverage/beq_cover.f``. They are taken from the nets between the units,
the APB port and two signals inside units (the update strobe of the
adaptation and IRQ_STATUS), so a renamed one must be renamed in the bind file
too. Hits are summed over every build.

============================================  ==================================  ========
cover point                                   taken from                          hits
============================================  ==================================  ========
data port in DFE mode                         mode in use, data valid             33,039
data port in MLSD mode                        mode in use, data valid             56,274
switch to MLSD                                mode in use                         18
switch to DFE                                 mode in use                         57
MODE write during a switch                    APB, switch in progress             7
valid word dropped at a switch                output select drop                  410
sample-valid gap ends, DFE mode               ADC valid, mode in use              29
sample-valid gap ends, MLSD mode              ADC valid, mode in use              62
sample-valid gap ends during a switch         ADC valid, switch in progress       6
sample-valid gap ends while adapting          ADC valid, ADAPTING                 29
commit during adaptation                      coefficient loads, ADAPTING         22
commit while frozen by the port               loads, ``adapt_freeze``, EN         12
commit at an update, no boundary              loads, update strobe, boundary      8
commit at a boundary                          loads, boundary                     13
coefficient reset during adaptation           COMMIT[1], ADAPTING                 4
LIMIT write below the live value              APB, active set                     68
update with h1 unmasked at a limit            update strobe, mask, active set     4,373
c(-2) clamped at its lower limit              clamp flags, active set, limits     33
c(-2) clamped at its upper limit              clamp flags, active set, limits     66
c(-1) clamped at its lower limit              clamp flags, active set, limits     816
c(-1) clamped at its upper limit              clamp flags, active set, limits     20
c(+1) clamped at its lower limit              clamp flags, active set, limits     925
c(+1) clamped at its upper limit              clamp flags, active set, limits     73
c(+2) clamped at its lower limit              clamp flags, active set, limits     77
c(+2) clamped at its upper limit              clamp flags, active set, limits     52
c(+3) clamped at its lower limit              clamp flags, active set, limits     36
c(+3) clamped at its upper limit              clamp flags, active set, limits     96
c(+4) clamped at its lower limit              clamp flags, active set, limits     40
c(+4) clamped at its upper limit              clamp flags, active set, limits     58
c(+5) clamped at its lower limit              clamp flags, active set, limits     108
c(+5) clamped at its upper limit              clamp flags, active set, limits     60
L clamped at its lower limit                  clamp flags, active set, limits     98
L clamped at its upper limit                  clamp flags, active set, limits     640
h1 clamped at its lower limit                 clamp flags, active set, limits     2,067
h1 clamped at its upper limit                 clamp flags, active set, limits     393
freeze by the port                            ``adapt_freeze``, EN, ADC valid     3,680
freeze by the register (EN cleared)           EN, ADAPTING, ADC valid             2,439
freeze by the mask                            ADAPT_MASK, ADAPTING                440
adapting in the fast gear                     gear, ADAPTING                      25,616
adapting in the slow gear                     gear, ADAPTING                      11,092
gear change, fast to slow                     gear                                23
fast gear restarted                           gear                                2
IRQ_STATUS.SETTLED raised                     IRQ_STATUS                          36
IRQ_STATUS.SETTLED cleared                    IRQ_STATUS                          12
IRQ_STATUS.LIMIT raised                       IRQ_STATUS                          40
IRQ_STATUS.LIMIT cleared                      IRQ_STATUS                          26
IRQ_STATUS.MSE raised                         IRQ_STATUS                          49
IRQ_STATUS.MSE cleared                        IRQ_STATUS                          13
``irq`` raised                                ``irq``                             68
``irq`` cleared                               ``irq``                             29
window result, windows back to back           WINDOWS, WIN_LOG2, PERIOD_LOG2      573
window result, period above window            WINDOWS, WIN_LOG2, PERIOD_LOG2      27
MON_CTRL.EN falls inside a window             EN, monitor clock enable            1
window sum above MSE_THR                      MSE, MSE_THR                        568
window sum at or below MSE_THR                MSE, MSE_THR                        32
DFE port with THR_EN on                       THR_EN, DFE valid                   89,049
DFE port with THR_EN off                      THR_EN, DFE valid                   1,626
reset asserted in mid-traffic                 ``rx_rst_n``, ADC and DFE valid     5
============================================  ==================================  ========

A commit is an edge at which the registers load any coefficient or limit
(``beq_reg_load``), and a gap ends at the first valid word after invalid ones
that follow a valid word. The clamp bins count a clamp flag only where the
active value stands at the limit one edge later, which holds for every clamp
at a commit and for every update that is also a boundary. Taps past c(+5)
exist only in the ``FFE_POST = 8`` build and have no clamp bins.

Most points are reached by the directed tests of the test list. The clamps
of single coefficients are not: the limits case of the test list clamps five
coefficients, so the coverage cases add ``adapt_clamps``, which sets limits
two steps above and then two steps below the reset value of every adapted
coefficient, each group loaded by a commit, and runs it as ``adapt_limits``
against the model.

Findings
~~~~~~~~

Every run of the coverage list passes under Verilator. Besides the three
differences above:

- The bench read every case inside each test that loads one, and Verilator
  inlines a task at each of its calls, so the test coroutine was 32 MB of
  C++. The case is now read by one process of the bench, in both simulators.
- ``irq_basic`` failed at 32 lanes, in the simulator and in Verilator, and
  the fault was the test's. Its words were random, and the update sum of
  ``L`` adds one odd term for each sampled lane, so it cannot be 0 at one or
  seven sampled lanes (16 and 112 lanes) but can at an even number. At 32
  lanes the second word's lanes 1 and 17 decided +1 and -1, both with an
  error sign of 0, so ``L`` had no update to clamp. The test now sends words
  of equal samples that every sampled lane decides as +3 with an error of
  0, and the top-level list runs it at 32 to 96 lanes as well. The coverage
  list still runs it in the 16-lane build only.
- A covergroup bin whose value is computed from a parameter stops Verilator
  with an internal fault, so the clamp bins are written as numbers.
- The bound checker of the adaptation failed 127 of the 151 runs at the
  first commit or coefficient reset of each run, although the coefficient
  held exactly its load value, and the same tests pass in the simulator.
  Verilator 5.052 gave ``$past`` of the load value and of the coefficient
  wrong values in that checker, so the checker now keeps both in flops of
  its own for the next edge.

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
request engine  at most one request level out, a level changes only        abc pdr        35 s
                through hold, a request edge only after a good frame
                reported not updated for the last request while hold
                went out (the blind preset excepted), one command
                outstanding, ended by exactly one result, every counted
                timer expiry either a retry that stays in its wait or a
                failure, at most REQ_RETRIES retries in one wait, and
                no expiry or retry counted when the wait ends in the
                cycle its timer expires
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
hill climber    an accepted move, and every preset after the first,        smtbmc yices,  2 s for
                raises the recorded metric, which changes at no other      k-induction,
                time than a run start, a lock loss while a preset          k = 5          both
                command is only offered marks nothing, and the
                lock-breaking mask and the marked settings are emptied
                in the cycle after a clear and at no other time than a
                start that finds all four presets marked (both builds
                of CM2_SEARCH)
deframer        lock exactly on LOCK_GOOD consecutive good frames in       abc pdr        63 s
                candidate, loss exactly on LOSS_BAD consecutive bad
                frames in lock, fields only from a good frame in lock,
                frame ends at least 12 cycles apart
==============  =========================================================  =============  ========

The run times are those of each proof in one ``make formal`` on 8 cores,
which took 105 s in all with the proofs running in parallel and two
simulations sharing the machine. The request engine's is that of its proof
run alone with its timer expiry properties, which took 20 s to 35 s with
other jobs on the machine. The hill climber's is that of both builds in one
``make formal`` after its last change, with six jobs on the machine. In the
CI run of ``.ci/run`` the five proof groups
(request engine, responder, bundle, hill climber, deframer) took 3 s, 76 s,
48 s, 3 s and 36 s, and ``make formal`` about 75 s in all. That run did
not include the timer expiry properties.

Assumptions
~~~~~~~~~~~

- Request engine and hill climber: none beyond the reset at the start. The
  climber's start, abort and clear, handshake results, window results and
  lock losses are free, and both builds of ``CM2_SEARCH`` are proved.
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
metric, the accept strobe, the preset take, the command state, the
lock-breaking mask, the full-mask start and the valid bits of the marked
settings inside the climber, the crossing harness reads the capture strobe
inside the bundle capture, and the deframer harness reads the frame verdict
and the candidate entry, as their simulation checkers do. The responder harness ties the last-request
register, the first pipeline stage, the magnitude sum, the headroom flags
and the fallback hold to its own state. A renamed register must be renamed there too.

Bataan-EQ proofs
~~~~~~~~~~~~~~~~

The Bataan-EQ proofs follow the same rules and run in the same ``make
formal`` (targets ``formal-beq_out``, ``formal-beq_dfe``, ``formal-beq_coef``,
``formal-beq_set`` and ``formal-beq_mlsd_set``). Each proof runs at most
two engine processes at a time (``sby -j 2``) and is stopped after 1,200 s, which fails it. The same properties are written as concurrent assertions in
bound checkers, which the top-level testbench compiles through
``dv/checkers/beq_unit_checkers.f``: ``beq_out_checker`` on ``beq_out``,
``beq_dfe_checker`` on ``beq_dfe``, ``beq_adapt_checker`` on ``beq_adapt``,
``beq_ffe_checker`` on ``beq_ffe`` and ``beq_mlsd_checker`` on ``beq_mlsd``.
The MLSD checker compares the targets at the branch unit of every step with
those formed from the ``L`` and ``P`` of the word whose samples the step
reads. The DFE checker also compares the error
signs with the serial recursion. The FFE checker covers only the ``L`` and
``P`` that leave with a word, because the proof for its ``y`` compares two
copies of the FFE, which a single simulation cannot do.

===========  =====================================  ==================  =================  ======  ========
proof        property                               size                mode and depth     result  run time
===========  =====================================  ==================  =================  ======  ========
output       the data port never repeats or loses   8 lanes, numbered   k-induction,       PASS    7 s
select       a valid word, except the drops of a    words on both       k = 40
             switch to the DFE, and each drop       paths
             pulse counts exactly one dropped
             valid word
DFE          the prefix-resolved decisions, the     16 lanes, free y,   4 slice tasks,     PASS    153 s
             previous decision of lane 0 and the    L, P, valid,        bmc depth 2;
             word's own L and P equal the serial    code and enable     word task,
             recursion across words and valid                           k-induction,
             gaps                                                       k = 4
coefficient  every adapted coefficient lies         16 lanes,           k-induction,       PASS    97 s
set          within its limits in force; the set    FFE_POST = 2,       k = 8 steps
             and the limits in force change only    registers and       (4 clock cycles),
             after a set boundary; a commit or      adaptation, free    smtbmc yices
             coefficient reset loads its            APB transfers,
             coefficients with their load values    samples,
             clamped to the limits after the        decisions, masks
             edge, whatever an update does at       and resets
             that edge; a coefficient not loaded
             keeps its value, clamped; a
             coefficient reset loads the reset
             set
FFE set      every output of a word (y of every     16 lanes,           bmc, depth 14,     PASS    43 s
             lane, valid, L and P) comes from the   FFE_POST = 2, two   smtbmc bitwuzla
             set of its own edge                    copies, free
                                                    samples, sets
                                                    and resets
MLSD set     the decisions of a word come from the  16 lanes, one       bmc, depth 39,     PASS    138 s
             ``L`` and ``P`` of that word alone     window, two         smtbmc yices
                                                    copies, free
                                                    samples and sets
===========  =====================================  ==================  =================  ======  ========

The run times are those of one ``make -j 2`` of the first four targets on 8
cores shared with other jobs, each proof with its own ``sby -j 2``. The MLSD
set time is that of ``make formal-beq_mlsd_set`` alone on the same shared
machine. Planted in a copy of the MLSD, targets taken one edge early fail the
proof at its last step: at every step (counterexample after 2 s of
solving), at step 16 alone (108 s) and at warm-up step 5 alone (about
570 s). The MLSD checker reports the step 5 fault in the 16-lane
``adapt_l16`` and ``commit`` tests, which pass on it without the checker. The results
are on the final RTL: 10-bit taps, ``L`` and ``P`` in quarter y LSBs, the
adaptation split into its integrator, update, room and residual units, and
every integrator clamped at a commit.

What the coefficient proofs cover, and what they leave to simulation:

- Proved: the limits property of design review EQ-08 for every set that
  the registers and the adaptation form, masked coefficients included; that
  the active set and the limits in force change only after an adaptation
  boundary, a commit or a coefficient reset (reported by the ``boundary``
  and ``restart`` outputs one edge later); that a commit wins over an
  update of the same coefficient at its edge, and a coefficient reset over
  a commit; that the FFE computes every lane of a word, and the ``L`` and
  ``P`` that travel with it, from the set of the word's own edge. The DFE
  proof already shows that the DFE slices every word with its own ``L`` and
  ``P``, and the MLSD set proof that every MLSD window of a word decides
  with the word's own ``L`` and ``P``. The MLSD proof holds the clock gate
  open, which loses nothing because the MLSD runs on the gated clock alone.
- Not proved: that the adaptation's regressors take the ``L`` of their own
  word; and any size above 16 lanes and FFE_POST = 2. Every unit holds one set register for
  all lanes of a word, so the lane count does not enter the set handling,
  but the larger sizes were not run.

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
- Coefficient set. The harness joins the registers (``beq_regs`` with
  ``beq_regs_coef``) and the adaptation as the top level does, and states
  every property on the ports of the adaptation: the set, the limits in
  force, the loads and their values, and the ``boundary`` and ``restart``
  events. APB transfers follow APB3: a setup phase is followed by an access
  phase with the same address, direction and data, and PENABLE is high only
  in an access phase. Everything else is free, including a reset at any
  step. The proof runs with both clock edges (``multiclock on``), because the
  adaptation's registers run on the clock of its gate, and a clock module
  read as formal Verilog toggles the clock at every step. The induction is
  helped by internal invariants: the pending-transfer flop of the registers
  equals the harness's own, a limit shadow that is not written equals its
  limit in force, an integrator's override holds its whole part, and the
  whole part of every integrator lies in its coefficient's format and
  within the limits in force, which a masked boundary loads unclamped. The
  RTL before every integrator was clamped at a commit failed this proof: a
  commit that tightened the limits while an integrator had moved since the
  last boundary, followed by the coefficient's mask bit and a boundary,
  left the set outside its limits.
- FFE set. Two copies of the FFE take the same samples. The second copy
  takes the first copy's set at the edge of one marked word and any other
  set at every other edge, and the outputs of the marked word must be equal.
  Every flop of the FFE loads at every edge, so its state after six edges
  follows from the inputs alone, and the word of edge 7, with free inputs
  and resets before it, stands for every word. Its outputs are seen at
  step 13, so depth 14 is complete.
- The proofs read names inside the units: the slice maps, the registered
  prefix level, the prefix and the previous decision of the DFE, the mode
  and switch registers of the output select, and for the coefficient set the
  pending-transfer flop, the limit shadows, the written flags and limits in
  force of the registers and the integrator units of the adaptation. A renamed register must be renamed there too.
