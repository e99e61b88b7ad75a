============
Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by a probe or by reading, with its reason. Work may land with
them; a release may not carry data corruption, a hang or a missing feature.

Failing tests
=============

* ``ledger_no_context`` (ledger unit test, in ``KNOWN_FAILING``). A build that
  finds all six build contexts of the ledger in use keeps none of its
  scheduled bytes, so the conservation and context assertions fire. At the
  top level at most four contexts are in use at once (the argument is in the
  ledger section of the microarchitecture note), so the block cannot reach
  this case. A lossless rule for it would need a specification change.

* ``wavelength_efficiency`` (in ``KNOWN_FAILING``) misses the upstream
  efficiency target on the four-wavelength default build (see Missed targets).

Surviving mutants
=================

The mutant table holds 42 deliberate test bugs. The first 30 were drawn across
the ten units, and 12 more (``m31`` to ``m42``) were drawn from the lines
changed for the four wavelengths.

* ``m01`` to ``m30``: ``make mutants`` kills 26, and ``make mutant-proofs``
  proves two survivors equivalent to the design by k-induction (``m20``,
  packer head, and ``m14``, ledger exposure, whose proof rests on two
  guarantees of the ledger control that are proved on the whole ledger at
  ``FH_ALLOCS`` 4, ``MAX_SPLITS`` 4, ``CONTEXTS`` 2 and ``QUEUE_DEPTH`` 4,
  not at the default sizes). Two survivors are waived in the table with their
  reasons (``m28`` and ``m30``, both in the statistics unit and observable only
  in timing within the specification's bound or outside the readout
  handshake).
* ``m31`` to ``m42``: the unit tests kill 9. ``m35`` (packer blackout, a
  maximum of two equal words) is proved equivalent by k-induction, and
  ``m38`` (DBA, lowest wavelength of an empty set) by the equivalence passes
  of ``make mutant-proofs``. ``m37`` is the one survivor left open.

One is reported as a known survivor:

* ``m37`` (DBA walk, used bit of a wavelength above the last one stuck at 1)
  is dead code in a four-wavelength build, which is the build of its test
  (``dba_default``). In builds with fewer wavelengths we expect it to be
  equivalent, because the capacity of such a wavelength is loaded as 0 and
  changes only on a grant on it, and the preparation masks every entry's
  wavelength into range. The fault is live in ``dba_one``, ``dba_small`` and
  ``dba_tiny`` (one and two wavelengths), and it survived all three. The
  argument needs an invariant on the contents of the state RAM, which no
  proof covers yet.

Not built or not run
====================

* The default build, about 390,000 cells, is past what one layout here takes
  in reasonable time, so it is synthesized and timed by ``make synth`` alone.
  ``make pnr`` lays out the small four-wavelength build whole and the
  predictor, ledger, splitter and packer alone at default parameters, from the
  same config and constraints. The other six units are laid out only inside
  the small four-wavelength build. A unit laid out alone is timed against the
  port delays of the constraints, not against its neighbours' real paths.
* ``make gls`` runs one top-level test (``wavelength_moves_small4``, 16
  moves over 17 frames) on the synthesized netlist of the small
  four-wavelength build. The routed netlists are proved equal to the RTL but
  not simulated. The small build runs ``fronthaul_path_small`` at gate level
  only when named (``make gls-small``), and the default build does not run
  at gate level.
* The formal proofs of the ledger, the packer and the emitter are bounded (the
  note on formal proofs gives each depth and what it reaches). Ledger
  conservation reaches 8 cycles in CI, which includes a list sent but not an
  outcome credited and regranted, the first of which needs 17 cycles. The
  packer's bound of 23 cycles covers the first records of the first build. A
  full list needs 22 cycles at four records, and the first record of a second
  build 39. The deeper runs of ``make formal-deep`` did not get that far in
  the time tried. Only the FIFO, the register slice and the two ledger
  control guarantees are proved unbounded.
