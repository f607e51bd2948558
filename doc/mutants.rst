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
test from its line in its test list. Rows run in parallel, ``JOBS`` at a time,
and each is stopped after 900 s (``MUTANT_TIMEOUT``).

Every row ends with one of these results:

=============  =================================================================
result         meaning
=============  =================================================================
killed         the test failed, by a mismatch, an assertion or its own cycle
               watchdog
survived       the test passed
equivalent     the test passed and the row's equivalence proof passed
waived         the test passed and the row carries a waiver with its reason
unproved       the test passed and the row's equivalence proof failed or did not run
no-build       the simulator stopped before the testbench gave a verdict
timeout        the wall-clock limit was reached
gone           the old text is no longer in the file
no-baseline    the test does not pass on the unchanged design, or is not listed
=============  =================================================================

Only killed, equivalent and waived rows pass. The run fails on any other
result, on an empty selection, and when more than two rows are waived. A build error or a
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
drop-or-term      one operand of an OR dropped (never the name of a called
                  function)
wrong-state       a state or code replaced by the next one of its group
================  =============================================================

Table rules
-----------

- The table is committed before any of its rows is run.
- A row leaves the table only if it does not build or its line is gone. A
  row builds when the simulator and synthesis elaborate every shipped build
  with it, whichever build its test runs. ``draw.py`` drops the rows listed
  with their reason in its ``NO_BUILD``, and ``draw.py --drop-gone`` removes
  the rows whose line is gone.
- Lint is stricter than a build. slang stops on a constant part-select
  outside its vector, which the language reads as x, so E28 and M09 fail its
  lint in every build of their block and E26 in the 16-lane build. These
  rows build and stay in the tables.
- Later draws only add rows, and a unit is drawn once in the first draws.
- When rows have left, a refill draw with its own label gives each of its
  units back exactly the rows it lacks against its share in each class. Its
  pool is the unit's present candidate lines less those that a row already
  holds, and its rows take new numbers, so no number is used twice.
- A survivor gets a new test, or is proved equivalent with its proof named in
  the ``waiver`` column, or is waived there with its reason. At most two rows
  are waived.
- The catching test is a name in the unit, top-level or recovery test list,
  which runs the first line of that name, or a name and seed
  (``retrain/124``), which runs that line. A line without its own file lists
  runs on its list's testbench.

A row keeps the line number of its draw. The runner takes the file as it was
drawn from the commit that added the row (or from the newest earlier version
that still holds the old text on that line), matches its lines against the
current file and changes the line that the drawn one became. Edits elsewhere in
a file therefore neither drop a row nor move it onto another line with the same
text, which is common in state machines. A row whose line was itself edited is
gone.

Equivalence proofs
------------------

An equivalent row stands on a formal proof in ``dv/mutants/proof/``, named
after the row (``m07_name.sby``). The runner runs it with SymbiYosys whenever
the row's test passes, in the row's copy, where ``rtl/`` holds the changed
line and ``gold/`` the unchanged RTL. The row counts as equivalent only while
the proof passes, and only when the proof covers every shipped build. No row
of the Bataan-LT table needs a proof, and none is waived.

Shares
------

A unit is drawn once its RTL is committed, has real logic and is lint clean.
The shares follow the lines of logic of each unit. The register block is held
to five rows because most of its lines repeat one address-decode pattern, and
the request engine and responder get three rows each, close to the
supervisor's share.

==============================  =======  ====  =====  ===========
unit                            control  data  total  draw
==============================  =======  ====  =====  ===========
deframer                        2        2     4      1
framer and crossing             2        2     4      1, refill-1
request engine                  2        1     3      4
responder                       1        2     3      4
supervisor                      2        1     3      5
registers                       2        3     5      5, refill-1
eye monitor                     2        2     4      2
hill climber                    2        2     4      3
total                           15       15    30
==============================  =======  ====  =====  ===========

Refill-1 replaced M01 (framer, control) and M23 and M27 (registers,
control). Their lines went when the stalled-frame counter of the bundle
launch and the eye owner states that nothing read were removed from the
design. Its units hold neither the hill climber nor the responder, so it drew
no line in them.

Results
-------

