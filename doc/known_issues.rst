Known issues
============

Every failing test, missed target, open weakness and check not yet run is
listed here with its reason. A test marked ``xfail`` in a test list runs in
``make test`` and is reported, but does not fail the run.

Open design issues
------------------

- The hill climber keeps four marked settings, fewer than MAX_RESTARTS. A
  climb that meets a fifth lock-breaking setting replaces the oldest mark,
  and that setting can be requested again after a later restart (design
  review R4-5).
- A lock loss that the partner causes during one of our moves, for example
  by its own transmit reset, still marks the setting of the move, although
  it held lock. That setting is then left out for the rest of the training
  (design review R4-7).
- Layout (``make pnr``) adds 152 hold buffers, against 4,390 before the port
  budget of ``doc/interface.rst`` ("Port timing"), and the block has 17,488
  cells instead of 21,732. Port delays of 0 took the flops outside the block
  as clocked by the ideal edge, while the registers behind the ports see the
  clock 60 to 180 ps later through the tree; the budget puts those flops
  behind a tree of the same kind. No hold violation is left to repair: the
  152 buffers pad ``ser_tx_sym`` and ``drv_load``, whose hold at the fast
  corner is narrow. The budget is a requirement on the integration, and the
  narrowest margin is 7 ps of hold on the receive inputs at the fast corner,
  so a partner that launches at the root of the clock needs delay outside
  the block. One constraint file serves both corners, so the inputs take
  their slow-corner minimum delay and the outputs their fast-corner one. The
  other corner of each is timed by a second pass of the sign-off script that
  hold repair does not see: a miss there stops ``make pnr`` instead of being
  repaired. A trial with the smaller value at both corners (the inputs'
  fast-corner values, and -200 and -170 ps on the outputs) kept 3,023 hold
  buffers.

Missed targets
--------------

- CI aims at half an hour and took 35 minutes in its last run of
  ``.ci/run``. The edge search at n = 20 (10.5 minutes in one simulation)
  and ``make coverage`` (12.5 minutes) are the longest parts.

Checks not yet run
------------------

- The equivalence check of the routed netlist runs with both clocks, so it
  does not look for pulses on clocks and resets or at the domain crossings.
  The crossings are covered by their timing constraints and the simulations.
- Only the router's own DRC runs in ``make pnr``. The stock flow's KLayout
  DRC and its LVS have not been run on the layout.
- The netlists run one top-level test (``hs_case`` with the presets) and the
  reset test from an unknown state, without timing. No gate-level simulation
  with delays has been run.
