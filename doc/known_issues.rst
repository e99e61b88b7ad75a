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
* ``protect_traffic_automatic``, ``protect_traffic_forced``,
  ``protect_wait_load``, ``protect_wait_load_small``,
  ``protect_wait_load_small4`` and ``protect_wait_load_automatic`` (in
  ``KNOWN_FAILING``). The fronthaul wait after a switch to a port with larger
  delays, measured from frame S + L on as the specification sets it, misses
  the 99.9% target on every build. Every list matches the reference model,
  so the block follows its specification and the rule is what falls short.
  ``protect_traffic_forced_small``, with a light load, meets the target on
  its seed 1 and misses it on seed 3. The figures of each build are in
  `Fronthaul wait after a delay rise`_.

Surviving mutants
=================

The mutant table holds 62 deliberate test bugs. The first 30 were drawn across
the ten units, 12 more (``m31`` to ``m42``) were drawn from the lines changed
for the four wavelengths, 12 (``m43`` to ``m54``) from the lines written for
protection switching, and 8 (``m55`` to ``m62``) from the lines of the review
fixes made beside protection switching.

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
* ``m43`` to ``m54``: six rows in the register unit and six in the ingest,
  the only units with a mutable line that git blame puts on the protection
  commits. The unit tests kill all 12. ``m44`` (commit check, the active EQD1
  of the tuning rise) is killed by the register unit test's two moves of an
  ONU whose smallest active delay is on port 1, ranged on port 1 alone and on
  both ports with EQD1 below EQD0.
* ``m55`` to ``m62``: two rows each in the register, ledger, DBA and emitter
  units, on lines that git blame puts on the registered APB read, one
  best-effort list item per Alloc-ID and the ledger and emitter splits. The
  TDEST commit was in the draw too, but none of its lines holds an operator
  of the list. ``dsc_regs_control.v`` was left out of the draw while its
  lines were being moved. The unit tests kill 6, ``m60`` (DBA walk, empty flag with the
  item write inverted) by the DBA test's cycle watchdog on a list that never
  ends. ``m56`` (register shadow, initial value of the region decode, which
  every bit then overwrites) and ``m59`` (DBA list, ``<`` to ``<=`` against
  ``WAVELENGTHS`` in the region base loop) are proved equivalent by the
  equivalence passes of ``make mutant-proofs``.
* The proof of ``m59`` is at 4 wavelengths, as in the default build, where the
  loop never reaches ``WAVELENGTHS``. With 1 or 2 wavelengths the fault adds a
  pass that reads past the end of the per-wavelength counts and region ends.
  It feeds only the bases and ends above the last wavelength, which the
  readout never selects, but this is argued from the RTL and not proved.
  The mutated copy also passes ``dba_one`` (1 wavelength) and ``dba_tiny``
  (2 wavelengths) on all their seeds, run by hand and not by ``make mutants``.
* Earlier rows whose lines moved in the review fixes were run again at their
  new lines.

Not built or not run
====================

* The default build, about 460,000 cells, is past what one layout here takes
  in reasonable time, so it is synthesized and timed by ``make synth`` alone.
  ``make pnr`` lays out the small four-wavelength build whole and the
  predictor, ledger, splitter and packer alone at default parameters, from the
  same config and constraints. The other six units are laid out only inside
  the small four-wavelength build. A unit laid out alone is timed against the
  port delays of the constraints, not against its neighbours' real paths.
* Of the units laid out alone, only the ledger and the packer changed for
  release 1.2, so the predictor and the splitter were not laid out again and
  their figures are those of release 1.1. Since then only the ledger's RTL
  has changed among them, and only the ledger and the small four-wavelength
  build were laid out again. The packer's figures are those of the tree
  before, whose packer RTL is the same.
* ``make gls`` runs one top-level test (``protect_random_small4``, seed 1,
  60 frames with 3 fiber cuts and 7 switches) on the synthesized netlist of
  the small four-wavelength build. The routed netlists are proved equal to
  the RTL but not simulated. The small build runs ``fronthaul_path_small`` at
  gate level only when named (``make gls-small``), and the default build does
  not run at gate level. The gate-level run of the small four-wavelength
  build took 5 to 43 minutes on the shared 8-core machine, against the 60
  minutes that ``GLS_TIMEOUT`` allows, so a more heavily loaded machine can
  time it out.
* The formal proofs of the ledger, the packer and the emitter's record order
  and progress are bounded (the note on formal proofs gives each depth and
  what it reaches). Ledger conservation reaches 8 cycles in CI, which
  includes a list sent but not an outcome credited and regranted, the first
  of which needs 17 cycles. The packer's bound of 23 cycles covers the first
  records of the first build. A full list needs 22 cycles at four records,
  and the first record of a second build 39. The deeper runs of ``make
  formal-deep`` did not get that far in the time tried. Only the FIFO, the
  register slice, the emitter's TDEST rule (the port of each list's strobe,
  held to its last beat), the ingest port check, the two ledger control
  guarantees and the DBA wavelength guarantee are proved unbounded.
