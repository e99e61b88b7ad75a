=============
Formal proofs
=============

``make -j2 formal`` runs SymbiYosys on the harnesses in ``dv/formal``. Each
harness instantiates one unit with small parameters, drives every input freely
within the unit's contract, and computes the property at the unit's ports. A
harness that needs a value from inside its unit reads it in one block marked
with a capital comment, so that the block can be remapped when the RTL
changes. The same properties run in every simulation as concurrent assertions
of the bound checkers in ``dv/checkers``.

The properties are written as immediate assertions in clocked blocks, because
that is the form the Yosys front end takes into a proof. The scripts map the
units' memories to flops (``memory_map``). The FIFO writes its storage through
one port per entry, and the solvers took such arrays many times slower than
the same state as flops. The harnesses hold their solver-chosen values in
registers that load themselves, so no optimization may run before the
SymbiYosys preparation turns them into free initial values.

Every assumption of a harness is a rule of the specification, a size
reduction, a limit of the proof's scope, or a guarantee of another unit that a
checker asserts in every simulation. The tables under `Assumptions`_ give each
one with its check.

Results
=======

``make formal`` runs the proofs that CI runs, with the cover tasks of the two
port proofs, so that a port proof that could pass vacuously fails there.
``make formal-deep`` runs the other covers that show what each bound
reaches, the deeper bounded runs and the wavelength proof of the packer.

The times of the proofs in ``make formal`` are from one run of ``make -j3
formal`` on the 8-core machine, shared with other jobs at a load average of
about 40, which took 345 s in all. The times of the other runs were taken
with one or two proofs at a time at a load average of 30 to 80. All are
upper figures. At a load of 60 to 80 the packer proof and the credit proof
both ran past the target's time-out of 900 seconds. The times of the two
``emitter_port`` tasks are from a later run of ``make -j1 formal`` at a load
average of 16 to 21, which passed all 11 proofs in 746 s.