* The packer's wavelength proof (``packer.wavelengths``) checks the blackout
  only where the list chosen for the previous frame is that frame's own build
  or a repeat, and ``assert_blackout_from_choice`` only the first of these.
  Empty records are left to ``assert_blackout_kept``, which compares against
  the packer's own blackout ends. Within the proof's bound a blackout drop is
  reached, but a pinned record of a moving ONU placed after its blackout
  first comes at cycle 29.
* ``deadline_miss`` and ``miss_backlog`` run on the default build only. The
  specification's lower bound of a build does not exceed the minimum strobe
  spacing, so no test can force a miss from the specification alone. The tests
  accept the miss or the build from the list's ``MISS`` flag, as an open
  strobe, and fail if the case they need did not happen.
* ``ledger_slot_credit`` runs on the default build only, because the small
  build has one slot per frame.
* The cover point of a commit with eight predicted frames in flight needs a
  lookahead of 8, so only the default build hits it.
* The ledger queue's storage write depends on the head's pop when the
  storage is full. No queue path is among the 50 worst endpoints of the whole
  block by ideal clocks. Synthesized alone with the balanced goal, the ledger
  shows its queue storage 227.9 ps short with ideal clocks, on paths from the
  port ``cfg_fh_flush``, behind its regrant paths.
* CI time on two cores has not been measured. On the 8-core machine, shared
  with layout runs, ``.ci/run`` took 53 minutes (lint, test and elab 10,
  coverage 24, formal 4, mutants and their proofs 15); the four-wavelength
  tests roughly doubled the coverage step. On two cores the run may come
  close to the two hours CI allows.
* ``random_long`` and ``wavelength_random_moves_long`` run only by name,
  outside CI.

Missed targets and budgets
==========================

* The packer's pinned placement takes one cycle per item plus one per item it
  pops, up to about 1,022 cycles for 512 items when every item pops the one
  before it (1,496 with ``CACHE_DEPTH=2``), against the architecture's
  530-cycle budget. The splitter needs about 1,018 cycles from the first slot
  to its end beat for 512 slots, against a 530-cycle merge budget. The
  worst-case build measured at the top level is 6,653 cycles with every ONU on
  one wavelength and 6,014 with the ONUs spread over four, well inside
  ``BUILD_BOUND``, and the record deadline is met.

* The upstream efficiency target is missed on the four-wavelength default
  build. With 32 fronthaul entries split eight ways, every other Alloc-ID
  backlogged with 8 assured words, and the ONUs spread over four wavelengths,
  the lists reach ``MAX_RECORDS`` in three of the six measured frames, because
  four timelines have four times the gaps, every backlogged Alloc-ID takes an
  assured and a class grant, and the 1,024 records are shared by the
  wavelengths. The fill then stops in the last group of the rotation. In
  ``wavelength_efficiency`` (seed 1) the worst frame grants 95.67% against
  97%, and its worst wavelength 82.93%; the block's lists match the model's
  word for word. With one wavelength the same test reaches 99.06%
  (``upstream_efficiency``), and on four wavelengths with no assured words,
  where each backlogged Alloc-ID takes one list item, 99.97% with no frame at
  the cap (``wavelength_efficiency_unassured``). Meeting it with assured words
  would take fewer records per granted
  Alloc-ID, for example one list item per Alloc-ID and build, which changes
  the list order of the specification.

Weaknesses
==========

* A strobe that follows a strobe at which a list was still owed is open: its
  build may have been discarded for want of a buffer, which the ports do not
  show. The scoreboard then takes an on-time list, a missed one or no list at
  all from the block, and the first-beat bound is not checked for it. Tests
  that stream long lists (ready half the time) have many such strobes.
* The tuning invariant counts a move's gap from the ONU's bursts and tuning
  in the frame before the move only, which is what the specification's
  blackout guarantees. A move after a gap of more than eight frames without a
  list, or after a resync, is not checked. The ONU model checks a wavelength
  change only against a burst in the frame before.
* The model latches the load report when it runs a build, which is at the
  build's start, while the block latches it at the build's end. The
  testbench reads the load report only after the builds have settled, and a
  test that reads it during a build will see a mismatch.

* Three RTL files are past the 600-line guide: ``dsc_dba`` (917 lines),
  ``dsc_regs`` (about 860) and ``dsc_regs_config`` (about 715). About half of
  each is port lists, declarations and reset values; they have not been split
  further.