* ``emitter.bmc`` allows one strobe within its depth, so its order and
  progress properties never see a second list or a repeat. The unbounded
  TDEST proof (``emitter_port.prove``) leaves strobes free and reaches both.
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
* ``random_long``, ``wavelength_random_moves_long``, ``protect_random_long``
  (which needs ``SIM_TIMEOUT=8400``), ``protect_wait_load_automatic``,
  ``protect_wait_load_no_rise`` and ``protect_wait_load_no_rise_small`` run
  only by name, outside CI.

Fronthaul wait after a delay rise
=================================

After a switch to a port on which ONU delays rise, the fronthaul wait from
frame S + L on misses the 99.9% target on every build. The table gives the
share of bytes granted within one spacing plus one burst overhead of their
arrival, over the seeds named. ``make test`` runs seed 1 of each test but
``protect_wait_load_automatic``, which runs by name on its four seeds, and
the other seeds run as ``make test-NAME SEED=n``.

.. list-table::
   :header-rows: 1
   :widths: 26 34 8 20 12

   * - make target
     - build, switch and load
     - seeds
     - bytes in time
     - misses in
   * - ``test-protect_wait_load_small``
     - small, forced. One slot at the frame start, bursts in the last 2,000
       words of each frame, every delay 2,000 to 3,000 words higher on port
       1, about 1.1 M bytes over 31 frames
     - 1 to 6
     - 96.064% to 100.000% (98.885% on seed 1), below 99.9% on five of the
       six seeds
     - S + L
   * - ``test-protect_wait_load_small4``
     - small four-wavelength, the same
     - 1 to 6
     - the figures of the small build, seed by seed
     - S + L
   * - ``test-protect_wait_load``
     - default, forced. Eight slots, bursts in the last 2,000 words of each
       frame, ``EQD1`` up to 5,000 words, about 96,000 bytes over 10 frames
     - 1 to 6
     - 94.790% to 99.135% (96.484% on seed 1)
     - S + L to S + L + 5
   * - ``test-protect_wait_load_automatic``
     - default, automatic, the same load
     - 1 to 4
     - 93.267% to 96.708%
     - S + L to S + L + 2
   * - ``test-protect_traffic_forced``
     - default, forced. Eight slots, bursts anywhere in the frame, ``EQD1``
       up to 5,000 words, about 39,000 bytes over 6 frames
     - 1 to 4
     - 91.818% to 93.599% (92.929% on seed 1)
     - S + L to S + L + 2
   * - ``test-protect_traffic_automatic``
     - default, automatic, the same load
     - 1 to 4
     - 88.333% to 91.973% (91.973% on seed 1)
     - S + L to S + L + 2
   * - ``test-protect_traffic_forced_small``
     - small, forced, the same load on one entry, about 1,300 bytes
     - 1 to 4
     - 94.956% on seed 3, 100% on the others
     - S + L to S + L + 2
   * - ``test-protect_traffic_automatic_small``
     - small, automatic, the same
     - 1 to 4
     - 100% on every seed
     - none

The same forced switches with no delay rising meet the target, with 100% on
each of seeds 1 to 4: ``protect_traffic_no_rise`` (default build, every
``EQD1`` at or below ``EQD0``), and ``protect_wait_load_no_rise`` and
``protect_wait_load_no_rise_small`` (every ``EQD1`` equal to ``EQD0``). Each
late byte is data of a measured frame, sent by its ONU in a grant
after the one sized for it, about one frame late on the small builds.

The cause is the data of the frames before S + L:

* Reports stored before the switch, for frames up to S + L - 1, were
  converted with the old port's delays. The data of an ONU whose delay
  rises therefore reaches the OLT later than its word in the store, by up to
  the rise (2,000 to 3,000 words in the
  small-build load, up to 5,000 words in the default-build loads, against a
  spacing of 4,860 words).
* The build bins such a report into a slot that starts before the data
  arrives. On the small builds this is the one slot just past the start of
  the next frame, which takes the carry of the data at the end of a frame.
  The ONU sends only what it holds at the grant's start, so the grant goes
  partly unused, and its bytes come back only as a regrant after the frame's
  outcomes.
* Meanwhile the ONU sends that older data in its next grants, ahead of the
  data those grants were sized for. From S + L on the displaced bytes are
  measured data, and they stay late until the regrant catches up.

A rule that moves each stored report to the delays of the build's port
would remove the cause. A build on port p would move a report converted on
the other port q by ``EQDp(o) - EQDq(o)`` of its ONU o in the build's active
copy, with a floor at word 0, and a report moved to a word at or past ``FL``
would be binned, at that word less ``FL``, into the first slot at or after
it in the next build. Giving such bytes to the carry instead is not enough,
because data moved past the frame end can reach the OLT after slot 0 of the
next frame, where the carry is granted.

The rule is not in the block. Its RTL would change the grant predictor and
the ingest:

* One more bit per stored report (the converting port), carried through the
  conversion metadata and the report store.
* About three pipeline stages in front of the slot lookup of the drain: the
  ONU of the entry, both delays of that ONU from the 128-entry delay buses,
  an 18-bit add, then the compare with ``FL`` and its subtraction. That is
  about 250 flops and two adders.
* A second region of the 512-entry slot demand RAM (512 by 32 more bits),
  written by the drain for the next build and read by its walk.
