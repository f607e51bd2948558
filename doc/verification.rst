Verification coverage
=====================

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

The coverage list (``dv/coverage/coverage.list``) holds the unit list, the
top-level list, the register list and the recovery list whole, and a sample of
the training list:

==========================  ======================================================
source                      runs
==========================  ======================================================
unit list                   all 6 (deframer, eye monitor and hill climber benches)
top-level list              all 42, two of them on the partner loopback bench
register list               all 12
recovery list               all 10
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

Measured by ``make coverage``:

=========  ====  ==========================  ========================
build      runs  lines                       branches
=========  ====  ==========================  ========================
default    65    1,498 of 1,504 (99.6%)      422 of 426 (99.1%)
no_bg      14    1,400 of 1,473 (95.0%)      390 of 412 (94.7%)
no_cm2     12    1,416 of 1,504 (94.1%)      402 of 426 (94.4%)
=========  ====  ==========================  ========================

All 140 cover points were hit. ``build/coverage/report.txt`` lists every
missed point with its source line and the hits of every cover point. The
default build misses two ``default`` items of state cases, the restart count
held at 255 and three single branches (in the bundle launch, the software
request path and the request engine). The reduced builds miss mostly recovery
paths of the request engine, supervisor and receive glue, which only the
default build's recovery runs reach.

Run time
--------

We measured ``make coverage JOBS=2`` on the shared 8-core machine at a load
average of 15 to 20. It took 26 minutes: 16 minutes for the 12 builds
(30 minutes of build time, the longest 5.7 minutes) and 10 minutes for the 81
runs (19 minutes of run time, the longest 2.7 minutes). At ``JOBS=8`` the
builds run together and the runs eight at a time, which puts the target at
about 6 minutes on an idle machine and at most about 9 minutes at the load we
measured under.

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