* ``make synth`` of the four-wavelength default build meets 1,876 ps by the
  layout estimate with 3 ps to spare, as synthesis trades spare time for
  area. A build for speed would keep about 531 ps by the tool's own guess.
  The four latest register paths by the estimate, each within 11 ps of the
  clock, are adders that it chose to keep small: the packer's spill sum
  (``pinned.head_index_reg`` to ``pinned.spill.head_over_sum_reg``), the time
  base's time-of-day low half (``u_frame.tod_reg`` to ``tod_low_reg``) and
  the regrant subtraction (``active_fh_regrant_bound_reg`` of the register
  unit to the ledger's ``account[k].backlog_reg``). With ideal clocks the
  same netlist shows -365.6 ps. The worst path is in the statistics'
  used-word bank, where ``p2_match_previous_reg`` selects the forwarded low
  half of every lane through 131 loads ahead of the 32-bit add into
  ``p3_low_reg``. The ledger's own-flush counts (``flushed_own_reg``,
  -297 ps) and the time base's 16x16 partial products (-289 ps) follow.
* The ledger laid out alone at default parameters meets the slow corner by
  26.2 ps, on paths from the input port ``cfg_fh_regrant_bound`` through the
  split subtraction against ``backlog_reg`` and the ``under_bound`` select
  (24 loads) into ``account[k].regrant_reg``. Hold buffers make up about
  780 ps of the worst one, at the port and at the D pin, which
  ``build_start`` also reaches from a port. The constraints' 5% minimum input
  delay counts from the ideal clock edge, while the capturing registers sit
  about 320 ps down the clock tree, so layout pads every short path from a
  port. In the whole block the bound comes from the register unit's active
  copy on the same tree. A registered copy of the bound inside the ledger
  would take the port off these paths. With 20 ps of setup kept in hand
  through repair, the same RTL missed by 22.3 ps, and 60 ps are kept since.
* These nets of the synthesized default build have the most loads, counted
  through the buffer trees of synthesis. Layout builds the trees again.

  ====================================================  =========  ===============
  RTL signal                                            unit       loads
  ====================================================  =========  ===============
  ``switch_apply_reg``, gated with the reset            registers  6,252 and 6,250
  decode of ``apb_state_reg`` and ``commit_frame_reg``  registers  2,047
  ``build_start_reg``, gated with the reset             time base  771 and 681
  ``running_reg``                                       time base  612
  decode of ``older_reg`` in ``u_builds``, six gates    ledger     666 to 864 each
  ``u_exposure.x1_tag_reg[0]`` and ``[1]``              ledger     528 and 317
  ``u_builds.pick_exposure_reg[2]``                     ledger     402
  ``build_done_reg``, gated with the reset              packer     432
  ``u_adv.parse_valid_reg``                             ingest     324
  ====================================================  =========  ===============
* The ledger alone, synthesized with the speed goal, keeps 141 ps with ideal
  clocks (259 ps before the report handshake) and 968 ps by the layout
  estimate (942 ps before). Its worst path is the exposure's tag match,
  which the handshake did not change, where one inverter drives 23 loads
  with a slew of 1.5 ns. The emitter alone keeps 701 ps with ideal clocks.
* The packer synthesized alone (``make synth-dsc_packer``) keeps 267 ps by
  the layout estimate and 90.4 ps with ideal clocks (264 ps and 127.6 ps
  before the spill copies). Its latest register path by the estimate is the
  spill sum, which now starts at the head's entry copy
  (``pinned.spill.head_spill_reg`` to ``head_over_sum_reg``). With ideal
  clocks the worst endpoints are the cache's ``cache_fixed_start_reg``, reached
  from the port ``cfg_fh_fixed_words`` through the start plus fixed-words add.
  In the whole block that input comes from the register unit's active copy.
* ``build_done_reg`` of the packer still reaches the statistics' load
  latches through one gate with the reset (432 loads in the default build).
  The latches sit in the statistics unit, and a cut needs a copy per
  wavelength on both sides of that interface, so it has not been made.