.. list-table::
   :header-rows: 1

   * - proof
     - unit and property
     - sizes
     - engine
     - result
     - time
   * - ``fifo.depth3``
     - ``dsc_fifo``: every word taken leaves exactly once, in order and
       unchanged; ``count`` and ``m_valid`` follow the words held
     - ``WIDTH`` 4, ``DEPTH`` 3
     - abc pdr
     - proved
     - 4 s
   * - ``fifo.depth4``
     - the same
     - ``WIDTH`` 4, ``DEPTH`` 4
     - abc pdr
     - proved
     - 6 s
   * - ``reg_slice``
     - ``dsc_reg_slice``: the same, with at most two words held
     - ``WIDTH`` 4
     - abc pdr
     - proved
     - 2 s
   * - ``ledger.conservation``
     - ``dsc_ledger``: ``REPORTED = DELIVERED + FLUSHED + OUTSTANDING`` at
       every cycle, as four equations (`What the bounds reach`_)
     - ``FH_ALLOCS`` 1, ``MAX_SPLITS`` 1, ``OUTCOME_FRAMES`` 1, ``CONTEXTS``
       2, ``QUEUE_DEPTH`` 2
     - smtbmc yices
     - bounded to depth 8
     - 30 s
   * - ``ledger.deep``
     - the same, outside CI
     - the same
     - smtbmc yices
     - depth 18 asked, not finished: no answer at the ninth cycle
     - stopped after 10 min
   * - ``ledger.credit``
     - ``dsc_ledger``: an outcome for a tag that an earlier outcome matched
       credits nothing until the tag is sent again
     - ``FH_ALLOCS`` 1, ``MAX_SPLITS`` 1, ``OUTCOME_FRAMES`` 1, ``CONTEXTS``
       2, ``QUEUE_DEPTH`` 2
     - smtbmc yices
     - bounded to depth 22
     - 189 s
   * - ``emitter.bmc``
     - ``dsc_emitter``: the records of a list leave in increasing start word;
       a begun list never waits 8 cycles for its next beat, and with
       ``TREADY`` low for at most 2 cycles in a row it ends within 40 cycles;
       a begun list keeps its ``m_axis_rec_tdest`` to its last beat while
       ``active_port`` changes freely (proved unbounded by
       ``emitter_port.prove``)
     - ``MAX_RECORDS`` 4, ``COPY_RECORDS`` 2
     - smtbmc yices
     - bounded to depth 20
     - 65 s
   * - ``emitter_port.prove``
     - ``dsc_emitter``: every beat of a list, from the first valid beat to the
       beat with TLAST, carries on ``m_axis_rec_tdest`` the value that
       ``active_port`` had at the latest accepted strobe before the list
       began, for a built list, a repeat and an empty record alike, under any
       back-pressure and with ``active_port`` changing in any cycle
     - ``MAX_RECORDS`` 4, ``COPY_RECORDS`` 2
     - abc pdr
     - proved
     - 23 s
   * - ``emitter_port.reach``
     - the covers of the harness above (`What the bounds reach`_)
     - the same
     - smtbmc yices
     - every cover reached within depth 40
     - 22 s
   * - ``packer.bmc``
     - ``dsc_packer``: every record has a size and lies with its overhead in
       ``[0, FL)``; each record's span starts at or after the end of the one
       before on its wavelength, so no two spans overlap; a grant without
       ``FIRST`` continues the burst before it; a pinned record starts on the
       word and wavelength of the item with its tag
     - ``FH_ALLOCS`` 2, ``MAX_SPLITS`` 2, ``MAX_RECORDS`` 8, ``CACHE_DEPTH``
       2, ``WAVELENGTHS`` 1, ``FL`` at most 32, no moving ONU
     - smtbmc yices
     - bounded to depth 23
     - 345 s
   * - ``packer.deep``
     - the same, outside CI
     - ``FH_ALLOCS`` 1, ``MAX_SPLITS`` 1, ``MAX_RECORDS`` 4, ``CACHE_DEPTH``
       2, ``WAVELENGTHS`` 1, ``FL`` at most 16
     - smtbmc yices
     - depth 40 asked, not finished: no answer at cycle 22 (bitwuzla:
       cycle 11 after 2 minutes)
     - stopped after 10 min
   * - ``packer.wavelengths``
     - the same properties on two wavelengths, and a moving ONU's pinned
       record starts its overhead at or after the ONU's blackout end
     - ``FH_ALLOCS`` 2, ``MAX_SPLITS`` 2, ``MAX_RECORDS`` 8, ``CACHE_DEPTH``
       2, ``WAVELENGTHS`` 2, ``ONUS`` 2, ``FL`` at most 32
     - smtbmc yices
     - bounded to depth 22 (cycle 22, with the repeat case, gave no answer in
       8 minutes)
     - 78 s
   * - ``ingest_port.prove``
     - ``dsc_ingest_sts`` with its port records: a two-beat status report or
       outcome whose ``PORT`` differs from the port of the newest of the last
       ``OUTCOME_FRAMES + 1`` strobes of its frame never raises
       ``status_valid`` or ``outcome_valid``; it is counted as
       ``STS_WRONG_PORT`` when it is well formed and the block is running,
       and as malformed or idle otherwise; ``status_valid`` and
       ``outcome_valid`` rise only in the cycle after the last beat of a
       two-beat message
     - ``OUTCOME_FRAMES`` 4
     - smtbmc bitwuzla
     - proved (k-induction, depth 8)
     - 69 s
   * - ``ingest_port.reach``
     - the covers of the harness above (`What the bounds reach`_)
     - the same
     - smtbmc yices
     - every cover reached within depth 24
     - 4 s

Each proof has its counterpart in a bound checker, which runs in every test
that instantiates the unit:

