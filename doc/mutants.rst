Mutation tests
==============

We check the tests by planting one-line faults in copies of the RTL and running
the test that should catch each of them. There are 30 faults in all, half in
control logic and half in data logic, spread over the units in fixed shares.
Every fault is a deliberate test bug. It is applied to a copy under
``build/mutants/`` and never to the product, and a design is never changed so
that a fault gets caught.

The faults are kept in ``dv/mutants/mutants.tsv``, which ``dv/mutants/draw.py``
generates and which is committed before any of its rows is run.
``dv/mutants/run.sh`` applies the rows and runs them.

Running
-------

``make mutants`` runs every row, and ``make mutants UNITS="deframer framer"``
runs the rows of the units named. The runner first runs every selected test on an
unchanged copy of the tree. It then makes one copy a row, with its own ``rtl/``
and links to the rest of the tree, changes the one line, and runs the row's
test from its line in the unit or top-level test list. Rows run in parallel,
eight at a time, and each is stopped after 900 s (``MUTANT_TIMEOUT``).

Every row ends with one of these results:

=============  =================================================================
result         meaning
=============  =================================================================
killed         the test failed, by a mismatch, an assertion or its own cycle
               watchdog
survived       the test passed
waived         the test passed and the row carries a waiver
no-build       the simulator stopped before the testbench gave a verdict
timeout        the wall-clock limit was reached
gone           the old text is no longer in the file
no-baseline    the test does not pass on the unchanged design, or is not listed
=============  =================================================================

Only killed and waived rows pass. The run fails on any other result, on an empty
selection, and when more than two rows are waived. A build error or a
wall-clock time-out is never counted as a kill.

Drawing the lines
-----------------

A line is a candidate when one of the operators below applies to it. These
lines are skipped:

- blank lines, comments and compiler directives
- declarations without an assignment, parameters and localparams
- port lists, instance headers and port connections
- ``begin``, ``end``, ``else``, ``always`` and loop headers
- the asynchronous reset branch of a register, because its values are only
  seen before the first update and the reset tests check them
- sinks of unused bits

Operators change only the right-hand side of an assignment, the condition of
an ``if`` or the label of a case item. A change that would alter a width (inside a range or a replication
count) is not offered.

A line is control logic when it holds an ``if`` condition or a case item, or
when it assigns a
state register, a counter, a signal that some condition reads (directly or
through continuous assignments), or a single-bit signal outside a loop. Every
other line is data logic. A continued statement keeps the class of its first
line.

All candidate lines of the units in one draw are shuffled by a single ``shuf``
call. Its random source is a SHAKE-256 stream of a fixed label, so every draw
can be repeated. The shuffled list is walked in order, and a line is taken while
its unit and class still need rows. For each line taken, the operator is drawn
with ``shuf`` from those that apply, and then the place on the line.

Operators
---------

================  =============================================================
operator          change
================  =============================================================
invert-condition  ``if (c)`` becomes ``if (!(c))``
eq-ne             ``==`` and ``!=`` swapped
lt-le             ``<`` to ``<=``, ``>`` to ``>=``, ``>=`` to ``>``
and-or            ``&`` and ``|`` swapped, and ``&&`` and ``||`` swapped
xor-xnor          ``^`` to ``~^``
add-sub           ``+`` and ``-`` swapped
off-by-one        a constant one higher (one lower at its largest value)
stuck-at-0        a selected bit replaced by ``1'b0``, or bit 0 of a plain
                  operand cleared by ``& ~1``
drop-or-term      one operand of an OR dropped
wrong-state       a state or code replaced by the next one of its group
================  =============================================================

Table rules
-----------

- The table is committed before any of its rows is run.
- A row leaves the table only if it does not build or its line is gone.
- Later draws only add rows, and a unit is drawn once.
- A survivor gets a new test, or is proved equivalent with eqy or mcy and
  then waived with the reason in its ``waiver`` column. At most two rows are
  waived.
- The catching test is a name in the unit or top-level test list. A name listed
  more than once runs its first line.

A moved line is found again by its old text, so edits elsewhere in a file do
not drop its rows.

Shares
------

A unit is drawn once its RTL is committed, has real logic and is lint clean.
The shares follow the lines of logic of each unit. The register block is held
to five rows because most of its lines repeat one address-decode pattern, and
the request engine and responder get three rows each, close to the
supervisor's share.

==============================  =======  ====  =====  ======
unit                            control  data  total  draw
==============================  =======  ====  =====  ======
deframer                        2        2     4      1
framer and crossing             2        2     4      1
request engine                  2        1     3
responder                       1        2     3
supervisor                      2        1     3
registers                       2        3     5
eye monitor                     2        2     4      2
hill climber                    2        2     4      3
total                           15       15    30
==============================  =======  ====  =====  ======

Results
-------

All rows were run with ``make mutants``. The framer and crossing rows ended
as no-baseline. Their top-level tests do not pass on the unchanged design yet,
because the request engine and responder are not written, so these rows are
not yet measured.

====  ========  ========================  =======  ===========  ===========
id    unit      line                      class    test         result
====  ========  ========================  =======  ===========  ===========
M01   framer    blt_bundle_launch.v:74    control  retrain      no-baseline
M02   framer    blt_bundle_capture.v:62   control  hs_case      no-baseline
M03   deframer  blt_deframer.v:301        control  deframer     killed
M04   deframer  blt_deframer.v:355        control  deframer     killed
M05   framer    blt_bundle_capture.v:88   data     hs_case      no-baseline
M06   framer    blt_bundle_capture.v:125  data     hs_case      no-baseline
M07   deframer  blt_deframer.v:263        data     deframer     killed
M08   deframer  blt_deframer.v:135        data     deframer     killed
M09   eye       blt_eye_search.v:125      data     eye          killed
M10   eye       blt_adder_tree.v:83       data     eye          killed
M11   eye       blt_eye_monitor.v:195     control  eye          killed
M12   eye       blt_eye_monitor.v:183     control  eye          killed
M13   climber   blt_hill_climber.v:512    control  climber      killed
M14   climber   blt_hill_climber.v:531    data     climber      killed
M15   climber   blt_hill_climber.v:453    control  climber      killed
M16   climber   blt_hill_climber.v:372    data     climber      survived
====  ========  ========================  =======  ===========  ===========

M16 is not equivalent. With it, the climber's reason reads converged instead
of running from the start of a climb, while HCL_RESULT must read 0 (running)
until the climb ends. The climber test compares the reason only at the end of
a climb, so it needs a check that the reason is 0 while busy is high.