The whole table was run with ``make mutants`` on the RTL with the responder's
fallback, the climber's marked settings and the register split. Every row
still found its line, and the runner followed the lines that moved.

====  ==========  =========================  =======  =======================  ==========
id    unit        line (as drawn)            class    test                     result
====  ==========  =========================  =======  =======================  ==========
M02   framer      blt_bundle_capture.v:62    control  hs_case                  killed
M03   deframer    blt_deframer.v:301         control  deframer                 killed
M04   deframer    blt_deframer.v:355         control  deframer                 killed
M05   framer      blt_bundle_capture.v:88    data     hs_case                  killed
M06   framer      blt_bundle_capture.v:125   data     hs_case                  killed
M07   deframer    blt_deframer.v:263         data     deframer                 killed
M08   deframer    blt_deframer.v:135         data     deframer                 killed
M09   eye         blt_eye_search.v:125       data     eye                      killed
M10   eye         blt_adder_tree.v:83        data     eye                      killed
M11   eye         blt_eye_monitor.v:195      control  eye                      killed
M12   eye         blt_eye_monitor.v:183      control  eye                      killed
M13   climber     blt_hill_climber.v:512     control  climber                  killed
M14   climber     blt_hill_climber.v:531     data     climber                  killed
M15   climber     blt_hill_climber.v:453     control  climber                  killed
M16   climber     blt_hill_climber.v:372     data     climber                  killed
M17   req_engine  blt_req_engine.v:287       control  engine_fail_in_training  killed
M18   req_engine  blt_req_engine.v:257       control  restart_causes           killed
M19   responder   blt_responder.v:44         control  hs_case                  killed
M20   req_engine  blt_req_engine.v:309       data     hs_case                  killed
M21   responder   blt_responder.v:122        data     hs_case                  killed
M22   responder   blt_responder.v:142        data     offset_sweep             killed
M24   registers   blt_regs_status.v:120      data     reg_access/12            killed
M25   supervisor  blt_supervisor.v:291       control  silent_partner           killed
M26   supervisor  blt_supervisor.v:338       control  restart_causes           killed
M28   registers   blt_regs_config.v:444      data     crc_handshake            killed
M29   registers   blt_regs_status.v:119      data     reg_access/12            killed
M30   supervisor  blt_supervisor.v:333       data     handover                 killed
M31   registers   blt_regs_config.v:634      control  handover                 killed
M32   registers   blt_regs_config.v:205      control  crc_handshake            killed
M33   framer      blt_framer.v:55            control  hs_case                  killed
====  ==========  =========================  =======  =======================  ==========

All 30 rows are killed. None is proved equivalent or waived.

- M31 holds the START strobe of CTRL low, so ``handover`` never leaves idle.
- M32 holds PREADY low, which the register checker reports at once.
- M33 keeps the framer from starting a frame, which the framer checker
  reports.

Bataan-EQ
---------

Bataan-EQ has its own table of deliberate test bugs,
``dv/mutants/beq_mutants.tsv``, drawn over its units with the same
operators and rules. Like the Bataan-LT rows, every fault is applied only to
a copy of the RTL under ``build/beq/mutants/`` and never to the product.
``make mutants-beq`` generates the cases and runs the table against the unit
and top-level test lists of the block. CI runs the table as one job of its
pool (``mutants-beq-table``), after the cases have been written.

Draws
~~~~~

The first draw gave 30 rows, E01 to E30, over the datapath, the output
select and the registers. E19 and E21 did not build and left the table, and
refill-1 added E31 and E32 in the same units. When the registers and the DFE
took the adaptation in, the lines of E01, E08, E09 and E14 were gone, and
refill-2 drew E33 to E36 in the same units.

The new coefficient formats (taps of 1/256, L and P in quarter y LSBs) and
the limits in force, which are now flops loaded from their shadows at the
commit, removed the line of E33. It left the table with ``draw.py --drop-gone``,
and refill-3 drew E37 in its place, a data row of the registers. Every other
row still finds its line, and the runner follows the lines that moved.

