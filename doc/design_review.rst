=============
Design review
=============

The plan was reviewed twice before design work, and its four-wavelength
section once more before that work, by reviewers who had only the requirements
and the plan. Each finding below was shown with a concrete
failing case. The fixes are in the specification. The last column names the
test or run that covers the case; where that test does not exist yet, or does
not pass yet, it says so.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A pinned grant at phase 0 puts its guard and preamble on the last words of the previous frame, already used by that frame's fill, so two bursts overlap.
     - serious
     - Every span with its overhead lies in [0, FL); a commit with an enabled phase below its profile's overhead is refused.
     - ``regs`` (refusal); ``packer`` (first span at or after word 0); top test ``frame_edges``
   * - A collision cuts or drops the first grant of a same-ONU pair that the splitter had already merged into one burst, so the second grant has no overhead reserved.
     - serious
     - Burst membership is decided in the packer after cuts and drops.
     - ``packer`` directed cases; top test ``pinned_collision``
   * - Closing a frame by counting outcomes lets a duplicated "missing" outcome close it early and regrant delivered bytes.
     - serious
     - Outcomes are matched by frame and tag against the tags sent; duplicates are dropped and counted; a frame closes when every tag is in.
     - ``ledger`` unit test
   * - A skipped or repeated frame number leaves old reports in a reused bank, converts reports one frame off and creates exposure twice.
     - serious
     - Resync rule: empty record, flush of banks outside the new window, discard of the build in progress, exact time recomputed before the inputs are released, no exposure for a repeated number.
     - ``timebase`` sequencer test; ``predictor`` bank test; top test ``resync``
   * - With short strobe spacing the tables switch in mid-build, and a deadline miss repeats a schedule built under old tables, granting a deactivated ONU.
     - serious
     - The switch happens when the build of the commit frame starts; the saved schedule keeps its epoch, and a miss after a switch sends the empty record.
     - ``emitter`` unit test; top test ``deadline_miss``
   * - A status report reflects the queue before grants already built, so overwriting the demand grants the same words twice.
     - serious
     - Demand is the reported occupancy less the words placed in later built frames, from a per-entry history; older reports are stale.
     - ``dba`` unit test (status reports two frames behind)
   * - Idle Alloc-IDs never get a poll while others are backlogged, or polls exceed the capacity.
     - serious
     - Polls are taken right after the assured walk, before any class share.
     - ``dba`` unit test
   * - Repeated weight-sized class passes need up to 32 walks of 512 entries per class and break the build bound.
     - serious
     - Per class, ``r = ceil(C / S)`` from the sequential divider, one walk granting ``r`` weights and one walk handing out the rest.
     - ``dba`` unit test (two walks per class); top test ``upstream_efficiency``
   * - A tournament tree over 32 leaves needs several cycles per grant.
     - serious
     - A 2:1 merge network with small FIFOs at each node, one grant per cycle.
     - ``splitter`` throughput test
   * - Forwarding only back-to-back hits on the slot demand RAM loses bytes of reports two or three entries apart.
     - serious
     - Every read-modify-write on RAM forwards from every write still in flight.
     - ``predictor`` distance test; top test ``slot_forwarding``
   * - Built but unsent bytes have no ledger place, so conservation fails between build and emission.
     - minor
     - A scheduled account per frame, moved to exposure when sent.
     - ``ledger`` unit test
   * - Statistics RAM is oversubscribed by record and outcome updates plus APB.
     - minor
     - Separate RAMs for granted and for used and unused counters, APB reads in idle cycles with a bound.
     - ``stats`` unit test
   * - The one-port active Alloc-ID table has two readers during the fill.
     - minor
     - The DBA's list carries ONU, profile and Alloc-ID.
     - by construction: the packer has no table port
   * - Packer lists are missing from the RAM plan.
     - minor
     - A 1R1W list RAM.
     - ``packer`` unit test
   * - DBA deficits grow without bound and wrap.
     - minor
     - Deficits saturate at the entry's maximum.
     - ``dba`` unit test
   * - A dropped pinned grant's bytes wait a whole frame.
     - minor
     - Unplaced bytes move to the entry's next slot in the frame, and only after the last slot to the carry.
     - ``packer`` unit test
   * - DBA words that the packer cannot place leak from demand.
     - minor
     - Unplaced words return to the entry by the parts of the item, as the Walks section gives; the status stream stays held until the fill ends.
     - ``dba`` unit test; top test ``best_effort_fill``
   * - The exact time of the first frame after a ratio or anchor switch must use the new values.
     - minor
     - The exact time is computed after the switch, from the active values.
     - ``timebase`` conversion test; top test ``commit_in_flight``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - One slot's used words, fixed words included, are credited against another slot's lost bytes, so a missing slot is never regranted; rounding over 16 slots does the same.
     - serious
     - The ledger keeps the bytes each sent slot tag carries and caps each outcome's credit at them.
     - ``ledger`` unit test; top test ``ledger_slot_credit``
   * - After a deadline miss, bytes scheduled for an entry that has no tag in the repeated list (or in the empty record) are flushed as possibly delivered, although they were never granted.
     - serious
     - Scheduled bytes of an entry with no tag in the list actually sent move to the backlog at once.
     - ``ledger`` unit test; top test ``miss_backlog``
   * - Reassigning a fronthaul entry to another Alloc-ID or ONU hands the old Alloc-ID's stored reports, carry and backlog to the new one; so does a deactivation and reactivation within the lookahead.
     - serious
     - A generation per entry, changed with its Alloc-ID, ONU, enable or its ONU's active bit, stored with each report; mismatches and the entry's carry and backlog are flushed.
     - ``regs`` generation test; ``predictor`` generation flush; top test ``entry_reassign``
   * - A resync that skips the commit frame leaves the commit pending for ever and every later shadow write refused.
     - serious
     - A pending commit switches at the first build whose frame is at or after the commit frame, wrap-safe, including the build after a resync.
     - ``regs`` commit test; top test ``resync_commit``
   * - Reserving one overhead per candidate before the DBA walks leaves a large part of the frame idle and misses the 97% efficiency target.
     - serious
     - Overhead is charged as each grant that opens a burst is listed.
     - ``dba`` unit test (120 backlogged entries of class 0); top test ``upstream_efficiency``