* Rules, with their logic, for deferred bytes that the next build cannot
  take (a commit between the two builds, a generation change, a stop of the
  block). These bytes must be flushed through the flush lane by a walk of
  the flagged entries to keep the ledger exact.

The specification keeps its present rule until this one is built into the
predictor and the ingest with its specification, model and unit tests, so
these tests stay known failures.

Missed targets and budgets
==========================

* CI misses both of its time figures. On 8 cores it takes 41 minutes and
  298 CPU-minutes against the aim of about 20 minutes. Restricted to two
  cores (``taskset -c 0,1``) it passes in 141 minutes and 281 CPU-minutes
  (``make lint test elab`` 72, coverage 69), against the 90-minute budget
  and past the 120 minutes after which CI is cut off, so on a two-core
  machine nothing would land. Both were measured with ``.ci/run`` from a
  clean clone with an empty HOME on an otherwise idle machine, one run at a
  time. The simulator runs of ``make test`` add up to 143 minutes, the
  longest ``repeat_binding`` (191 s), ``random_traffic`` (130 s per seed)
  and ``switch_binding_small`` (114 s). Coverage spends 83 minutes in its
  Verilator runs, the longest ``switch_binding_small``,
  ``release_near_strobe_small`` (two seeds) and ``repeat_binding_small``,
  about 330 s each, and 12 minutes building the small build's model. What
  is left to try: fewer sweep points for these three tests in the coverage run,
  fewer Verilator models for the unit tests (most parameter sets build a
  model of their own), the small builds' coverage models with less
  optimization, and the runs of ``make test`` started longest first by
  their measured seconds.
* The packer's pinned placement takes one cycle per item plus one per item it
  pops, up to about 1,022 cycles for 512 items when every item pops the one
  before it (1,496 with ``CACHE_DEPTH=2``), against the architecture's
  530-cycle budget. The splitter needs about 1,018 cycles from the first slot
  to its end beat for 512 slots, against a 530-cycle merge budget. The
  worst-case build measured at the top level is 7,585 cycles with every ONU on
  one wavelength (``make test-worst_case_build``) and 6,256 with the ONUs
  spread over four (``make test-wavelength_build``), well inside
  ``BUILD_BOUND``, and the record deadline is met.

Timing and fan-out
==================

* ``make synth`` aims at 90% of the period (``SYNTH_AIM``) and fails when the
  layout estimate leaves less than 187 ps free on a path. The default build
  meets this with 200 ps free. Its latest path by the estimate runs from
  ``u_timebase.u_frame.u_mult.a_reg[34]`` to
  ``u_timebase.u_frame.u_mult.partial_reg[95]``.
* With ideal clocks, before layout buffers the nets, ``make synth`` shows
  -123.4 ps. The worst endpoints are the partial products of the time base's
  wide multipliers (``u_timebase.u_convert.u_estimate.partial_reg``, from its
  ``b_reg``, and ``u_timebase.u_frame.u_mult``), with the ledger exposure's
  remaining bytes next at -56.5 ps. The multipliers' RTL has not changed
  since the run that showed -60.4 ps. The worst path and its figure move
  between runs of nearly the same RTL, and the worst path has also fallen on
  the packer's pinned head index and on paths from the port ``rst_n``, whose
  net synthesis leaves unbuffered for layout. None of these paths has been reworked, and
  the time base laid out inside the small four-wavelength build meets both
  corners.
* The ledger synthesized alone misses with ideal clocks (see the table of
  units synthesized alone below). Its worst path runs from its port
  ``build_start`` (input delay 30% of the period) through the list steps'
  wait into the exposure's remaining bytes. The ledger laid out alone keeps
  +206.1 ps at the slow corner (``make pnr-dsc_ledger``), and in the block
  ``build_start`` leaves a register.
* Every path added for protection switching keeps more than the 187 ps with
  ideal clocks in the default build, but for the ingest port check below.
  The figures are the worst endpoint into or out of each group. They were
  taken by hand, with the synthesis tool's timer on the netlist that ``make
  synth`` wrote before and after the rework, and no make target repeats
  these queries. The same holds for the path with the reset left out above.

  .. list-table::
     :header-rows: 1

     * - logic
       - instances
       - before
       - after
     * - switch control
       - ``u_regs.u_protect``, ``u_regs.u_switch``
       - 288.0 ps
       - 215.4 ps, from ``s_apb_paddr``
     * - served bits and delays per port
       - ``u_regs.u_config``
       - 415.9 ps, from ``rst_n``
       - 398.4 ps, from ``rst_n``
     * - blackouts for delay rises
       - ``u_regs.u_tuning``
       - 256.1 ps, from ``frame_length_next_reg``
       - 408.7 ps
     * - commit check of rises
       - ``u_regs.u_check``
       - 518.9 ps
       - 481.5 ps, from ``rst_n``
     * - port records and wrong-port check
       - ``u_ingest.u_sts.u_port``
       - 81.9 ps, from ``rst_n`` through ``header_load``
       - 125.7 ps, from ``rst_n``
     * - TDEST
       - ``u_emitter.u_list.list_port_reg``
       - 959.1 ps, from ``rst_n``
       - 838.2 ps, from ``rst_n``
     * - packer blackout walk
       - ``u_packer.blackout``
       - 265.6 ps (101.2 ps in a later run, from ``choice_length_reg``)
       - 265.5 ps
     * - moving ONUs in the DBA preparation
       - ``u_dba.prep``
       - 443.6 ps
       - 374.8 ps
     * - new error counters (``STS_WRONG_PORT``, ``SWITCH``)
       - ``u_stats.error_count_reg[24]``, ``[25]``
       - 247.7 ps
       - 280.9 ps

  The ingest port check is the one path that stays within the aim. Before
  the rework ``header_load``, which follows the input handshake and with it
  the reset, selected the frame ahead of a 32-bit compare. It now only picks
  one of two compare results, and the path gave 656 ps in two runs. In the
  last run it gave 125.7 ps, because ``header_load`` still enables the 64
  header flops, and that run left its 73 loads on one weak gate behind the
  unbuffered reset. Loading the header in every cycle in which no message is
  in progress would take those enables off ``header_load``. That has not
  been done.