The second draw added ten rows, E38 to E47, over the units that the first one
did not reach: the adaptation, the monitor and the coefficient registers.
The coefficient registers were drawn as the ``coef`` unit and left the
``regs`` unit at this draw, and no line that a row already held was offered.
Their shares give five control and five data rows, weighted by the lines of
logic of each unit.

The MLSD now forms its branch distance in quarter y LSBs from targets that
are no longer rounded, which removed the line of E10 (the sign of the rounded
difference). Refill-4 drew E48, a data row of the MLSD, in its place.

The adaptation was then split into ``beq_adapt`` and the units of one
coefficient's integrator (``beq_adapt_integ``), its next state
(``beq_adapt_update``), its limit rooms (``beq_adapt_room``) and the residual
sum of c(+1) (``beq_adapt_residual``). The adaptation unit of the table takes
all five files. The line of E41, a copy of the h1 mask bit for the choice of
the c(+1) step, went with the next value of the mask, and the line of E45, the
carry out of the integrator's fraction, became an output of
``beq_adapt_update`` and was rewritten. Both rows left the table, and
refill-5 drew E49 (control) and E50 (data) from the five files. The rows of
the registers and the coefficient registers (E34, E35, E37, E38 and E47) kept
their lines through the new write strobes and the removed mask ports, and the
runner follows them.

E06 changed ``LANES < 16`` in the build option check of the DFE to
``LANES <= 16``, so the changed DFE does not elaborate in the 16-lane build,
which is shipped. It left the table, and refill-6 drew E51, a data row of the
DFE, in its place.

==============================  =======  ====  =====  ==========================
unit                            control  data  total  draw
==============================  =======  ====  =====  ==========================
FFE and adder tree              2        4     6      1, refill-1
DFE and prefix                  3        4     7      1, refill-2, refill-6
MLSD, branch and ACS            3        5     8      1, refill-1, refill-4
output select                   4        1     5      1
registers and top               3        1     4      1, refill-2, refill-3
adaptation                      2        3     5      2, refill-5
monitor                         2        1     3      2
coefficient registers           1        1     2      2
total                           20       20    40
==============================  =======  ====  =====  ==========================

Results
~~~~~~~

The whole table was run with ``make mutants-beq-table``, after ``make
beq-cases``, on the RTL with the quarter-LSB branch distance of the MLSD, the
split adaptation with the held-h1 and lane-0 rules and the commit clamp, and
the register write strobes from the setup decode. With ``JOBS=3`` the whole
table, baselines and proofs included, took 40 s.

====  =======  ==========================  =======  ===============  ==========
id    unit     line (as drawn)             class    test             result
====  =======  ==========================  =======  ===============  ==========
E02   regs     beq_top.v:54                control  agree_ch07       waived
E03   ffe      beq_ffe.v:181               data     beq_ffe          killed
E04   mlsd     beq_acs.v:80                data     beq_mlsd         equivalent
E05   mlsd     beq_mlsd.v:130              data     beq_mlsd         killed
E07   ffe      beq_ffe.v:69                control  beq_ffe          killed
E11   dfe      beq_dfe.v:126               data     beq_dfe          killed
E12   dfe      beq_dfe.v:186               data     beq_dfe          killed
E13   ffe      beq_ffe.v:86                data     beq_ffe          killed
E15   mlsd     beq_mlsd.v:244              data     beq_mlsd         killed
E16   ffe      beq_adder_tree.v:75         data     beq_ffe          killed
E17   mlsd     beq_mlsd.v:242              data     beq_mlsd         killed
E18   out      beq_out.v:59                control  mode_switch      killed
E20   out      beq_out.v:150               data     mode_switch      killed
E22   dfe      beq_dfe.v:129               data     beq_dfe          killed
E23   dfe      beq_dfe.v:141               control  beq_dfe          killed
E24   out      beq_out.v:134               control  agree_ch01/201   killed
E25   out      beq_out.v:75                control  mode_switch      killed
E26   mlsd     beq_mlsd.v:63               control  beq_mlsd         killed
E27   out      beq_out.v:114               control  mode_switch      killed
E28   ffe      beq_adder_tree.v:74         control  beq_ffe          killed
E29   dfe      beq_dfe.v:193               control  beq_dfe          killed
E30   mlsd     beq_mlsd.v:185              control  beq_mlsd         equivalent
E31   mlsd     beq_mlsd.v:227              control  beq_mlsd         killed
E32   ffe      beq_ffe.v:72                data     beq_ffe          killed
E34   regs     beq_regs.v:150              control  reg_adapt_reset  killed
E35   regs     beq_regs.v:308              control  reg_adapt_reset  killed
E36   dfe      beq_dfe.v:264               control  beq_dfe          killed
E37   regs     beq_regs.v:435              data     reg_adapt_reset  killed
E38   coef     beq_regs_coef.v:155         data     adapt_commit     equivalent
E39   monitor  beq_monitor.v:326           control  beq_monitor      killed
E40   monitor  beq_monitor.v:302           control  beq_monitor      killed
E42   adapt    beq_adapt.v:324             data     beq_adapt        killed
E43   adapt    beq_adapt.v:334             data     beq_adapt        killed
E44   monitor  beq_monitor.v:143           data     beq_monitor      killed
E46   adapt    beq_adapt.v:609             control  beq_adapt        killed
E47   coef     beq_regs_coef.v:197         control  adapt_limits     killed
E48   mlsd     beq_acs.v:91                data     beq_mlsd         killed
E49   adapt    beq_adapt.v:220             control  beq_adapt        waived
E50   adapt    beq_adapt_residual.v:143    data     beq_adapt        killed
E51   dfe      beq_dfe.v:259               data     beq_dfe          killed
====  =======  ==========================  =======  ===============  ==========

