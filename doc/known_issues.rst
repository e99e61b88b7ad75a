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
  maximum of two equal words) and ``m37`` (DBA walk, used bit of a wavelength
  above the last one stuck at 1) are proved equivalent by k-induction, and
  ``m38`` (DBA, lowest wavelength of an empty set) by the equivalence passes
  of ``make mutant-proofs``. The proof of ``m37`` rests on a guarantee that
  the capacity of every wavelength above the last one stays 0, proved by
  k-induction on the whole DBA at 4 ONUs, 8 Alloc-IDs and 1 and 2
  wavelengths, not at the default sizes. The fault is dead code with four
  wavelengths.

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
  the time tried. Only the FIFO, the register slice, the two ledger control
  guarantees and the DBA wavelength guarantee are proved unbounded.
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
* The ledger's list steps still wait on ``build_start`` straight from its
  port, and the exposure's add enables (one per slot and entry, 18 bits each)
  follow the control's combinational ``add_valid``. In the synthesis of
  ``make pnr-dsc_ledger`` the ledger's worst path with ideal clocks runs from
  that port through both into ``remaining_reg`` of the exposure and is
  26.8 ps short. Taking ``build_start`` off the wait would need the list
  moves held over both regrant cycles, which has not been done. The wait now
  takes the ledger's copy 0 of ``build_start``, which also serves the build
  tracking, and ``make synth-dsc_ledger`` keeps 32.9 ps on this path with
  ideal clocks. ``make pnr-dsc_ledger`` has not been run again.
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

* Two RTL files are past the 600-line guide: ``dsc_ledger_control`` (879
  lines) and ``dsc_ledger`` (870). About half of each is port lists,
  declarations and reset values. The counter readout of ``dsc_ledger`` is a
  clean cut into a module of its own, which has not been made.

* ``make synth`` of the four-wavelength default build meets 1,876 ps by the
  layout estimate with 3 ps to spare, as synthesis trades spare time for
  area. A build for speed would keep about 531 ps by the tool's own guess.
  The four latest register paths by the estimate, each within 11 ps of the
  clock, are adders that it chose to keep small: the packer's spill sum
  (``pinned.head_index_reg`` to ``pinned.spill.head_over_sum_reg``), the time
  base's time-of-day low half (``u_frame.tod_reg`` to ``tod_low_reg``) and
  the regrant subtraction (``active_fh_regrant_bound_reg`` of the register
  unit to the ledger's ``account[k].backlog_reg``). With ideal clocks the
  same netlist shows -365.6 ps. The worst path of that netlist was in the
  statistics' used-word bank, where ``p2_match_previous_reg`` selected the
  forwarded low half of every lane through 131 loads ahead of the 32-bit add
  into ``p3_low_reg``. The ledger's own-flush counts (``flushed_own_reg``,
  -297 ps) and the time base's 16x16 partial products (-289 ps) follow.
* After the rework of the statistics' counter banks, the advance path's
  stage enables and the predictor's carry adders, ``make synth`` (aim 0.9)
  keeps 198 ps by the layout estimate and shows -94.0 ps with ideal clocks,
  on the time base's partial products (``u_convert.u_check.partial_reg``).
  With ideal clocks the used-word bank's low add keeps 154.4 ps, the
  predictor's carry sum 154.1 ps, and the latest path of these three units
  is a histogram bin add of the statistics (``wait_bytes_reg`` to
  ``histogram_reg``, 43.0 ps). The largest fan-out left in these units is
  ``u_used.init_active_reg`` with 122 loads, off the late paths.