Review of the four-wavelength section
=====================================

The scheduling of four wavelengths with ONU tuning time changed the
architecture, so its section of the plan had the same review before design
work. The budgets held on recomputation. One more fault was found while the
tests were written and is listed last. Every test named in this table is in
the suite but does not pass yet, because the RTL still schedules one
wavelength (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - An ONU moved at frame Y with a blackout to word 20,000 has no record in Y, so its end distance for Y was FL, and a move back at Y + 1 got no blackout while the ONU was still tuning.
     - serious
     - The blackout end of a move counts as the ONU's last busy word when the end distance is taken, also under the empty record.
     - top tests ``move_back``, ``move_back_small4``
   * - A burst that reaches the OLT at word s leaves the ONU at s - E. A move that raised the delay by 300 words left the ONU 300 words short of its tuning time, while a check on the OLT's words passed.
     - serious
     - The blackout end adds the rise of the delay, ``B = max(0, TUNE_WORDS + E(Y) - E(Y-1) - D)``; the commit check bounds ``TUNE_WORDS`` plus the rise; the tuning gap is checked at the ONU.
     - top tests ``move_delay_rise``, ``move_delay_rise_small4``
   * - A move in the commit that lengthens FL was checked against the new FL alone, which let a burst two frames back come too close, and the end distance could be taken with either frame's FL.
     - serious
     - The end distance uses the FL of frame Y - 1, and the commit check uses the smaller of the active and the shadow FL.
     - top tests ``move_frame_length``, ``move_frame_length_small4``
   * - A move of an ONU that was inactive in frame Y - 1, and the first commit after reset, could be read from the active bits or from the wavelength field.
     - minor
     - A move is a change of ``WAVELENGTH`` between the active copies of Y - 1 and Y, whatever the active bits say; a commit switched in while the block is not running moves no ONU.
     - top tests ``move_reactivate``, ``move_reactivate_small4``, ``move_deactivate``
   * - The blackout test and the collision cuts give different records in either order.
     - minor
     - The blackout test comes first, and an item not placed for a blackout cuts nothing and is flagged nowhere.
     - top test ``move_collision``
   * - Repeats of quiet records might overflow the saved pinned schedule.
     - minor
     - None needed. The saved copy already holds ``FH_ALLOCS * MAX_SPLITS`` records plus the quiet window table, which the wavelengths share.
     - by construction
   * - The rule that the end distance is 0 when the list of Y - 1 is not yet chosen as the build of Y needs it makes the records depend on when the framer takes the previous list. Under slow backpressure the same inputs gave a blackout or none.
     - serious
     - When an ONU moves, the build waits before its pinned placement until the list of Y - 1 is chosen. The wait happens only while an earlier list is still being sent.
     - top test ``move_slow_list``

Code review of release 1.0
==========================

The RTL, the checkers, the formal note, the mutant table and the known issues
of release 1.0 were read once more after the release. Each finding was shown
with a case, and the fixes landed with the four-wavelength work.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The ledger's event queue refused a push when full even in a cycle where its head left, and the emitter's record reports could not wait, so a lost report left an exposure uncreated or a list end unseen.
     - serious
     - A push is taken when an entry leaves. The ledger gives the emitter ``sent_ready`` and keeps two entries for the strobe and the stop, which cannot wait. The specification says no event is lost.
     - ``ledger_queue`` and ``ledger_short_queue`` unit tests; top test ``ledger_queue_peak`` (peak occupancy printed)
   * - Two ledger behaviours that the proofs assumed away (scheduled bytes in the ``build_done`` cycle, a list sent twice for one strobe) were checked nowhere at the top level.
     - serious
     - Every harness assumption that is not a rule of the specification is a concurrent assertion in the checker of the unit that guarantees it; the formal note lists each with its assertion.
     - the packer, emitter, ingest, predictor and ledger checkers in every simulation
   * - Ledger conservation was bounded at 5 cycles and the packer at 23, too short to see a list sent, an outcome or a second build.
     - serious
     - Conservation is split into four equations and runs deeper at one entry; covers show how deep each proof must reach, with the depths stated in the formal note. Neither closes by induction yet (known issue).
     - ``make formal``, ``make formal-deep``
   * - Mutant ``m14`` survived with half of its equivalence argument unproved, which with two waivers exceeded what the requirements allow.
     - serious
     - The second control guarantee is proved by k-induction at small sizes, so ``m14`` is proved equivalent.
     - ``make mutant-proofs``
   * - With the framer ready half the time the block discarded a build as specified, but the scoreboard told the model the strobe was on time, and every later list was one frame off.
     - serious
     - The scoreboard holds a strobe open while a list is owed and follows the list's flags to a build on time, a miss or no list.
     - top test ``upstream_efficiency_small_half``
   * - The pinned placement repeated its cut-and-push and pop actions in two states.
     - minor
     - One decode of the chosen action drives the stack, spill and occupancy in both states.
     - ``packer`` unit tests, ``packer.bmc``, mutants ``m19`` to ``m21``

Review of the protection switching section
==========================================

Switching the schedule between two protected ports changed the architecture,
so its section of the plan had the same review before design work. The
reviewer worked switches through the frame timeline, at limits and mode
changes. The budgets held on recomputation: a build stays near 11,000 cycles,
a forced command written in frame n takes effect at n + 2 at the latest, and
an automatic decision at strobe n at n + 1.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A forced switch at frame 50 with FL 38,880 moves an ONU from ``EQD0`` 1,000 to ``EQD1`` 5,000. Its last burst of frame 49 ends at OLT word 35,720, which is 34,720 at the ONU, and its first burst of frame 50 starts at OLT word 136, which is 34,016 at the ONU. The ONU would send two bursts at once, and no blackout applied because it did not move. A delay raised by a commit does the same.
     - serious
     - Every ONU whose delay rises from Y - 1 to Y is blacked out as a moving ONU is, with the need ``T + E(Y) - E(Y-1)`` (T its tuning time on a move, else 0). The invariant on one ONU's own bursts is checked at the ONU on every frame.
     - the scoreboard's check of one ONU's bursts at the ONU in every test; top tests ``protect_larger_delays``, ``protect_larger_delays_small`` and ``protect_switch_with_commit`` (a switch to larger delays in the frame of a commit)
   * - The decision rules contradicted each other: a forced command for the active port overrode an automatic switch away from a cut port, the rule against an automatic return could keep the block on a newly failed port, and the hold-off count was undefined.
     - serious
     - Forced and automatic requests are independent and can only switch to the port that is not active. A new command replaces a pending one. Each port has a count of consecutive faulted strobes, kept whether or not automatic switching is on and whichever port is active, and every strobe counts. A recovered port does not bring the block back, a new fault of the active port does.
     - top tests ``protect_short_fault``, ``protect_both_faulted``, ``protect_auto_disabled``, ``protect_force_active_port``, ``protect_force_replaced``, ``protect_recover``, ``protect_force_late``, each also on the small build
   * - A writable active-port register had no defined relation to commits. As a shadowed scalar a later commit switched the block back to the cut port, and written directly the switch frame depended on the cycle of the write.
     - serious
     - The active port is read-only status that only a switch changes. The switch registers have no shadow copy and are accepted while a commit is pending.
     - top test ``protect_commit_after_switch``
   * - A forced switch and a commit both for a frame that a resync skips.
     - serious
     - A commit already switches at the first build whose frame is at or after its frame, also after a resync. The forced command follows the same rule.
     - top test ``protect_resync_pending``
   * - The bytes of the build of the switch frame when that build misses its deadline and is discarded.
     - serious
     - The rule for a discarded build in the ledger section already covers them, and the switch section points to it.
     - top test ``protect_miss_at_switch``
   * - The delay and served bit that the ingest uses for a report converted while a switch is pending.
     - minor
     - Those of the port of the latest build started when the report is converted.
     - top tests ``protect_new_port_reports``, ``protect_unranged_onu``
   * - The port of a frame was kept for one frame less than the DBA accepts status reports, so a report of the oldest accepted frame could not be checked for its port.
     - minor
     - The port is kept for the frames of the last ``OUTCOME_FRAMES + 1`` strobes.
     - top tests ``protect_wrong_port``, ``protect_switch_back``
   * - The fault sample depended on the synchronizer's depth, so the model would have had to take it from the design.
     - minor
     - The specification states the depth (``SYNC_DEPTH``). The testbench changes a fault level only more than ``SYNC_DEPTH + 2`` cycles from a strobe, and the model samples the level that the testbench drove.
     - the fault driver's assertion in every test; top tests ``protect_short_fault`` and ``protect_recover`` (strobe counts to the switch)
   * - The tuning commit check took the delay of a port on which the ONU is not ranged, and refused valid commits.
     - minor
     - Only ports on which the ONU is ranged count in the check.
     - top tests ``protect_tuning_unranged``, ``protect_tuning_unranged_small4``

Code review of release 1.1
==========================

The RTL and the synthesis results of release 1.1 were read once more after
the release. Each finding was shown with a case or a run.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - A register or flop-table read was answered with no wait state, so the path ran from the port ``s_apb_paddr`` through the address decode and every table multiplexer into ``prdata_reg``. With ideal clocks ``make synth`` missed the clock by 144.4 ps on its 27 worst endpoints, all on this path.
     - minor
     - Reads take one wait state. The word address and a one-hot select of the read source are registered in the setup cycle, and the selected view is loaded into ``prdata_reg`` in the first access cycle. Writes keep no wait state.
     - ``regs`` unit tests (exactly one wait state on every register, flop-table and unmapped read, none on their writes; the regs checker asserts PREADY low in the first access cycle of a read); ``make synth-dsc_regs``
   * - Each backlogged best-effort Alloc-ID gave up to three list items per build (assured or poll, and one in each class walk). With four timelines the lists reached ``MAX_RECORDS`` and the fill stopped in the last group of the rotation, so ``wavelength_efficiency`` granted 95.67% in its worst frame against the 97% target.
     - serious
     - The DBA lists each best-effort Alloc-ID at most once per build. Its assured or poll grant and its class grants are added into one item at the list position of its first grant, so a later grant costs its words and no burst overhead, and the status-request flag of a poll is kept. Words the packer cannot place are returned from the latest part of the item first.
     - ``dba`` unit tests against their model; top tests ``wavelength_efficiency`` (99.95%), ``wavelength_efficiency_unassured``, ``upstream_efficiency``, ``upstream_efficiency_small``, ``best_effort_fill``; ``worst_case_build``, ``wavelength_build`` and ``record_deadline_full``, whose stimulus now reaches ``MAX_RECORDS`` through fill grants that gap ends break
   * - ``dsc_ledger`` held 748 lines of logic, ``dsc_ledger_control`` 707 and ``dsc_emitter`` 611, past the requirements' guide of about 600 for one file. With protection switching ``dsc_regs_apb`` reached 607 and ``dsc_dba_walk`` 636.
     - minor
     - Each is split by job, with no change of behaviour. The ledger's event intake, record copy, timeout count, accounts and counter readout, the emitter's buffers, list engine, record store and reports, the register unit's control and protection registers and the DBA's share arithmetic and weight sums are modules of their own.
     - ``ledger``, ``emitter``, ``regs``, ``protect`` and ``dba`` unit tests; top tests ``ledger_regrant``, ``ledger_slot_credit``, ``ledger_queue_peak``, ``miss_backlog`` and ``outcome_drops`` in both simulators; ``make formal`` (ledger proofs); the moved rows of ``make mutants``; ``make mutant-proofs``. The register and DBA splits were also shown equivalent to the unsplit files by a sequential equivalence check that is not kept in the project
   * - ``.ci/run`` took 72 minutes on 8 cores and had not been run on two, where it would not have fitted the two hours that CI allows.
     - serious
     - One simulator model per build shared by all tests of the build, Verilator models compiled through the job server with the test bodies unoptimized, the longest runs started first, each mutant stopped at its first killing seed and run against its own test, and the proofs and mutants run beside the tests.
     - ``.ci/run`` timed on 8 cores and under ``taskset -c 0,1`` (README)


Review of the ledger's list binding
===================================

The ledger's rules for held lists, discards and repeats were changed to
follow the list chosen for each strobe, and the change was read once more by
a reviewer who had no part in it, working cases of resyncs back, held lists,
stops and late build starts through the RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - After a resync back, a list of the current frame's number held over the resync ended after the new strobe of that number and ended the deferral of a build discarded for the newest strobe's list, so the repeat of that strobe and the next build's regrant granted the same bytes. An older empty record released such a build at its end, and a strobe kept one beside an open list of the same number.
     - serious
     - Every list choice is queued, a strobe that gets no list with a source of its own, and each deferred build has an owner: the chosen repeat that takes it, or the list chosen for its strobe. Only that list's end, or the choice of a strobe with no list, releases it.
     - ledger unit cases; top tests ``held_discard_build``, ``held_discard_repeat``, ``held_orphan_empty_late``, ``held_orphan_strobe`` (each on the default and small builds)
   * - A build whose commit switch was requested before its strobe but which started inside the block after the strobe was handled was not bound to the strobe's repeat, which exposed none of its bytes while the backlog regranted them.
     - serious
     - A build start carrying the latest strobe's frame queues a late start, which binds the build to that strobe and its chosen repeat and links the entries the repeat has already sent.
     - ledger unit case; top tests ``repeat_binding``, ``repeat_binding_small``
   * - A build that ended with no buffer in the cycle before its strobe was discarded before that strobe, but the emitter held the discard behind a list end, so the ledger saw the strobe first, bound the build to it and let the strobe's repeat take its bytes.
     - minor
     - A discard that a strobe passed in the emitter carries a mark, and the ledger judges it by the strobe before.
     - ledger unit cases; top tests ``held_discard_before_strobe``, ``held_discard_before_strobe_small``
   * - The emitter checker paired a list end with the oldest open strobe of the list's frame number, so after a resync back to the number of a strobe that got no list it stopped a legal run.
     - minor
     - A list end answers the oldest open strobe whose list began; the frame, source and port of that strobe are checked.
     - top tests ``resync_back_held``, ``resync_back_held_random`` (each on the default and small builds)

Reading of the specification against the RTL
=============================================

The specification and the microarchitecture note were read whole once more
against each other, the RTL and the reference model, by a reviewer who had
no part in them, looking for one case that two passages decide differently.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - failing case
     - severity
     - fix
     - covered by
   * - The build of n is requested just before strobe n, and a ``COMMIT`` in its wait states (or ``FORCE`` writes) holds its start past the strobe. Strobe n samples the old port, the build then takes a forced command for n or the automatic request and switches, and its list, built with the new port's served bits and delays, goes out with the old port's ``TDEST``.
     - serious
     - A build whose frame is already current at its start takes neither request, and both stay for the next build (The switch). Builds separates a build's request from its start.
     - registers unit test; top tests ``switch_binding``, ``switch_binding_small``
   * - ``ENABLE`` cleared while a build's commit switch is requested but not granted: the build never runs, its bank is flushed and ``LOAD_FRAME``, the load report and ``BUILD_CYCLES`` keep the frame before, while States says a build in progress runs to its end.
     - minor
     - The time base starts every granted build, and the disable walk waits for its end.
     - time base unit test; top tests ``stop_switch``, ``stop_switch_small``
   * - With the framer holding the empty record of a resync, the build of n - 1 ended and waiting and the build of n starting, Emission gave the build of n no buffer while the block, by the microarchitecture note, sends its list. A repeat being sent gives the same case.
     - minor
     - A repeated list and the empty record of a start strobe, a resync or a missed deadline hold no buffer, and a build takes its buffer when its switch ends (Emission).
     - top tests ``held_orphan_empty_buffer``, ``held_orphan_repeat_buffer``, ``held_orphan_empty_buffer_early`` (each on the default and small builds)
   * - An outcome for a frame closed by the timeout, sent after a resync back to a number before it, was ``OUT_STALE`` by one Ledger bullet and ``OUT_UNKNOWN`` by the corner case for an outcome with no exposure.
     - minor
     - A frame closed by the timeout keeps no exposure, so the corner case decides.
     - top tests ``outcome_timeout_resync``, ``outcome_timeout_resync_small``
   * - A missed strobe whose list is chosen at the end of a held list, after the next build has switched in a commit, is compared with the ``EPOCH`` at the strobe by the model and at the choice by the block.
     - minor
     - The copy is repeated only if it was built under the ``EPOCH`` current when the list is chosen (Deadline and repeat).
     - top tests ``miss_after_commit``, ``miss_after_commit_small``
   * - A ``FORCE`` for S = n + 1 written between strobe n and the start of the build of n + 1 is accepted by Forced switch, while Latency gave S at least n + 2.
     - minor
     - Latency gives the least S by the build start.
     - top tests ``force_at_build_start``, ``force_at_build_start_small``
   * - Back-to-back ``COMMIT`` or ``FORCE`` writes hold a requested build's start, and with it both input streams, past ``HOLD_BOUND``, which Holds gave with no condition on APB traffic.
     - minor
     - Holds adds each write's hold to the bound. The unbounded hold is listed in the known issues.
     - none
   * - Fill returned unplaced words to demand and deficit, Walks returned them by the parts of the item (an item of 10 assured words gives the deficit +10 or +0). The Latency of an automatic switch left out the fault sampling window, and Moves claimed a bound that the ``TUNING`` check does not give for an ONU unranged on its old port.
     - minor
     - Fill, Latency and Moves follow the rule that the RTL and the model already shared.
     - ``dba`` unit test for the fill; no test checks the two sentences
