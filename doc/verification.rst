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
simulations sharing the machine.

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
