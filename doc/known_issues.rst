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
- Hold repair in layout adds 4,390 buffers, most of them behind the input
  ports. The minimum input delay of 0 is taken
  from the ideal clock edge, while the registers behind the ports see the
  clock about 100 ps later through the clock tree. A port budget that names
  the clock latency of the receiving side would save most of them.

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
