Known issues
============

Every failing test, missed target, open weakness and check not yet run is
listed here with its reason. A test marked ``xfail`` in a test list runs in
``make test`` and is reported, but does not fail the run.

Open design issues
------------------

- Two parts whose presets break frame lock in both directions at once cannot
  recover. Each side's blind preset request needs the other side's receiver,
  which is the broken one. A responder that loads its own recovery preset
  after a lock-caused restart without any good frame would break the
  deadlock, but it changes the protocol and is not built (design review
  R3-2).
- Only presets are marked as lock-breaking. A coordinate-descent step that
  reaches a partner setting which breaks our frame lock is taken again after
  every restart, so training can restart until it fails. The recovery test
  keeps its blocked setting out of reach of the climb to stay on its subject.
  Marking the offending tap direction would close this and is not built.
- With a minimum input delay of 0 the first register behind ``afe_dec``
  misses hold by 19 ps with ideal clocks after synthesis. Hold is repaired in
  layout, which has not been run.

Checks not yet run
------------------

- ``make pnr`` (place and route at both corners), the equivalence check of
  the routed netlist, and the gate-level test from an unknown start state.
  These are release checks and have not been run.
- Line and branch coverage (``make coverage``) and the formal proofs are not
  part of CI yet.