* The statistics, the ingest and the predictor were synthesized alone at
  their default parameters after the rework of the counter banks, the advance
  path's stage enables and the predictor's carry adders. Slack by the layout
  estimate counts against the full period, of which the aim keeps 187 ps
  free.

  .. list-table::
     :header-rows: 1

     * - unit
       - target
       - cells
       - slack by the estimate
       - slack with ideal clocks
       - latest path with ideal clocks
     * - statistics
       - ``make synth-dsc_stats``
       - 15,552
       - 220 ps
       - 166.7 ps
       - ``wait_bytes_reg`` to ``histogram_reg``
     * - ingest
       - ``make synth-dsc_ingest``
       - 3,520
       - 370 ps
       - 391.4 ps
       - ``idle_pending_reg``, the queued idle drops
     * - predictor
       - ``make synth-dsc_predictor``
       - 31,583
       - 206 ps
       - 98.0 ps
       - ``u_carry.add_a_bytes_reg`` to ``u_carry.sum_a_reg``

  The latest paths by the estimate are plain adders that synthesis kept
  small: in the statistics the low-half adds of the used-word bank (33 ps
  over the aim) and the histogram bins (34 ps), and in the predictor the
  carry sums (18 ps over the aim). No select lies in front of these adders.
* The ledger laid out alone at default parameters (``make pnr-dsc_ledger``)
  meets the slow corner by 194.5 ps for setup and 18.9 ps for hold, and the
  fast corner by 827.9 ps and 21.3 ps, since the bound is copied inside the
  ledger and the regrant takes two cycles. Before the rework it met the slow
  corner by 26.2 ps, on paths from the input port ``cfg_fh_regrant_bound``.
  The constraints' 5% minimum input delay counts from the ideal clock edge,
  while the capturing registers sit about 320 ps down the clock tree, so
  layout still pads every short path from a port with hold buffers.
* These nets of the synthesized default build have the most loads, counted
  through the buffer trees of synthesis. Layout builds the trees again.

  ====================================================  =========  ===============
  RTL signal                                            unit       loads
  ====================================================  =========  ===============
  ledger copy of ``build_start``, gated with the reset  time base  579, 457, 454
  ledger copy of ``running``                            time base  583
  packer copy of ``build_start``, gated with the reset  time base  403
  ``build_done_reg``, gated with the reset              packer     432
  ====================================================  =========  ===============

  The three ledger nets of this table before the rework (the release pick
  decode, ``x1_tag_reg`` and ``pick_exposure_reg``) are now registered
  selects. Synthesized alone (``make synth-dsc_ledger``), the ledger's largest
  nets are ``running`` gated with the reset (577 loads), the row write
  enables of the queue storage (about 290 each) and the registered
  ``scheduled_bytes`` bits that feed the six context adders (about 220 each).
  The whole block has not been synthesized again since.
* The ledger alone, synthesized with the speed goal, keeps 141 ps with ideal
  clocks (259 ps before the report handshake) and 968 ps by the layout
  estimate (942 ps before). Its worst path is the exposure's tag match,
  which the handshake did not change, where one inverter drives 23 loads
  with a slew of 1.5 ns. The emitter alone keeps 701 ps with ideal clocks.
  This run predates the registered tag selects of the exposure and has not
  been repeated.