.. list-table::
   :header-rows: 1

   * - proof
     - checker assertions
   * - ``fifo``, ``reg_slice``
     - ``assert_word_held``, ``assert_word_in_order`` (and, in the FIFO,
       ``assert_count_matches``)
   * - ``ledger.conservation``
     - ``entry[i].assert_conservation``
   * - ``ledger.credit``
     - ``assert_credit_once``
   * - ``emitter.bmc``
     - ``assert_start_order``, ``assert_list_progress``,
       ``assert_tdest_held``; the list bound rests on the fairness assumption
       and is checked in the proof only
   * - ``packer.bmc``
     - ``assert_record_in_frame``, ``assert_record_apart``,
       ``assert_burst_continues``, ``assert_pinned_start``
   * - ``emitter_port.prove``
     - ``assert_tdest_of_strobe``, ``assert_tdest_held``, with the cover points
       ``cover_list_across_switch`` and ``cover_port1_after_port0``
   * - ``ingest_port.prove``
     - ``assert_wrong_port_dropped``, ``assert_wrong_port_counted``,
       ``assert_wrong_port_malformed``, ``assert_wrong_port_cause`` and
       ``assert_output_after_message`` (ingest), with the cover points
       ``cover_wrong_port_dropped`` and ``cover_right_port_passed``
   * - ``packer.wavelengths``
     - ``assert_record_apart``, ``assert_group_order``,
       ``assert_blackout_kept`` (against the unit's own blackout ends) and
       ``assert_blackout_from_choice`` (blackout ends worked out from the list
       choice, as in the proof)

What the bounds reach
=====================

A bounded proof of depth N checks every input sequence of N cycles from reset.
The cover tasks of the same harnesses (``ledger.reach``, ``packer.reach``,
``emitter.reach``, ``emitter_port.reach``, ``ingest_port.reach``) find the
shortest traces to the events below. A cover task fails if one of
its covers is not reached within its depth. ``ledger.reach`` (depth 20) took
52 s and ``packer.reach`` (depth 40, at the sizes of ``packer.deep``, on the
wavelength packer) 856 s.

.. list-table::
   :header-rows: 1

   * - event
     - first cycle
     - reached by
   * - ledger: a matched outcome
     - 14
     - ``ledger.credit``, ``ledger.deep``
   * - ledger: a second outcome for the same tag judged
     - 17
     - ``ledger.credit``
   * - ledger: a list sent, an outcome credited and the rest of its bytes
       regranted to the next build
     - 17
     - none yet; ``ledger.deep`` is set to reach it
   * - packer: the first record, the first pinned record
     - 19, 22
     - ``packer.bmc``
   * - packer: a full list of ``MAX_RECORDS`` (4) records
     - 22
     - none yet; ``packer.deep`` is set to reach it
   * - packer: the end of the first build
     - 21
     - none
   * - packer: the first record of a second build
     - 39
     - none yet; ``packer.deep`` is set to reach it
   * - emitter: the end of the first list, the second record of a list, the
       end of a list on port 1 (``emitter.reach``, depth 40, 3 s)
     - 9, 8, 9
     - ``emitter.bmc``
   * - emitter: a built list of more than one record, a repeat and an empty
       record, each ending after a TREADY stall and a change of
       ``active_port`` inside it (``emitter_port.reach``)
     - 15, 19, 11
     - ``emitter_port.prove``
   * - emitter: a built list, a repeat and an empty record, each ending on the
       other port than the list before it, and a list on port 1 that follows
       one on port 0
     - 17, 18, 17, 16
     - ``emitter_port.prove``
   * - ingest: a wrong-port drop of a frame sent on port 0 and of one sent on
       port 1, and one of a frame whose record is the oldest held
       (``ingest_port.reach``)
     - 4, 4, 7
     - ``ingest_port.prove``
   * - ingest: a status report and an outcome of a frame sent on port 1, and
       an outcome of a frame sent on port 0, each passed with its right port
     - 4, 4, 4
     - ``ingest_port.prove``

Ledger
------

Conservation is checked as four equations per entry, whose sum is the
checker's equation:

* ``REPORTED`` equals the report pulses counted by the harness;
* the bank flushes equal the flush pulses counted by the harness;
* the bytes scheduled so far equal the bytes in the build contexts and
  exposures plus the bytes that have left them (list moves, credits and
  closures);
* the bytes that have left equal ``DELIVERED``, the own flushes, the backlog,
  the regrants handed out and the bytes on their way between them.

With the single equation, yices gave no answer at the sixth cycle in 13
minutes, and bitwuzla, boolector, btormc and abc bmc3 stopped at the fifth or
sixth cycle in the few minutes each was given, at one entry as at two. A run
with only reports and flushes driven, and one comparing only the low four
bits, stopped at the same cycle, so the cost lies in adding up the pulses of
several cycles in different orders on the two sides. Split this way, each
equation is built in the order the ledger builds its own counts: the first
two pass 20 cycles in under a minute, and the last two reach the ninth cycle
in about two minutes.

The split found a case outside the former contract: a list move registered in
the cycle before a ``build_start`` waited over that cycle, and a generation
flush in the ``build_start`` cycle itself then dropped it. At the top level the
flush pulse comes with ``switch_grant`` and the build starts a cycle later, so
this cannot happen there. The harness assumes no flush in a ``build_start``
cycle, and ``assert_flush_apart_from_start`` checks it in every simulation.
Since the regrant takes two cycles after ``build_start``, no list move waits
any more, and such a flush leaves the build no regrant instead. The harness
also assumes that the bound does not change in the cycle after
``build_start``, and counts the regrant two cycles later than before.

k-induction was tried three times on conservation. At depth 2 and at depth 8
with the single equation it failed on states that no run can reach: the
harness's own pulse registers out of step with the ledger's input registers,
then a build context selected for a build while marked deferred, with totals
that no build of 18 bits can hold. With the split equations, depth 6 and the
invariants below it got further, and stopped at a list end whose remembered
build context is already free and taken by the next build. Closing it needs
further invariants of the control's remembered contexts, the exposure slots
and the event queue, so conservation stays bounded. The invariants written so
far hold in every simulation as assertions of the ledger checker:

.. list-table::
   :header-rows: 1

   * - invariant
     - checker assertion
   * - a free build context holds no bytes
     - ``assert_free_context_empty``
   * - the context being filled holds no more of an entry than the bytes
       scheduled for it since ``build_start``
     - ``assert_filling_bounded``
   * - exactly the context of the running build is building and takes the
       scheduled bytes, and one is held whenever a build runs
     - ``assert_filling_context_building``, ``assert_building_with_build``
   * - a context looked up for a list end, a discard or a release is still
       ended or deferred when the step acts on it
     - ``assert_looked_context_held``

Packer
------

The deep task narrows the packer to one entry with one split, four records
and a frame of at most 16 words, so that a full list and a second build fit
in fewer cycles. It does not help the solver much: at both sizes the time per
cycle grows sharply from about cycle 22, where the fill writes its first
records.

The wavelength task drives two wavelengths and two ONUs. The harness follows
the blackout rule of the specification where the list chosen for the
previous frame is that frame's own build or a repeat. For its own build it
keeps each ONU's last busy word, and a moving ONU's blackout end is its
tuning need less the end distance. A repeat ends every ONU at ``FL``, so the
blackout end is the whole tuning need. Moves are assumed only after such a
list choice, so empty records are left out. A blackout drop is reachable at
cycle 17 (a repeat chosen before the first build), and a pinned record of a
moving ONU at cycle 29. ``assert_blackout_from_choice`` in the packer checker
checks the own-build case in every simulation and skips the others.

k-induction was tried twice on ``packer.bmc``, at depth 4 and at depth 10.
Both failed on states in which the fill or the readout still writes records
of an earlier build after the next ``build_start``. Closing it needs
invariants that tie the harness's build to the placement stack, the cache, the
readout and the fill (among them that the stack is in start order with
disjoint spans, of which the checker has ``assert_stack_ordered`` for the top
two entries). They have not been written.

Ledger control
==============

The equivalence proof of mutant ``m14`` rests on two guarantees of the ledger
control, proved by k-induction at depth 2 on the whole ledger with
``FH_ALLOCS`` 4, ``MAX_SPLITS`` 4, ``CONTEXTS`` 2 and ``QUEUE_DEPTH`` 4
(``dv/mutants/m14_control.sv``, run by ``make mutant-proofs``):

* a slot is allocated only with no outcome for it in the match pipeline;
* an entry of a slot receives a tag copy only after its first record in that
  slot since the slot's allocation.

The second closes with these invariants, each also an assertion of the ledger
checker:

.. list-table::
   :header-rows: 1

   * - invariant
     - checker assertion
   * - the copy pipe holds only entries whose first record in a live slot has
       been seen
     - ``assert_copy_pipe_recorded``, ``assert_copy_after_first``
   * - every entry marked seen by the open list has had its first record in
       the list's live slot, except during a stop
     - ``assert_list_recorded``
   * - a queued record carries its entry index and the matching one-hot
       select, and never a stop with it; the stored events between the read
       and write pointers do the same
     - ``assert_head_entry`` (the head only)
   * - no phase is marked done without a queue head; a record phase comes
       only with its list open; stop steps run only with a stop at the head
     - ``assert_phases_cleared``, ``assert_record_in_open_list``,
       ``assert_stop_at_head``

Assumptions
===========

Ledger
------

.. list-table::
   :header-rows: 1

   * - assumption
     - kind
     - check
   * - builds run one at a time
     - guarantee of the time base
     - ``assert_start_when_idle`` (packer), ``assert_build_start_idle``
       (emitter)
   * - ``scheduled_valid`` comes only inside a build, not in the
       ``build_start`` or ``build_done`` cycle
     - guarantee of the packer
     - ``assert_scheduled_inside_build`` (packer)
   * - ``scheduled_bytes`` and an entry's scheduled bytes in one build stay
       below ``2**18``
     - guarantee of the packer
     - ``assert_scheduled_per_build`` (packer)
   * - report, flush and scheduled indices name fronthaul entries
     - guarantee of the predictor and the packer
     - ``assert_report_entry``, ``assert_bank_flush_entry`` (predictor),
       ``assert_scheduled_entry`` (packer)
   * - a build starts only with a build context free
     - guarantee of the time base and emitter (at most four of six in use)
     - ``assert_context_for_build`` (ledger)
   * - no generation flush in a ``build_start`` cycle
     - guarantee of the registers and time base
     - ``assert_flush_apart_from_start`` (ledger)
   * - ``cfg_fh_regrant_bound`` unchanged in the cycle after ``build_start``
     - guarantee of the registers and time base
     - ``assert_bound_steady_after_start`` (ledger)
   * - strobes come at least ``MIN_STROBE_SPACING`` apart, so at most one
       falls inside the depth
     - rule of the specification
     -
   * - the list that follows the strobe carries the strobe's frame in
       ``sent_frame`` and ``list_frame``, and it is the only list for that
       strobe
     - guarantee of the emitter
     - ``assert_list_for_strobe``, ``assert_list_frame_of_strobe``,
       ``assert_list_one_frame`` (emitter)
   * - the list is chosen two cycles or more after its strobe, with the
       strobe's frame
     - guarantee of the time base and emitter
     - ``assert_choice_after_strobe``, ``assert_choice_late_right`` (moves)
   * - the list's records and end come two cycles or more after its choice,
       with its frame and source, no list follows a choice of source 3 (no
       list), and only a list from a build or a repeat sends pinned records
     - guarantee of the emitter
     - ``assert_record_after_choice``, ``assert_end_after_choice`` (moves)
   * - a list report, record or discard comes only while ``sent_ready`` is
       high
     - scope: a report shown without room is ignored by the ledger and held
       by the emitter
     - ``assert_sent_held``, ``assert_list_done_held``,
       ``assert_discard_held`` (emitter)
   * - outcomes and sent records are at least two cycles apart,
       ``list_done`` comes with a ``sent_valid`` and never with
       ``build_discard``
     - guarantee of the ingest and the emitter
     - ``assert_outcome_apart`` (ingest), ``assert_sent_apart``,
       ``assert_list_done_with_record``, ``assert_discard_alone`` (emitter)
   * - no outcome during a build, and none within 6 cycles before
       ``build_start`` or 5 cycles before a ``cfg_fh_flush`` pulse
     - guarantee of the time base
     - ``assert_outcome_outside_build``, ``assert_outcome_before_start``,
       ``assert_outcome_before_flush`` (ledger)
   * - frame numbers below 8, ``ledger_flush_bytes`` below ``2**16``, the
       carry pulses and the counter readout unused
     - size reduction
     -

The moves checker is bound to ``dsc_top``, because these rules join the time
base, the emitter and the ledger. It pairs every choice with the oldest
accepted strobe still without one, and every record and list end with the
oldest list begun and not yet ended. For every choice,
``assert_choice_late_right`` also checks that a choice counted late, because
a strobe came in its report cycle or the one before, has exactly that one
strobe after its own, and that any other choice has none. The ledger takes
the binding of the strobe before the newest for a late choice, and hands it
the builds deferred for that strobe, and the harness, with one strobe in its
depth, cannot see this case.

The ledger also needs a rule that the harness leaves free: a list from a build
finds its build ended in the build contexts when its choice is looked up, in
the cycle after the report. ``assert_choice_build_ended`` (moves) checks that
an ended build of the list's frame is found, and ``assert_choice_build_own``
that the intake picks the build that the emitter began the list from, with
the builds numbered as they start. The checker reads the list begin and the
build buffers of the emitter, and the context allocation and the intake's pick
of the ledger, through its bind. Neither assertion has an exception. A build
that finds no free context leaves nothing to find, as in the unit test
``ledger_no_context``, and ``assert_context_for_build`` rules that out at the
top level.

The credit check watches one tag (frame, entry, slot) held in a register with
no reset, so the solver chooses it. Outcomes for the tag are judged 4 cycles
after ``outcome_valid``, when the ledger pulses ``OUT_DUPLICATE``,
``OUT_STALE`` or ``OUT_UNKNOWN`` for a dropped one, and a credit reaches
``DELIVERED`` one cycle later. Each sending of the tag opens a new exposure,
so an outcome counts as a repeat only if no sending of the tag came between
the arrival of the matched outcome and its own. A list sent twice for one
strobe would let a second outcome be credited against the newer exposure;
the emitter never does this, as ``assert_list_for_strobe`` checks.

Packer
------

.. list-table::
   :header-rows: 1

   * - assumption
     - kind
     - check
   * - the configuration holds while a build runs and passes the commit
       checks: a frame length that is not 0, ``MIN_GRANT`` not 0, enabled
       quiet windows inside the frame, not empty, and in increasing start
       order and apart within one wavelength
     - rule of the specification
     -
   * - builds run one at a time; both input streams hold a beat until it is
       taken
     - guarantee of the time base, splitter and DBA
     - ``assert_start_when_idle``, ``assert_pin_held``, ``assert_be_held``
   * - pinned items come only inside a build and before their end beat, in
       (wavelength, start) order with ties by index, each with a fronthaul
       index and the next slot number of its entry, starting at least one
       overhead into the frame and ending its cap inside it, with words and
       bytes as the split rule gives them
     - guarantee of the splitter
     - ``assert_start_order``, ``assert_wavelength_range`` (splitter),
       ``assert_pin_in_frame`` (packer)
   * - an entry's next item starts at least its cap plus its overhead after
       the previous one, with the same ONU, profile and wavelength
     - rule of the specification
     -
   * - the best-effort list comes only after ``dba_start`` and before its end
       beat
     - guarantee of the DBA
     - ``assert_beat_in_list`` (DBA), ``assert_one_list`` (packer)
   * - an ONU is on one wavelength in a build, and ``cfg_onu_tune_need`` is
       at most ``FL``
     - rule of the specification
     -
   * - the list comes grouped by wavelength in the frame's group order, and a
       moving ONU gets no list grant
     - guarantee of the DBA
     - ``assert_group_order``, ``assert_item_wavelength``,
       ``assert_no_moving_grant`` (DBA)
   * - a move follows a list choice of the previous build's own list
     - scope of the wavelength proof, which leaves repeats and empty records
       out
     -
   * - ``FL`` at most 32, overheads at most 3 words, pinned items of fewer
       than 256 bytes, list grants of fewer than 64 words, two ONUs
     - size reduction
     -

The pinned-start check watches one (entry, slot), chosen by the solver, and
remembers the start word and wavelength of its item in the build.

Emitter
-------

.. list-table::
   :header-rows: 1

   * - assumption
     - kind
     - check
   * - builds run one at a time and write at most ``MAX_RECORDS`` records,
       only inside the build and in increasing start word, with
       ``record_write_pinned`` set for pinned and quiet records
     - guarantee of the packer
     - ``assert_record_count``, ``assert_pinned_kind``,
       ``assert_record_apart`` (packer), ``assert_record_in_build``
       (emitter)
   * - strobes come at least ``MIN_STROBE_SPACING`` apart, and
       ``strobe_kind`` is start, normal or resync
     - rule of the specification
     -
   * - ``TREADY`` is low for at most 2 cycles in a row while ``TVALID`` is
       high
     - fairness of the proof only; the list bound of 40 cycles for 4 records
       follows from it
     -
   * - ``sent_ready`` is high
     - scope: the wait for the ledger's queue is left out of the proof
     - ``assert_one_report_owed`` (emitter)

``active_port`` has no assumption and may change in any cycle, also inside a
list.

Emitter port check
------------------

``emitter_port.prove`` has no assumption and reads nothing inside the
emitter. Every input is free: strobes of any kind in any cycle, builds and
record writes with no contract, ``running``, reset, ``TREADY``,
``sent_ready`` and ``active_port``. The harness checks two things:

* the first valid beat of a list carries the port of its strobe, which the
  harness samples from ``active_port`` at every accepted strobe
  (``strobe_event`` with ``running``);
* every later cycle up to the beat with TLAST keeps the TDEST of the first
  beat.

The specification gives every list the port of its strobe, whether it is
built, repeated or empty. A built list also goes to the port its build was
started on, because at the top level the active port moves only with a
build's decision (``assert_port_with_decide`` in the register checker). The
harness leaves ``active_port`` free instead, so it checks the strobe rule
alone and does not rely on that guarantee.

The strobe of a list is the latest one accepted before the list begins, and
the begin is not seen at the ports. The first beat is valid exactly 5 cycles
after it (``FIRST_BEAT_LATENCY`` in the harness and in the checker): the read
issue, two RAM stages, the prefetch queue and the output register. The harness
therefore delays its copy of the strobe port by 5 cycles and compares the
first beat with that. A strobe accepted within those 5 cycles waits for the
next list. The latency is not assumed. With the constant set to 6, the proof
fails at cycle 12 on a strobe that falls between the begin and the first beat,
so a change of the pipeline must change the constant with it.

abc pdr finds the inductive invariant itself, so the harness states no
invariant of the list engine or the stream pipeline and needs no change when
lines move inside them, as long as the first beat keeps its latency. The
covers tell the three kinds of list apart by ``list_source`` in the cycle
after the TLAST beat.

Ingest port check
-----------------

The harness leaves every input of the status path free: beats, holds,
``running``, reset, and strobes in any cycle, also in the cycles of a
message's own beats. It has no assumption. It watches one frame chosen by the
solver and keeps, for the newest strobe of that frame, its port and the number
of strobes since, so the window of ``OUTCOME_FRAMES + 1`` strobes is a
counter. A message ending with ``strobe_event`` is checked with that strobe
counted, as the specification's rule gives for a message whose last beat comes
after the strobe's own cycle.

Whether a wrong-port message must be counted as ``STS_WRONG_PORT`` is worked
out in the harness from the message formats of the specification (``TYPE`` 2
or 3, reserved bits 0, and for an outcome ``USED`` at most ``GRANTED`` and 0
when missing), not taken from the unit's own check. Messages of one beat or
of three or more are malformed and are not checked for their port.

Each port proof was run against copies of the RTL with a planted fault, and
failed as it should:

* the list engine taking ``active_port`` into ``list_port_reg`` once the last
  read of a list has issued (``emitter_port.prove``, at cycle 11 on the
  strobe port, and at cycle 13 on the held TDEST before the strobe port was
  checked);
* the list engine taking ``active_port`` into ``list_port_reg`` when a list
  begins, instead of the waiting strobe's port, and the waiting strobe's port
  following ``active_port`` in every cycle (``emitter_port.prove``, on the
  strobe port at cycles 13 and 9);
* the status path passing a wrong-port status report to the DBA, counting a
  wrong-port message as malformed, and the port check taking the oldest
  matching record instead of the newest (``ingest_port.prove``, each at
  cycle 4).

In the simulator the first fault also fired ``assert_tdest_held`` in the emitter
unit test (``emitter_small``, seed 4), the port taken at the begin of a list
fired ``assert_tdest_of_strobe`` in every seed of ``emitter`` and
``emitter_small``, and the wrong-port message counted as
malformed fired ``assert_wrong_port_counted`` in the ingest unit test
(``ingest_small``, seed 1).

With the proof depth at 3, the first two ingest faults ended as UNKNOWN
rather than as a failure with a trace, because a wrong-port drop first comes
at cycle 4. The depth is now 8, so the base case reaches every cover of the
harness.

Internal signals
================

The ledger harness reads inside its unit in the block ``LEDGER INTERNALS`` of
``dsc_formal_ledger.sv``, and the conservation assertion of
``dsc_ledger_checker`` takes the same signals through its bind:

* the accounts ``reported_flat``, ``delivered_flat``, ``flushed_bank_flat``,
  ``flushed_own_flat`` and ``backlog_flat``;
* the places ``scheduled_totals`` (build contexts) and ``exposure_remaining``;
* the bytes on their way between places: ``delivered_valid``,
  ``delivered_index``, ``delivered_bytes``, ``closed_valid``, ``closed_index``,
  ``closed_bytes``, ``moving_flat`` and ``closing_flat``;
* the list moves out of the places, ``exposure_backlog``, ``exposure_flush``,
  ``control_backlog`` and ``control_flush``;
* the input registers ``report_select_reg``, ``report_bytes_reg``,
  ``bank_flush_select_reg``, ``bank_flush_bytes_reg``,
  ``scheduled_select_reg`` and ``scheduled_bytes_reg``, and ``free_found`` of
  the build contexts.

The ingest harness reads, in its block ``INGEST INTERNALS``, the records
(``valid_reg``, ``frame_reg``, ``port_reg``) and the header matches
(``match_reg``) of ``dsc_ingest_port``, and ``header_reg`` and ``beats_reg``
of ``dsc_ingest_sts``. Its invariants tie them to its own state: the unit's
beat count and the header's frame, port, type and reserved bits equal the
harness's, each match bit equals the compare
of its record with the header, the watched frame's newest record sits at the
harness's count and no newer record holds that frame, and the valid records
are contiguous from the newest. With the tie of a held beat to a seen header
left out, induction failed on a state that no run reaches, and abc pdr with
no invariant had not finished after about two minutes. With the invariants,
yices closed the induction in 54 s on a lightly loaded machine and in 14
minutes at a load average of 45, where bitwuzla took 4 s, so the proof runs
on bitwuzla.

The credit check also depends on the outcome pipeline's latency of 4 cycles to
the drop events and 5 to ``DELIVERED`` (``MATCH_LATENCY`` in the harness and in
the checker). The control guarantees of ``m14`` read the list state and the
phase flags of ``dsc_ledger_control``, the copy pipe of ``dsc_ledger_copy`` and
the event queue of ``dsc_ledger_intake``.

DBA wavelengths
===============

The equivalence proof of mutant ``m37`` rests on one guarantee of the DBA:
in a build with fewer than four wavelengths, the walk's capacity of every
wavelength value above the last one stays 0. It is proved by k-induction at
depth 3 on the whole DBA with ``ONUS`` 4, ``ALLOCS`` 8, ``FH_ALLOCS`` 2,
``OUTCOME_FRAMES`` 2 and ``WAVELENGTHS`` 1 and 2
(``dv/mutants/m37_wavelength.sv``, run by ``make mutant-proofs``). The
invariants that close it are:

* before the initialization clear has ended, only the clear runs, and no
  preparation, walk or RAM read is in flight;
* every state RAM entry that the clear has written holds a wavelength below
  ``WAVELENGTHS``, and so do the RAM's read path, the walk's stages from 3 to
  9 and the preparation's stages 3 and 4 wherever they hold an entry;
* a grant candidate in stage 8 never selects a wavelength above the last.

The walk's ``s8_candidate_reg`` is reset for this proof to hold from the first
cycle after a reset of one cycle. Without the reset a stale candidate could
write such a capacity in that cycle, which the next ``list_begin`` overwrote
before any walk read it.

Not covered
===========

Only the FIFO, the register slice, the emitter's TDEST property, the ingest
port check, the two ledger control guarantees and the DBA wavelength
guarantee are proved unbounded. The block as a whole has no proof.

The emitter proof runs with ``MAX_RECORDS`` 4 and ``COPY_RECORDS`` 2, far
below the builds' sizes. The ingest proof runs at ``OUTCOME_FRAMES`` 4, the
value of every build.