* The packer's spill entry copies and the fragment marks, cleared one cycle
  after the fill start, rest on invariants that the packer checker asserts
  in simulation. The packer's bounded proof does not assert them.
* Register copies made to cut fan-out carry a ``keep`` attribute. A synthesis
  run that ignores it joins them again.
* Several RAM users drive macro address pins straight from multiplexers (the
  DBA state RAM, the packer's stack RAM, the ledger's tag RAM with 24 tiles),
  which leaves high slew before layout. Layout buffers them; registering the
  addresses would cost a cycle of latency.
* The DBA sizes its list regions from the entry counts of the preparation
  walk. They hold only while the Alloc-ID table and the ONU table stay as that
  walk read them until the list ends, which the commit switch guarantees. The
  checker asserts that no region write passes its region.
* ``load_unserved`` leaves the DBA through a 32-bit adder from two registers,
  so the path into the statistics' latch holds one add.
* The DBA synthesized alone meets the clock by the layout estimate with 0 ps
  to spare. With ideal clocks it shows -145 ps on the deficit multiplier's
  16x16 partial product, whose weight inputs fan out to 23 loads (-138 ps
  before the wavelength change), and -36 ps on the preparation walk's demand
  sums, which synthesis built as ripple adders.
* The FIFO's head is read through a multiplexer, and consumers pop in the
  cycle they compare heads. This sits behind the splitter's and the packer's
  worst paths.
* The register unit's zero-wait-state read decodes the APB address straight
  into ``PRDATA``. The specification allows no wait state there, so the
  decode cannot move behind a register.
* A counter readout has no time-out: if the owning unit never answered, the
  APB access would hang. Every owner answers within 64 cycles by design.
* The time base trusts the ingest's and predictor's ready levels from the
  fourth cycle after a hold rises, a timing contract between units that a
  checker watches.
* The ledger needs ``outcome_valid`` at least 5 cycles before a flush and 6
  before a build start; the time base meets this with about one cycle to
  spare. Three ledger behaviours found by the proofs lie outside this
  contract: scheduled bytes pulsed in the ``build_done`` cycle are not
  counted, a list sent twice for one strobe lets a second outcome for one tag
  be credited against the newer exposure, and a generation flush in a
  ``build_start`` cycle drops a list move held over that cycle. The ledger
  itself still behaves so. The packer, the emitter and the register unit with
  the time base never drive these cases, and every simulation asserts it
  (``assert_scheduled_inside_build`` in the packer checker,
  ``assert_list_for_strobe`` in the emitter checker and
  ``assert_flush_apart_from_start`` in the ledger checker).
* The two queue entries that the ledger keeps for strobes and stops rest on
  an argument (strobe spacing, and the head's service time with the status
  stream held from each strobe), not on a proof. The bound checker asserts in
  every simulation that no event is lost.
* The ledger still has one adder per entry for the own-flush counts, the
  backlog and the released exposure (160 adders of 18 bits).
* The quiet-window copy in the packer, and the order of every pair of windows
  by wavelength and start, lag the configuration by one cycle. Pinned items
  reach the packer many cycles after a switch, so this is safe, but nothing
  checks it.
* The packer counts a build as started once its ``build_start`` is at least
  in the cycle of a list choice, while the specification counts it from its
  switch request, a cycle or more earlier. An empty-record choice for frame X
  that the emitter made between the switch request of the build of X + 1 and
  the cycle before its ``build_start`` would take ``END`` as X's blackout end
  instead of 0. The emitter chooses at the strobe or at the deadline, and no
  test puts a choice in that window.
* ``move_after_repeat`` needs a deadline miss, which the specification cannot
  force (see ``deadline_miss``). It runs an open strobe after a full bank over
  every slot and fails if the block did not miss.
* The move cases check the blackout and the tuning gap at the ONU with their
  own arithmetic on the lists that were sent. The random runs with moves rely
  on the reference model alone for the blackout.
* ``record_deadline`` and ``record_deadline_full`` measure the first full
  frame after a strobe; with a large random deadline the strobe can come while
  the previous build still runs, and the measured time then includes that
  wait. Both pass on their seeds.