* The time base now gives the ledger and the packer several copies of
  ``running`` and ``build_start``, each handed to a group of loads, and the
  packer gives the statistics one copy of ``build_done`` per wavelength. The
  units synthesized alone give these counts, through the buffer trees. The
  whole block has not been synthesized again with the copies, so the table
  above still holds the figures of the single copies.

  .. list-table::
     :header-rows: 1

     * - net
       - target
       - loads before
       - loads per copy
     * - ledger ``running`` (4 copies)
       - ``make synth-dsc_ledger``
       - 577
       - 144 to 150
     * - packer ``build_start`` (build state, blackout and spill tables,
         9 copies)
       - ``make synth-dsc_packer``
       - 529
       - 223 on the build state's copy, 63 to 153 on the blackout's, 67 to
         108 on the spill table's
     * - statistics ``build_done`` (4 copies)
       - ``make synth-dsc_stats``
       - 420
       - 96 to 135

  The copy that drives the packer's build state still reaches 223 loads,
  mostly the spill unit's head and incoming copies and the occupancy
  counts, which take the build start as it is.

  .. list-table::
     :header-rows: 1

     * - target
       - cells before, after
       - slack by the estimate before, after
       - slack with ideal clocks before, after
     * - ``make synth-dsc_ledger``
       - 128,412, 130,940
       - 188 ps, 188 ps
       - -26.8 ps, 28.9 ps
     * - ``make synth-dsc_packer``
       - 62,803, 63,175
       - 267 ps, 250 ps
       - 90.4 ps, 102.2 ps
     * - ``make synth-dsc_stats``
       - 15,552, 15,585
       - 220 ps, 204 ps
       - 166.7 ps, 187.2 ps

  The ledger's worst endpoint with ideal clocks moves from the exposure's
  ``remaining_reg``, reached from the port ``build_start`` (-26.8 ps), to
  ``account[5].flushed_own_reg`` (28.9 ps), and that ``remaining_reg`` path
  now keeps 32.9 ps. The worst endpoints of the packer (the cache's
  ``cache_fixed_start_reg`` from the port ``cfg_fh_fixed_words``) and of the
  statistics (``histogram_reg``) are the same as before.

  In the ledger synthesized alone no net behind ``build_start`` had more
  than 170 loads before the copies, and its seven copies now serve the build
  tracking and one build context each. The loads of 579, 457 and 454 in the
  whole block are not reproduced by the ledger alone and have not been
  counted again. The blackout tables of the packer clear from four copies of
  their own. The load latches of the statistics keep their reset, because
  the load report is readable from reset. The blackout tables keep theirs,
  ORed into the clear of each group, and whether they need it has not been
  examined.
* The time base's worst paths are the 16x16 partial products of its four
  multipliers, although each operand flop now drives at most 41 loads. In
  ``make synth`` the worst time base endpoint with ideal clocks is -127.8 ps,
  on an inverter that drives 20 loads and is left to layout. By the layout
  estimate the frame engine's multiplier holds the block's latest path, 2.4 ps
  inside the aim, because synthesis builds each array as small as the aim
  allows. Moving part of the array into the operand cycle, such as a recoding
  of the B operand ahead of its flops, would shorten it with no change of
  latency.
* Synthesized alone (``make synth-dsc_timebase``), the time base meets the
  aim by the layout estimate with 188 ps kept free and keeps 43.7 ps with
  ideal clocks, with 28,895 cells. Behind the conversion's partial products
  come 32-bit adds that synthesis keeps as ripple chains: the TOD product less
  Rrem into ``magnitude_reg``, the frame distance from the anchor and the
  multiplier's first carry chunk.
* The packer synthesized alone (``make synth-dsc_packer``) keeps 267 ps by
  the layout estimate and 90.4 ps with ideal clocks (264 ps and 127.6 ps
  before the spill copies). Its latest register path by the estimate is the
  spill sum, which now starts at the head's entry copy
  (``pinned.spill.head_spill_reg`` to ``head_over_sum_reg``). With ideal
  clocks the worst endpoints are the cache's ``cache_fixed_start_reg``, reached
  from the port ``cfg_fh_fixed_words`` through the start plus fixed-words add.
  In the whole block that input comes from the register unit's active copy.
* The packer's spill entry copies and the fragment marks, cleared one cycle
  after the fill start, rest on invariants that the packer checker asserts
  in simulation. The packer's bounded proof does not assert them.
* Register copies made to cut fan-out carry a ``keep`` attribute. A synthesis
  run that ignores it joins them again. The same holds for the parallel sums
  of the statistics' counter banks and the predictor's carry, which are kept
  as nets so that their selects stay behind the adders. Without the
  attribute synthesis shares one adder behind the select again.
* Several RAM users drive macro address pins straight from multiplexers (the
  DBA state RAM, the packer's stack RAM, the ledger's tag RAM with 24 tiles),
  which leaves high slew before layout. Layout buffers them; registering the
  addresses would cost a cycle of latency.
* The DBA sizes its list regions from the entry counts of the preparation
  walk. They hold only while the Alloc-ID table and the ONU table stay as that
  walk read them until the list ends, which the commit switch guarantees. The
  checker asserts that no region write passes its region.