* The byte lanes of ``TOD_THRESHOLD`` and ``FORCE_FRAME`` in
  ``dsc_regs_control`` were merged into one function after the synthesis
  runs below. ``make synth-dsc_regs_control`` gives 555 cells and 209 ps free
  by the layout estimate, and the new netlist was proved equal to the old RTL
  with the equivalence script of ``tools/`` run by hand. ``make synth``,
  ``make synth-dsc_regs`` and the layouts were not run again for it.
* Every unit that changed for protection switching was synthesized alone at
  its default parameters, after the rework. A unit alone is timed against the
  port delays of the constraints, so its paths from ports (the emitter's
  ``strobe_frame``, the packer's ``cfg_fh_fixed_words``) start at registers
  in the whole block. The predictor and the splitter did not change and were
  not run again. Their rows are those of release 1.1.

  .. list-table::
     :header-rows: 1

     * - target
       - cells
       - slack by the estimate (187 ps kept free)
       - slack with ideal clocks
       - worst endpoint with ideal clocks, from
     * - ``make synth-dsc_regs``
       - 141,976
       - 191 ps
       - 274.5 ps
       - ``u_alloc.dirty_reg[0]``, from ``u_alloc.walk_index_reg[2]``
     * - ``make synth-dsc_timebase``
       - 28,937
       - 190 ps
       - 29.8 ps
       - ``u_sequencer.next_frame_reg[31]``, from the port ``frame_number[0]``
     * - ``make synth-dsc_ingest``
       - 4,356
       - 344 ps
       - 244.1 ps
       - ``u_sts.status_valid_reg``, from the port ``s_axis_sts_tdata[2]``
     * - ``make synth-dsc_predictor`` (release 1.1)
       - 31,583
       - 206 ps
       - 98.0 ps
       - ``u_carry.sum_a_reg``, a plain adder
     * - ``make synth-dsc_ledger``
       - 133,863
       - 190 ps
       - -62.8 ps
       - ``u_exposure.exposure_slot[0].exposure_entry[0].remaining_reg[2]``,
         from the port ``build_start``
     * - ``make synth-dsc_splitter`` (release 1.1)
       - 18,331
       - 194 ps
       - 148.9 ps
       - a merge node FIFO's ``m_valid_reg``
     * - ``make synth-dsc_packer``
       - 63,157
       - 252 ps
       - 78.4 ps
       - ``pinned.cache.cache_fixed_start_reg[0][13]``, from the port
         ``cfg_fh_fixed_words[32]``
     * - ``make synth-dsc_dba``
       - 20,624
       - 205 ps
       - 46.1 ps
       - ``walk.share_mult_low.partial_reg[19]``, from
         ``walk.share_mult_low.b_reg[2]``
     * - ``make synth-dsc_emitter``
       - 6,374
       - 480 ps
       - 370.2 ps
       - ``u_reports.reports_idle_reg``, from the port ``strobe_frame[26]``
     * - ``make synth-dsc_stats``
       - 16,001
       - 197 ps
       - 135.4 ps
       - ``histogram_reg[4][0]``, from ``wait_bytes_reg[0]``

  The register unit's latest path by the estimate runs from ``rst_n``
  through the reset gate of a ``u_tuning.apply_reg`` copy to
  ``tune_need_reg``, 4 ps above the 187 ps.
* The protection logic added these nets of many loads, each now cut as
  below. The counts are taken in the netlists of ``make synth`` (the time
  base and the packer) and ``make synth-dsc_regs``, through the buffers and
  inverters of synthesis.

  .. list-table::
     :header-rows: 1

     * - net
       - unit
       - loads before
       - loads after
     * - ``u_tuning.frame_length_next_reg``, each bit, into the clamp of
         every ONU's tuning need
       - registers
       - 384 (459 in the whole block)
       - 33 at most, one copy per eight ONUs
     * - decode of ``u_check.step_reg``, the commit check's table selects
       - registers
       - 412 to 414
       - under 40, one copy of the step for the entry table and one per
         ONU lane
     * - ``u_config.onu_apply_reg``, gated with the reset, into both ports'
         delays and ranged bits
       - registers
       - 296
       - 151 at most, one copy per four ONUs
     * - ``u_sequencer.strobe_event_reg``, with the ingest's port records
       - time base
       - 441
       - 162, and 64 for each of the five copies that shift the records
     * - the packer blackout walk's written value, behind the subtract of
         ``FL(X)``
       - packer
       - a subtract ahead of the write to 128 rows
       - a register ahead of the write

* The rework of release 1.1 cut these registers, which drove the most loads
  then. Each is copied per group of its loads, all copies loaded in the same
  cycle from the same condition, or replaced by a registered decode. The counts are
  taken in the netlists of ``make synth`` and of the units alone, through
  the buffers and inverters of synthesis. Layout builds the trees again.

  .. list-table::
     :header-rows: 1

     * - register
       - unit
       - loads before
       - loads after, per copy
     * - ``switch_apply_reg``, gated with the reset
       - registers
       - 6,252 and 6,250
       - 236 at most
     * - decode of ``apb_state_reg`` and ``commit_frame_reg`` (the moves)
       - registers
       - 2,047
       - 17
     * - ``build_start_reg``, gated with the reset
       - time base
       - 771 and 681
       - 223 at most (the packer's build state)
     * - ``running_reg``
       - time base
       - 612
       - 180 at most
     * - decode of ``older_reg`` in ``u_builds``, six gates
       - ledger
       - 666 to 864 each
       - 25 to 30
     * - ``u_exposure.x1_tag_reg[0]`` and ``[1]``
       - ledger
       - 528 and 317
       - 32
     * - ``u_builds.pick_exposure_reg[2]``
       - ledger
       - 402
       - 4
     * - ``fill.number_value_reg[0]`` to ``[6]``
       - packer
       - 514 to 516 each
       - 128 per bank
     * - ``pinned.placed_reg``, gated with the reset
       - packer
       - 517
       - 188 and 127
     * - ``build_done_reg``, gated with the reset
       - packer
       - 432
       - 96 to 135
     * - ``u_adv.parse_valid_reg``
       - ingest
       - 324
       - 2
     * - ``u_used.p2_match_previous_reg``
       - statistics
       - 131
       - 36 at most

  In the netlist of ``make synth`` no register now drives more than 306
  loads (``u_emitter.stream.sent_tag_reg[11]``, into the storage of the
  ledger's event queue), followed by the ledger's ``scheduled_bytes_reg``
  bits (up to 283, into the six context adders) and ``u_splitter.s0_valid_reg``
  (258). The tag bit was below the 267 loads of release 1.1, and it has not
  been reworked because it is not part of protection switching. The largest
  gate outputs enable the stages and rows of flop tables: the packer's
  pinned head stage (433), the packer's load report (391), the predictor
  store's distances (316) and the ledger queue's row writes (about 290 each).
  A row enable reaches every flop of its row, and every path through these
  keeps the 187 ps free by the estimate, so they have not been cut further.
* The constraints' 5% minimum input delay counts from the ideal clock edge,
  while the capturing registers sit about 320 ps down the clock tree, so
  layout pads every short path from a port with hold buffers. This matters
  for the units laid out alone, whose inputs are ports.

Weaknesses
==========

* Where a list held over a strobe ends with bytes settled at its end, the
  scoreboard decides at the ports whether the build after that strobe had
  started. It had if the advance or status hold of the strobe has ended, or
  if a ``COMMIT`` for that build's frame, later than every build before the
  strobe, was refused with ``PASSED``. It had not if the list ends in the
  strobe's cycle or while a ``COMMIT`` set up by the strobe is in its wait
  states. The specification bounds the start only by the strobe and the end
  of the advance hold, so any other such list end fails the run.
  ``resync_back_settled_started`` and ``resync_back_settled_started_timeout``
  show the start by a refused ``COMMIT``. A probe of the build start in 89
  of the tests found no other test in that window. The random tests of the
  other families were not probed.
* The held-list and protection random runs make a resync back over a held
  list or a switch on purpose where the random stimulus has made none by
  mid-run, so their closing checks hold on every seed swept (seeds 1 to 150
  and 233 of ``resync_back_held_random_small`` in the simulator and 1 to 26
  under Verilator, seeds 1 to 40 of ``protect_random_small``). The
  protection fallback is a forced command, so on its seeds the automatic
  switch is left to chance.
* The default build's top-level tests run in CI only in the simulator, which
  runs without its self-check of the compiled model. Before the coverage
  target left the default build, every one of them also ran under Verilator,
  so a fault of the simulator's compiled model would have shown as a
  disagreement. ``make vtest`` still runs them under Verilator, by hand. The
  line and branch figures no longer see the default build's runs either; a
  one-time comparison (test plan, "Coverage runs") found one branch that
  only they reached, now reached by the predictor's unit test.
* Cover points are counted only from runs that write their counts at the
  end. A run that passes without its ``covers.txt`` (removed by hand) is
  counted as a run with no hits, and the hits of known failing runs count.
* A strobe that follows a strobe at which a list was still owed is open: its
  build may have been discarded for want of a buffer, which the ports do not
  show directly. The scoreboard infers the buffers from the list ends, the
  advance holds, the list choices seen at the ports and whether the list in
  front is from a build, and fails a run only where it can decide. It leaves
  a build undecided when a list ends during the advance hold, a strobe comes
  less than ``BUILD_BOUND`` cycles after the hold, or the strobe before had
  no single owed list of known kind, and then fails the run only if that
  build scheduled bytes. The
  first-beat bound is not checked for an open strobe. Tests that stream long
  lists (ready half the time) have many such strobes.
* Where the lists that an open strobe waits for end by the next strobe, the
  scoreboard takes the strobe's list from the ``FRAME`` of the next list. If
  the next strobe carries the same number (a resync), it cannot tell the two
  apart and gives the list to the next strobe. In ``release_near_strobe``
  the block gave the list to the waiting strobe also when the held list
  ended in the next strobe's own cycle, so the branch in which the next
  strobe takes it has not run.
* The scoreboard fails a list sent from a build that started with no
  buffer only where that build ended before its strobe. Such a list from a
  build that ended after its strobe passes unless the test checks it, and
  so does a missed list from a build that had a buffer, ended after its
  strobe and ended within its deadline. ``held_orphan_empty_buffer`` and
  ``held_orphan_repeat_buffer`` check that such a build with a buffer gets
  its list. Whether a build ended after its strobe
  is told to the scoreboard by the ``held_orphan`` tests, which check it by
  the status hold (the status stream not ready between the end of the
  advance hold and the strobe), not by a bound.
* The scoreboard never tells the model of a build that never started
  because the next strobe came first (``build_never_started``), so a test
  whose strobe comes while the build before is still running would get a
  model that runs that build. The ``held_orphan`` tests space such strobes
  after the advance hold that shows the build started.
* The bytes of a discarded build that a missed list does not expose reach
  the backlog when that list ends, so a build started before then regrants
  them only in the build after it, as the specification's Builds section
  says. The model holds them back from the next build only where the list
  began after the advance hold of its strobe had ended. It still moves them
  at the strobe where the list began before the next build started and
  ended after it, for instance a repeat held by the framer from its first
  beat while a late build ends. No test reaches that order with bytes at
  stake.
* One build can be bound to two repeats only if the build of n runs over
  strobe n, a resync back and strobe n again, which needs a build of more
  than 4,096 cycles (one that waits for a list choice). The block releases
  it at the end of the older repeat, while the Ledger section could be read
  as keeping it for the newer one. The newer repeat replaces the older
  exposure of n either way, so no byte is granted twice, but the bytes the
  build schedules later are flushed with the replaced exposure instead of
  joining the newer one. No test reaches this case.
* A discard that a strobe passed in the emitter is judged as one decided
  before that strobe. That at most one strobe passes a waiting discard rests
  on an argument (the queue drains in a few hundred cycles, against 2,048
  between strobes), asserted in simulation by the moves checker. That no
  record of the latest strobe's repeat takes bytes from such a build before
  its discard arrives is argued, not asserted. The random part of the ledger
  unit test drives no passed discard, and the formal ledger harness leaves
  ``discard_passed`` free.
* A discard or list end raised in the very cycle of a build request may or
  may not reach that build's regrant.
* The build request waits at most 256 cycles for the byte moves owed to the
  ledger (asserted in simulation by the moves checker). The figure comes
  from the per-event cycle counts of the ledger's phases; no test fills the
  event queue to its worst case, and the longest wait seen in the tests is 9
  cycles.
* In the top-level tests the model creates an entry's exposure at its first
  pinned record sent, as the scoreboard passes each record on, and closes a
  frame whose list is still being sent at the list's end. The model's own
  unit tests still create exposures at the strobe. An outcome held back
  while a ``COMMIT`` decision is open can be applied after a record's
  exposure, and a strobe over a list whose own strobe is still undecided is
  not marked for the closure at the list's end. The model's rule for a list
  that finds no room even after giving up later frames (its bytes to the
  backlog at the list's end) is reached by no test.
* The random part of the ledger unit test never holds a list across a
  strobe. Only its directed cases and the top-level held-list and
  held-strobe tests do.
* The stop tests check the ledger's flush at its bound of 256 cycles after
  the fall and the best-effort state only through the first build after a
  start strobe placed ``ALLOCS + 4`` cycles after the fall. No register shows
  the best-effort state, so a clear that ends later but before that build
  reads it passes.
* The tight check of ``RUNNING`` in ``stop_traffic`` takes the end of the
  stopped build from the end of the advance hold plus ``BUILD_CYCLES``,
  which the block reports itself. The scoreboard's own bound, from
  ``BUILD_BOUND``, is about 16,000 cycles looser.
* The model applies the counters, histogram bins and load report of the
  build in progress at the stop, while the block updates them until that
  build ends, before ``RUNNING`` falls. A read of them during the stop walk
  would fail on the model's side, so the tests read them only after the
  fall.
* ``stop_switch`` shows that its build has started by the refusal of a
  ``FORCE`` written just before the stop, set up 48 cycles or more after the
  strobe. The specification bounds the switch request only through
  ``HOLD_BOUND``, so a block that requests it later fails that test at its
  ``PROTECT_STATUS`` read. ``STATUS.BUILD_BUSY`` is set only from the end of
  the switch, after the Alloc-ID copy, so it does not show the start of a
  build as the Builds section defines it.
* The specification leaves three cases of a stop open: whether a strobe
  whose advance hold the stop cuts short still takes its ``tod`` sample
  (``TOD_OFFSET``, ``TOD_ALARM``), what becomes of a list chosen but not yet
  begun when ``ENABLE`` is cleared, and a write that sets ``ENABLE`` again
  before ``RUNNING`` has fallen. The stop tests keep clear of all three. They
  set ``TOD_THRESHOLD`` to its largest value, so that no alarm is counted,
  and never read ``TOD_OFFSET``. In ``stop_switch`` the block counts no
  alarm for a strobe stopped before its advance hold ended, while the model
  takes the sample as the build runs. By a reading of the RTL, not by a
  test, the emitter still chooses lists while ``RUNNING`` reads 1, so a
  strobe accepted before the stop whose build is still running gets that
  build's list if it ends in time, or a repeat at its deadline, while the
  States section says that the build is discarded. The block ignores every
  strobe until ``RUNNING`` has fallen, also after ``ENABLE`` is set again,
  and the model takes such a strobe as a start strobe.
* The tuning invariant counts a move's gap from the ONU's bursts and tuning
  in the frame before the move only, which is what the specification's
  blackout guarantees. A move after a gap of more than eight frames without a
  list, or after a resync, is not checked. The ONU model checks a wavelength
  change only against a burst in the frame before.
* An ONU that is not ranged on its port for one frame loses the tuning gap
  of a move in the frame after. For example, ONU o is served on port 0 with
  ``EQD0`` 0 in frame Y - 2 with a burst ending at word ``FL``, a commit
  clears ``RANGED0`` at Y - 1, and a commit at Y sets it again with ``EQD0``
  3,000, a new ``WAVELENGTH`` and ``TUNE_WORDS`` of ``FL - 100``. The
  ``TUNING`` check passes, the need is capped at ``FL``, and the first burst
  of o in Y can start at word 0, which leaves the ONU ``FL - 3,000`` words
  after its burst of Y - 2, 2,900 short of its tuning time. The block and
  the model agree, and no test reaches the case. Found by reading the
  specification's Moves and Blackout sections against the RTL.
* Back-to-back ``FORCE`` writes (up to two idle cycles apart), or ``COMMIT``
  writes that are each checked and refused, hold a requested build's start
  for as long as they go on, and with it both input streams, so deadlines
  are missed. The specification's Holds section bounds the hold by the
  writes. Found by reading the RTL, not by a test.
* The testbench compares the largest ``BUILD_CYCLES`` with ``BUILD_BOUND``,
  but the two count different spans: ``BUILD_CYCLES`` includes a wait for a
  list choice and leaves out the commit switch, while ``BUILD_BOUND``
  includes the switch and leaves out the wait.
* The ports show a build's end only as the end of the status hold after its
  strobe, so the scoreboard accepts the earlier load report or that of a
  newer build for any read set up before that hold ends, also one set up
  before the build can have started. It expects the words and ``LOAD_FRAME``
  of one build to latch together, which the specification's Load report
  section implies but does not state.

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
* The two capacity differences of the DBA's grant loop carry a ``keep``
  attribute. Without it synthesis shared one subtractor behind the late
  same-ONU select, and with the old aim the loop showed -95 ps with ideal
  clocks.
* The FIFO's head is read through a multiplexer, and consumers pop in the
  cycle they compare heads. This sits behind the splitter's and the packer's
  worst paths.
* ``cfg_onu_moving`` and ``cfg_onu_tune_need`` leave the register unit
  through one AND gate each, which applies the valid flag of the ONU's group
  of eight. The gate sits at the start of every consumer's path.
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
  ``assert_list_for_strobe`` and ``assert_list_frame_of_strobe`` in the
  emitter checker and ``assert_flush_apart_from_start`` in the ledger
  checker).
* The five queue entries that the ledger keeps for strobes, list choices,
  late build starts and stops rest on an argument (strobe spacing, and the
  head's service time with the status stream held from each strobe), not on
  a proof. The bound checker asserts in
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
  in the cycle of a list choice, while the specification counts it from the
  cycle in which its switch request is taken, a cycle or more earlier. An empty-record choice for frame X
  that the emitter made between the switch request of the build of X + 1 and
  the cycle before its ``build_start`` would take ``END`` as X's blackout end
  instead of 0. The emitter chooses at the strobe, at the end of the list
  it waited for, at its build's end or at the deadline, and no test puts a
  choice in that window.
* ``move_after_repeat`` needs a deadline miss, which the specification cannot
  force (see ``deadline_miss``). It runs an open strobe after a full bank over
  every slot and fails if the block did not miss.
* The move cases check the blackout and the tuning gap at the ONU with their
  own arithmetic on the lists that were sent. The random runs with moves rely
  on the reference model alone for the blackout.
* Apart from ``commit_at_build_start``, ``force_at_build_start``,
  ``repeat_binding`` and ``switch_binding``, the testbench starts no APB
  access from shortly before a strobe until the build after it has surely
  started. ``commit_at_build_start`` runs on the small build only and sets
  up no other access and no resync around the build start.
* Whether the build of n started before or after strobe n, which decides
  whether it takes a port request, shows at the ports only when the advance
  hold after strobe n - 1 ends before strobe n. Otherwise, where that build
  would switch, the scoreboard holds strobe n until its list begins and
  follows its ``TDEST``. Only the place of the strobe in ``switch_binding``
  checks the side on its own (all eight of its switch points were open), so
  a random test would not catch a block that always took the wrong side. A
  ``FORCE`` naming the active port that falls due at such a build is not
  treated as open, so a ``PROTECT_STATUS`` read between that build and the
  next could differ from the model in ``FORCE_PENDING``.
* The register unit registers the compare of the requested build's frame
  with the current frame one cycle ahead of the decision. That this is exact
  rests on two facts that no top-level assertion checks: a build request
  never begins with its own frame current, and the current frame moves only
  at an accepted strobe, in which no decision falls. The registers' checker
  asserts the outcome (no switch by a build of the current frame).
* Where the ports leave open whether a missed strobe's list was chosen
  before or after the next build switched in a commit, the scoreboard takes
  it from the list's first record (the empty record means after). The
  default build's ``switch_binding`` has 19 such choices. A missed strobe
  that the model hears of at the strobe is taken as chosen before the next
  build starts.
* The simulator's compile cache once reused a model built from an older
  testbench source in a build folder that had been used across edits; a run
  printed a message that was no longer in the source. CI starts from a
  clean clone and is not affected. Not reproduced.
* A ``FORCE`` write for the next build's frame, set up during the advance
  hold, takes its side of the build start from the next ``PROTECT_STATUS``
  read, so ``FORCE_REFUSED`` cannot fail there (``force_at_build_start``).
  Only the switch frame, ``COMMIT_REFUSED`` and the port of the next list
  are checked against it.
* A ``COMMIT`` write set up after a strobe and before the advance hold after
  it ends may fall on either side of the build start, which the ports do not
  show. For such a write the scoreboard takes the side from the block's own
  ``PSLVERR`` or the ``PASSED`` bit of the next ``COMMIT_STATUS`` read, as it
  takes an open strobe's outcome from the ``MISS`` flag, so the ``PASSED``
  check of that read cannot fail. It fails only a choice that contradicts
  the ports: a write taken ahead of the build although the hold ended while
  the write was in its wait states. A build start that moved within the
  window would not be found.
* ``repeat_binding`` tells a build of n that started before strobe n from one
  that never started by the length of the advance hold after strobe n. This
  rests on builds far longer than ``HOLD_BOUND`` (every best-effort Alloc-ID
  is backlogged), not on a bound of the specification.
* At a strobe that comes while the build of its own frame waits for a
  ``COMMIT`` access, the block flushes that frame's bank, as the Strobes
  section's rule for banks outside n + 1 to n + L + 1 reads, and the build
  then runs without those reports. The model runs a build whole at its start
  and so drains the bank into it. The specification does not say whether a
  build that has started but not yet drained its bank keeps it at its
  frame's strobe. ``repeat_binding`` keeps that bank empty, so no test checks
  this.
* The model checks the time of day of every strobe against
  ``TOD_THRESHOLD``, while the block checks none for a strobe whose advance
  hold the next strobe overtook, as the TOD monitor's rule (after the advance
  hold of that strobe is released) reads. ``TOD_ALARM`` then differs by one
  per such strobe. ``repeat_binding`` sets ``TOD_THRESHOLD`` to its largest
  value to keep the count out.
* The specification does not bound the time from a message to its counter,
  so a read under traffic is checked only against the bounds in the test
  plan. ``counter_reads_in_flight`` reads ``OUTSTANDING`` only when the
  inputs are quiet, keeps every count far from saturation and the wrap of
  the low word, and runs on the small build only.
* ``tod_carry_wrap`` runs at a ratio whose radio slot boundaries lie many
  frames apart, so no boundary report falls in its window. The boundary
  reports around the carry run in ``tod_carry`` only.
* ``record_deadline`` and ``record_deadline_full`` measure the first full
  frame after a strobe; with a large random deadline the strobe can come while
  the previous build still runs, and the measured time then includes that
  wait. Both pass on their seeds.
* ``ledger_queue_peak`` reads the ledger queue's occupancy inside the block
  to print its peak. The test's pass rests on the scoreboard and the bound
  checker, and only the printed figure depends on the internal names.
* The ingest port proof reads the port records and the status path's header
  registers inside the ingest. A rework that renames them must change the
  harness as well.
* The old text of ``m01``, ``m07``, ``m25``, ``m33`` and ``m43`` also appears
  on other lines of the same file. The mutant script follows a moved line
  through the history (``mutants.py relocate``) and, failing that, takes the
  match nearest the row's line, which for these rows could be a twin.
* The emitter's TDEST lines are plain assignments with no operator of the
  mutant list, so no mutant row lies on them, although the draw of ``m55`` to
  ``m62`` took in the TDEST commit. The TDEST rule is held by the
  unbounded proof, the checker's assertion and the reference model.
* ``dsc_regs.v`` and ``dsc_top.v`` count 658 and 805 lines without comments,
  past the 600-line guide, but hold only instances, port wiring and
  continuous assignments, so they were not split.
* The second port's delay and ranged tables, their served-bit and delay
  presentation and the switch control make the register unit the largest
  unit synthesized alone (see the table of units synthesized alone).