The run ends with 35 rows killed, three proved equivalent and two waived (E02
and E49), the most that the rules allow. The first run of this table had E49
as the only survivor. It is no test gap, because no output can change, and
it is waived with that reason. The proofs took 11 s (E04), 11 s and 25 s
(the two tasks of E30) and 5 s (E38).

- E24 stops the data valid of the build without the MLSD. Its test is a line
  of that build, because ``mode_switch`` runs the default build.
- E47 loads the limits in force at a commit only when no limit was written.
  It survived ``adapt_commit``, which writes no limit, and is caught by
  ``adapt_limits``, which writes limits and commits them.
- E04 sets the ``no_later`` bits for j <= p, which the select never reads. The
  proof covers the ACS step at every position of a window.
- E38 sets the mask bit of the main tap, which the adaptation never reads
  because the main tap is never adapted. The proof compares the changed and
  the unchanged coefficient registers at FFE_POST = 5, the value of every
  shipped build, from reset on every output but that bit. It checks in the
  adaptation, elaborated at 112 and at 16 lanes, that no cell reads it. The
  top level routes the mask only to the adaptation.
- E02 only refuses to elaborate FFE_POST = 8, a legal build that is not
  shipped. A build error is not a kill, so it is waived.
- E49 loads the tail of the previous word also when the next word's phase
  is FFE_POST. Only the first group's sampled lanes at phases below FFE_POST
  read the tail, and before every such word both copies load it at the edge
  just before (a valid word at the phase below, or zeros at an invalid word).
  The extra load is overwritten before any read, so no output changes, but
  the row is waived rather than proved.
- E30 starts every window with all metrics at -1 instead of 0. The proof
  goes by induction over the window. Its offset task shows that one ACS
  step, at every position of a window, maps two metric vectors that differ
  by the same constant in every state (modulo 1,024) to two that again
  differ by that constant, with the same decisions. Its spread task shows
  that a vector within 255 of its smallest member maps to another such
  vector, so the modular compares stay an order along the window. Both
  tasks cut the squares, after the two copies' distance registers are
  merged, so they hold for any 8-bit branch metric. The start of a window
  (every metric 0 or every metric -1) is such a pair with the constant -1.
  The final state selection compares the same modular differences as a
  step, which the common offset leaves unchanged, so every decision is the
  same. That last step is read from the RTL, not proved. Each task is a
  bounded run of depth 3, which covers every input of a step because the
  step has no feedback.

The proofs run with SymbiYosys in the row's copy, where ``rtl/`` holds the
changed line and ``gold/`` the unchanged RTL. The miters of E04 and E38
let synthesis merge the identical logic of both copies before the proof.