* The DBA synthesized alone (``make synth-dsc_dba``) keeps 196 ps free by the
  layout estimate, against the 187 ps required. With ideal clocks its worst
  paths (48.6 ps) are the partial products of the two 16 x 4 deficit
  multipliers, where one bit of the weight operand register inside
  ``dsc_mult`` drives up to 40 loads. Copies of that register would belong
  to the multiplier. With the old aim of the whole period (``SYNTH_AIM``
  empty) the estimate keeps 4 ps, and ideal clocks show -52.5 ps on the state
  RAM write data, from ``s9_grant_reg`` through the adds of LISTED and TAKEN
  and the port multiplexer to the four macro tiles. Registering that write
  would add a stage to the walk's write-back and to its read interlock.
* The two capacity differences of the DBA's grant loop carry a ``keep``
  attribute. Without it synthesis shared one subtractor behind the late
  same-ONU select, and with the old aim the loop showed -95 ps with ideal
  clocks.
* The FIFO's head is read through a multiplexer, and consumers pop in the
  cycle they compare heads. This sits behind the splitter's and the packer's
  worst paths.
* The register unit's zero-wait-state read decodes the APB address straight
  into ``PRDATA``. The specification allows no wait state there, so the
  decode cannot move behind a register. Writes no longer pass through it.
  Synthesized alone (``make synth-dsc_regs``), the unit keeps 190 ps by the
  layout estimate against the 187 ps kept free and 70.7 ps with ideal
  clocks, and its worst paths by both are these reads, from
  ``s_apb_paddr`` into ``u_apb.prdata_reg``.
* ``cfg_onu_moving`` and ``cfg_onu_tune_need`` leave the register unit
  through one AND gate each, which applies the valid flag of the ONU's group
  of eight. The gate sits at the start of every consumer's path.
* The commit checks decode their walk step (``u_check.step_reg``) into ONU
  group selects of about 270 loads each in the unit synthesized alone. No
  path through them is among its 50 worst endpoints, so they were not cut.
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
  ``build_start`` cycle acts in the second regrant cycle and leaves that
  build no regrant. The ledger itself still behaves so. The packer, the emitter and the register unit with
  the time base never drive these cases, and every simulation asserts it
  (``assert_scheduled_inside_build`` in the packer checker,
  ``assert_list_for_strobe`` in the emitter checker and
  ``assert_flush_apart_from_start`` in the ledger checker).
* The two queue entries that the ledger keeps for strobes and stops rest on
  an argument (strobe spacing, and the head's service time with the status
  stream held from each strobe), not on a proof. The bound checker asserts in
  every simulation that no event is lost.
* The ledger still has one adder per entry for the own-flush counts, the
  backlog, the regrant difference (in halves) and the released exposure
  (160 adders of 18 bits).
* The ledger writes ``regrant_bytes`` in the third cycle after
  ``build_start``, which is the first cycle in which the predictor's walk can
  read it. There is no cycle to spare, and the predictor checker asserts the
  order (``assert_walk_after_regrant``).
* The ledger's ``live_reg`` is registered from the target context in every
  cycle. That it belongs to the released context rests on an argument (a
  release comes a cycle after its lookup at the earliest, and two cycles
  when the target moved, while no slot or context changes in between), not
  on a proof or an assertion.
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
* The testbench starts no APB access from shortly before a strobe until the
  build after it has surely started, so no ``COMMIT`` access is ever in its
  wait states when a build starts. The rule that a build start waits for
  such an access is not exercised at the top level, also not by
  ``commit_every_frame``, which commits at the earliest frame the
  ``PASSED`` check allows.
* Statistics, ledger and counter registers are read only once the inputs
  are quiet. A read while updates of the same counter are in flight, where
  the specification leaves open which updates of that cycle it includes, is
  not checked.
* ``tod_carry_wrap`` runs at a ratio whose radio slot boundaries lie many
  frames apart, so no boundary report falls in its window. The boundary
  reports around the carry run in ``tod_carry`` only.
* ``record_deadline`` and ``record_deadline_full`` measure the first full
  frame after a strobe; with a large random deadline the strobe can come while
  the previous build still runs, and the measured time then includes that
  wait. Both pass on their seeds.
