============
Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a probe or by reading, with its reason. Work may land with
them; a release may not.

Failing tests
=============

None: every test in ``make test`` passes, and ``KNOWN_FAILING`` is empty.

Not built or not run
====================

* The per-landing targets ``coverage``, ``formal`` and ``mutants`` are not in
  the flow yet. Line and branch coverage has not been measured, no SymbiYosys
  proof has been run, and the ledger's conservation is checked only by its
  concurrent assertion and the tests.
* Place and route covers the small build only. The default build, about
  322,000 cells, is past what one layout here takes in reasonable time, so
  ``make pnr`` lays out the small build whole (about 128,000 cells and 74
  RAM macros) from the same config and constraints. No unit has been laid
  out at the default parameters, and the default build is synthesized and
  timed by ``make synth`` alone.
* The small build misses 1,876 ps by 8 ps in the synthesis estimate
  (``make synth-small`` fails), while its routed layout meets the clock at
  both corners. ``make pnr`` reports the estimate and lets the layout's
  timing decide.
* ``make gls`` runs one top-level test (``fronthaul_path_small``) on the
  synthesized netlist of the small build. The routed netlist is proved equal
  to the RTL but not simulated.
* ``make synth`` of the default build meets 1,876 ps only by the synthesis
  tool's layout estimate (+3 ps); timed with ideal clocks the same netlist
  shows -856 ps, and the worst estimated path is a 32-bit frame subtract in the
  predictor's report store. The reset net is timed as ideal before layout.
  Synthesis does not time hold.
* ``deadline_miss`` and ``miss_backlog`` run on the default build only. The
  specification's lower bound of a build does not exceed the minimum strobe
  spacing, so no test can force a miss from the specification alone. The tests
  accept the miss or the build from the list's ``MISS`` flag, as an open
  strobe, and fail if the case they need did not happen.
* ``ledger_slot_credit`` runs on the default build only, because the small
  build has one slot per frame.
* CI runs the tests in the simulator only. Under Verilator with random start
  values, ``make vtest`` was run for the unit tests by their designers and, at
  the top level, for ``fronthaul_path``, ``fronthaul_path_small``,
  ``reset`` and ``reset_pulse_small``, which pass; the other top-level tests were not run under
  Verilator in this landing.

Weaknesses
==========

* The packer's pinned placement takes up to about 3,650 cycles in a frame where
  every item collides, against the architecture's 530-cycle budget; the build
  stays under ``BUILD_BOUND``. The fill takes two cycles per fragment.
* The predictor rebuilds its slot-start table after every switch grant, which
  is every build: 129 cycles in the default build before the drain.
* The register unit's Alloc-ID copy visits all entries whenever any entry is
  dirty, so one table write costs about 512 cycles at the next switch.
* A counter readout has no time-out: if the owning unit never answered, the
  APB access would hang. Every owner answers within 64 cycles by design.
* The time base trusts the ingest's and predictor's ready levels from the
  fourth cycle after a hold rises, a timing contract between units that a
  checker watches.
* The ledger's list-end closure path and its fallback when all six build
  contexts are in use are never exercised by the tests.
* The ledger needs ``outcome_valid`` at least 5 cycles before a flush and 6
  before a build start; the time base meets this with about one cycle to
  spare.
* The ANSI port lists of most units write field widths as literals
  (``[15:0]``, ``[4:0]``), because the shared definitions are included in the
  module body and their names are not visible in the port list; the module
  bodies use the names.
