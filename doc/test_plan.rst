=========
Test plan
=========

We verify Discus-DBA from its ports. The top-level testbench drives the block
with bus-functional models, hands every accepted message, register access and
strobe to the transaction-level reference model, and compares every list of
records the block sends with the list the model computes for the same strobe.
The model and the tests are written from the specification (*Discus-DBA
interface*); where they disagree with the block, the specification decides
which side is fixed.
The hardest units also have testbenches of their own, each against a model of
its part of the specification.

Testbench
=========

The top-level testbench (``tb_dsc_top``) holds these models around ``dsc_top``:

.. list-table::
   :header-rows: 1

   * - model
     - role
   * - ``dsc_apb_master``
     - APB4 accesses for the tests, with wait states and PSLVERR
   * - ``dsc_du_source``
     - the distributed unit's advance reports, with random gaps
   * - ``dsc_onu_model``
     - ONU queues: fronthaul data at its announced word, best-effort backlog,
       burst dropouts, the fronthaul wait measurement. Each ONU sends on one
       wavelength at a time and checks its own tuning gap
   * - ``dsc_burst_receiver``
     - one receiver per wavelength, each giving one outcome per granted
       record of its map and the ONUs' status reports. The receivers' messages
       are merged into the one status stream, released a random number of
       strobes after the list, in random order
   * - ``dsc_framer``
     - strobes with frame number and deadline, record sink with random,
       alternating or stalled ready. Each list is split into one map per
       wavelength, and the framer checks every map's start-word order and
       the order of the groups
   * - ``dsc_tod_source``
     - time of day near the exact start of each frame
   * - ``dsc_scoreboard``
     - the reference model, list comparison and the per-frame invariants
   * - ``dsc_cover``
     - the cover points below
   * - ``dsc_list_capture``
     - every list sent, in order, with its port and the cycles of its first
       and last beats, for the tests that hold lists at the framer
   * - ``dsc_hold_watch``
     - for each interval between strobes, the first cycle with the advance
       stream ready and the cycles in which the status stream was ready or
       held a waiting beat

A test is a module ``test_<name>`` in ``dv/tests`` that calls the
testbench's tasks once ``+test=<name>`` selects it. Every test of a build is
compiled into one testbench, so Verilator builds one binary per build. A test
runs on fixed seeds and passes only when its last line is ``TEST PASSED``. Strobes come at the earliest cycle at which the
specification's build and hold bounds put the build before its deadline,
unless a test asks for a miss or an open strobe, whose outcome the scoreboard
reads from the list's ``MISS`` flag.

A strobe is also open when a list was still owed at the strobe before it.
The build of its frame may then have started while a list from a build was
being sent and another ended build waited, and such a build is discarded.
The emitter then waits for the deadline, so the list is a missed one, or the
next strobe comes first and the strobe gets no list. A resync while a list
is still owed is open too, because its empty record waits behind that list
and the next strobe may take its place. The scoreboard holds every message and
access after an open strobe until its list begins, or until the next strobe
shows that it gets none, then tells the model which way the block went and
hands it the held events in port order.

An open strobe that waits behind other lists has its list chosen when the
last of them ends, and the first beat may follow up to 16 cycles later. If
those lists have all ended by the next strobe, a list ending in the strobe's
own cycle included, the strobe before may already have its list. The
scoreboard then holds the next strobe back from the model as well, with the
events after it, until the first record of the next list. Its ``FRAME``
shows which strobe took the list, and the held strobe becomes the open one.
If the two strobes carry the same number, the scoreboard cannot tell them
apart and gives the list to the next strobe. After a resync to an earlier number
one frame number can be built twice under different tables, so each list is
checked against the configuration of the build it was chosen from.

Where a discarded build's bytes go depends on when it was discarded, so the
scoreboard tracks the emitter's buffers from what it sees at the ports:

* The build after strobe s has no buffer when the list of s still waited
  at the end of the advance hold after s behind a list from a build, and
  the build of s was kept for its list (its list was later sent, or it got
  none and had a buffer and ended before s). An empty record or a repeat in
  front of the list of s holds no buffer, so the build after s then has one.
  Where the kind of the list in front is not known, the case is left open.
* A build ended before its own strobe when that strobe came more than
  ``BUILD_BOUND`` cycles after the end of the advance hold before it, which
  the build's start precedes. If an ONU is blacked out in the model's build,
  the bound counts from the list choice of the strobe before, and a build
  whose previous strobe got no list ended after its own strobe.
* The status stream stays held after a strobe until the next build has
  ended. A build ended before its own strobe when the status stream was
  ready at some cycle since the strobe before, and had not ended when a
  status beat waited from at least 64 cycles before its strobe with the
  stream not ready since the strobe before.
* A build with no buffer that ended before its strobe was discarded before
  it. The model hears of it ahead of that strobe and moves its bytes to the
  backlog at once, and a repeat of its frame exposes none of them. Any other
  build of a strobe that gets no list is discarded at the next strobe, after
  the build that started in between.
* A missed list that begins after the advance hold of its strobe has ended
  ends after the next build has started. The bytes of its discarded build
  that it does not expose then reach the backlog after that build, and the
  model holds them back from its regrant.

The scoreboard fails a run where the block sends the list of a build that
these rules discard, misses the list of a kept build that ended before its
strobe, or where the rules leave open whether a build that scheduled bytes
was discarded before its strobe.

A build start waits for a ``COMMIT`` access in its wait states, and the
earliest start is in the cycle after the strobe. The scoreboard hands a
``COMMIT`` write to the model ahead of the build after the latest strobe when
the access was set up at or before that strobe and was still in its wait
states in the cycle after it. The model then holds that build back while it
checks the write, so an accepted commit is switched in at that build. A write
set up after the strobe comes after the build once the advance stream has
been released, because the release needs the build to have started, or once
``HOLD_BOUND`` cycles have passed. In between, and for an access that ends in
the cycle after the strobe, the order is free. The scoreboard then holds
every later event until the next ``COMMIT_STATUS`` read, whose ``PASSED`` bit
shows which way the block went. Until the advance hold after a strobe has
ended, the model's ledger conservation check after each list runs without
the waiting build.

A build start also waits for a ``FORCE`` write in progress. A ``FORCE`` write
set up at or before the strobe goes to the model ahead of the build after it.
One set up after the strobe, before the advance hold has ended, matters only
when its S is the frame of that build, which the late check accepts before
the build and refuses after it. The scoreboard then holds every later event
until the next ``PROTECT_STATUS`` read, whose ``FORCE_REFUSED`` bit shows
which way the block went.

A build requested before the strobe of its own frame can start after that
strobe, held by a ``COMMIT`` or ``FORCE`` write or by the cycle after the
strobe, and it then takes no port request. The ports show that the build of
n started before strobe n only when the advance hold after strobe n - 1 ended
before strobe n. Otherwise, if that build would switch the port, the
scoreboard holds strobe n until its list begins. A ``TDEST`` of the old port
tells the model that the build started after the strobe, and the model then
builds it on the old port and keeps the request or command for the next
build. A strobe that gets no list in this case fails, because nothing then
shows the side.

A missed list is repeated only under the ``EPOCH`` of its choice, which
comes at the deadline or at the end of the lists in front, whichever is
later. For a strobe held until its list begins, the scoreboard tells the
model that the next build started before the choice when the advance hold
after the strobe ended by then, and that it started after when the choice
came by the cycle after the strobe. In between the order is open. The first
record then shows which way the block went, because it is the empty record
where the next build switched before the choice and the copy would otherwise
be repeated. A missed strobe that the model hears of at the strobe is taken
to be chosen before the next build starts.

A test may set ``loose_counter_reads`` to read the error counters, the
histogram bins, ``REPORTED``, ``DELIVERED`` and ``FLUSHED`` of the ledger and
the low words of the statistics while they are updated. The specification
lets such a read return the count of any cycle of the access, but it does not
bound the time from a message to its count. The scoreboard therefore checks
the weakest rule that software can rely on:

* the value is at most the model's count after every message accepted up to
  the cycle that ends the access;
* it is at least the value of the previous read of the same word, so a count
  never runs backwards;
* it is at least the model's count at the latest strobe whose advance hold had
  ended by the setup cycle, because every message accepted before a strobe is
  applied before the build after it reads any state.

These bounds do not allow for saturation or a wrap of the low word, so a test
that uses them keeps every count small. ``OUTSTANDING`` rises and falls and
the statistics high words come from the latch, so both are still compared
exactly.

The block latches the load report at the end of every build, and the ports
show that end only by the status hold after the strobe, which lasts until the
build has ended. The model makes each build's report when it runs the build
and keeps it back until the scoreboard knows that the build has ended:

* A load report read set up after the status hold of the latest strobe has
  ended, with no strobe during the access, must return the report of the
  latest build.
* Any other read may return the report latched before or that of any build
  started since. A read that shows a newer report latches it, so later reads
  cannot go back.
* A strobe whose status hold ended before the next strobe latches every
  report built before that strobe.

The model applies a stop at the write that clears ``ENABLE``: the build in
progress runs and is discarded, and every held byte is flushed. The block
takes bounded time over the same work, so the scoreboard keeps three bounds
from that write, with the read rule that a read set up in cycle s returns the
state of cycle s + 1:

* ``RUNNING`` reads 0 from ``4 * FH_ALLOCS + 48`` cycles, plus one per report
  that the model still holds in its banks, after the later of the write and
  the end of the build in progress. The ports bound that end by
  ``BUILD_BOUND`` after the advance hold, or after ``HOLD_BOUND`` and the
  reports that the strobe may flush if the hold had not ended, and a status
  stream that was ready since the strobe shows no build in progress. Until
  then ``RUNNING`` and ``FLUSHED_REPORTS`` may show either value, but a
  ``RUNNING`` read as 0 closes the window for every later read.
* ``FLUSHED`` and ``OUTSTANDING`` of every entry lie between their values
  before and after the stop until 256 cycles after the fall, counted from the
  first read that showed 0, or from the bound above if none did.
* A start strobe less than ``ALLOCS + 4`` cycles after the fall fails the
  run, since the best-effort state may not yet be clear.

No input beat may move after the write while ``RUNNING`` still reads 1. The
model does not follow the counters, histogram bins and load report that the
build in progress updates during the stop walk, so the tests read them only
after ``RUNNING`` has fallen, which comes after that build's end.

Wavelength helpers
------------------

The wavelength tests use these testbench functions and tasks of
``tb_dsc_top``. The setters change the test's configuration only, which the
test then writes and commits as any other change, so an ONU moves at the build
that switches that commit in.

.. list-table::
   :header-rows: 1

   * - name
     - use
   * - ``set_onu_wavelength(onu, wavelength, tune_words)``
     - the ONU's ``WAVELENGTH``, and ``TUNE_WORDS`` when given
   * - ``set_tune_words(onu, words)``
     - the ONU's ``TUNE_WORDS``
   * - ``set_quiet_wavelength(window, wavelength)``
     - a quiet window's ``WAVELENGTH``
   * - ``spread_onus(offset)``
     - ONU o on wavelength ``(o + offset) mod WAVELENGTHS``
   * - ``random_moves(changes, tune_max)``
     - random moves with ``TUNE_WORDS`` that pass the tuning check
   * - ``tuning_fits(previous, next, onu)``
     - the tuning commit check for one ONU
   * - ``read_load_report(wavelength, words)``, ``read_load_frame(frame)``
     - the load report over APB, after the builds have settled
   * - ``expected_load_report(wavelength, words)``, ``expected_load_frame()``
     - the model's load report of the latest build known to have ended
   * - ``expected_blackout_drops()``, ``expected_blackout_end(onu)``, ``expected_moving(onu)``
     - the model's ``BLACKOUT_DROP`` count, and the blackout end and move of
       an ONU in the latest started build
   * - ``sent_records_on(frame, wavelength, records)``
     - the records of one wavelength that the block sent for a frame

The tuning table is written only where it changes, so a test that moves no ONU
never accesses it.

Wavelengths in the reference model
----------------------------------

The model follows the specification's wavelength rules at the transaction
level:

* The ONU table's ``WAVELENGTH``, the tuning table and the quiet windows'
  ``WAVELENGTH`` are part of the shadow and active copies. The commit checks
  add the wavelength range to ``ONU`` and ``QUIET``, the per-wavelength order
  of the windows, and ``TUNING`` against the active copy while the block runs.
* An ONU moves at the build whose commit switch changes its ``WAVELENGTH``.
  The model keeps the end distance D of every ONU for the list chosen for the
  last strobe: from the build's own records and blackouts, 0 for a repeat,
  and for an empty record or a strobe without a list from the blackouts of
  the latest started build when it built that frame. The build takes B from
  it.
* Placement runs one stack per wavelength in (wavelength, start word) order.
  The blackout test follows the zero-word skip and sends the item's bytes to
  the spill with ``BLACKOUT_DROP``.
* The DBA keeps the capacity, the ONU of the last item appended and the
  class weight sums per wavelength and takes r per class and wavelength.
  Entries of a moving ONU take part in no walk.
* Each entry has at most one list item per build. The item records its parts
  (assured or poll, first class walk, second class walk) with the words each
  took from the demand, and the fill returns unplaced words from the last
  part back to the first.
* The fill runs group by group from ``g0 = FRAME mod WAVELENGTHS`` with one
  record count, so a cap stops the fill in one group and the later groups.
  The records are listed in the same group order.
* The load report is latched at the end of every build, discarded ones
  included.

With one wavelength, or every ONU and window on wavelength 0, these rules give
the records of the one-wavelength scheduler.

Invariants checked on every frame
=================================

The scoreboard checks these on every list, in every top-level test:

* The list equals the model's list record for record, all 128 bits, and has no
  more than ``MAX_RECORDS`` records.
* No two bursts of one wavelength overlap, overhead included. The overhead of
  a ``FIRST`` record occupies the words just before its start, every span lies
  inside the frame, and a record without ``FIRST`` continues a burst of its
  own ONU that ends exactly at its start. Every record other than a quiet
  window is on its ONU's wavelength.
* Every pinned record starts on ``PHASE + j * SPACING`` of the configuration
  that built the frame, belongs to an enabled entry whose ONU is served on the
  list's port, and carries that entry's Alloc-ID, ONU and profile.
* Every list carries one ``m_axis_rec_tdest`` on all its beats, and it is the
  model's port for that strobe.
* No two bursts of one ONU overlap at the ONU, and every move keeps the ONU's
  tuning gap. A burst at OLT word s leaves the ONU at s - E, with E the ONU's
  delay on the port of the list of its own frame. Every burst, overhead
  included, must leave after the ONU's latest earlier burst has ended. An ONU
  that moves at frame Y tunes for its ``TUNE_WORDS`` of frame Y from the end
  of its latest burst, or from the start of Y - 1 if that is later, and its
  first burst on the new wavelength must not leave earlier. Frames are joined
  by their ``FL`` for up to eight frames without a list between them, and the
  count starts over after a longer gap or a resync to an earlier number. The
  check runs on the lists sent and on the model's own lists.
* A record beat is never changed or withdrawn before it moves, and TLAST comes
  only on a record's second beat.
* The first beat comes within the specification's bound after a strobe whose
  frame is built.
* Every APB access returns the model's PSLVERR and read data (under the
  model's mask for values whose timing is free), and ``irq``
  matches ``IRQ_STATUS`` and ``IRQ_ENABLE``. No port accepts a transfer in reset.

Byte conservation (``REPORTED = DELIVERED + FLUSHED + OUTSTANDING`` for every
fronthaul entry) is asserted on every cycle by the ledger's bound checker, and
the scoreboard checks it in the model after every list. The
tests that turn on ledger checks also read the ledger registers and compare
``REPORTED`` with the bytes the ONU models announced and ``DELIVERED`` with the
bytes they sent. The unit checkers in ``dv/checkers`` carry the handshake, FIFO
and placement assertions of each unit and run in every test.

Top-level tests
===============

A test named ``NAME_small`` runs the same test file on the small build and
``NAME_small4`` on the small four-wavelength build; ``make test-NAME`` runs one
test and ``make vtest-NAME`` runs it under Verilator. The directed move cases
move the ONU of fronthaul entry 0, which has fixed words in every slot and
wins every collision, so the test knows from the blackout alone which slots
are placed. Each case also checks every grant of the moving ONU against the
blackout end and the tuning gap at the ONU, from its own arithmetic on the
lists that the block sent.

.. list-table::
   :header-rows: 1

   * - test
     - builds
     - what it checks
   * - ``fronthaul_path``
     - default, small, one entry, random start state
     - the end-to-end fronthaul path with random reports, frame numbers wrapping
   * - ``radio_slot_boundary``
     - default, wide ratio, small
     - a radio slot boundary lands on the model's word after one full period
       of the ratio, the wait histogram and ``TOD_OFFSET``
   * - ``tod_carry``
     - default, small
     - frame starts, advance reports, radio slot boundaries and ``tod`` on
       both sides of a carry out of the low 32 bits of radio time, with
       ``TOD_OFFSET`` of every strobe, saturated ones included, and the
       ``TOD_ALARM`` count against the testbench's own arithmetic
   * - ``tod_carry_wrap``
     - default
     - the same across the 64-bit wrap at a wide ratio, with the frame
       count since the anchor passing 2**16 at the crossing frame
   * - ``late_report``
     - default, small
     - reports for frames already sent, being built and past both window ends
   * - ``frame_edges``
     - default, small
     - the last slot capped at the frame end, a refused phase below the
       overhead, a first grant at word 0 after a fill to the frame end
   * - ``commit_in_flight``
     - default, small
     - ratio, spacing and delay commits while every bank of the window holds
       reports
   * - ``commit_every_table``
     - default, small
     - one commit that changes every shadowed table and register (ratio, FL,
       profiles, fronthaul layout, regrant bounds, delays, an ONU's
       ``ACTIVE``, quiet windows, tuning and moves, scalars and the Alloc-ID
       table) while every bank of the window holds reports, for a frame at
       the far end, the near end and the middle of the window. Every list
       around each switch is compared with the model
       (``cp_commit_eight_frames_in_flight``)
   * - ``commit_every_frame``
     - default, small
     - the same change committed after every strobe n for frame n + 2, the
       earliest that the ``PASSED`` check accepts, so that every build
       switches in a new configuration and copies the Alloc-ID table
   * - ``pinned_collision``
     - default, small
     - collisions of two ONUs after a delay change, cuts, drops, burst
       membership after cuts, quiet windows
   * - ``resync``
     - default, small
     - skipped, repeated and earlier frame numbers, and a commit skipped by a
       resync
   * - ``resync_commit``
     - default, small
     - resyncs past, before and onto the commit frame, across the wrap
   * - ``deadline_miss``
     - default
     - misses with the repeated schedule and, after a commit, the empty record
   * - ``miss_after_commit``
     - small; default by name
     - every best-effort Alloc-ID backlogged, so every build outlasts
       ``MIN_STROBE_SPACING``. The framer holds list n - 1 at its first beat,
       strobe n comes ``MIN_STROBE_SPACING`` later with deadline 0 while the
       build of n runs, and the build of n + 1 switches in a commit for
       n + 1 before the framer takes list n - 1, as the end of the advance
       hold after strobe n shows. Strobe n's list is chosen at that list's end
       under the new ``EPOCH``, so it must be the empty record with ``MISS``
       and not the repeat of list n - 1, with one ``DEADLINE_MISS`` and
       ``EPOCH`` one step on. The scoreboard tells the model that the build
       of n + 1 started before the choice, because the advance hold after
       strobe n ended before list n - 1 did. ``make
       test-miss_after_commit_small`` passes
   * - ``miss_backlog``
     - default
     - bytes of an entry without a tag in the repeated list go to the backlog
   * - ``held_strobes_four``, ``held_strobes_eight``, ``held_strobes_resync``,
       ``held_strobes_five``
     - default, small (``held_strobes_five`` small only)
     - the framer holds TREADY low from the first beat of a list while four,
       eight or five strobes come at the usual spacing, or three and then a
       resync back to the held list's frame. The held list is finished, every
       strobe passed before its list began gets no list and counts one
       ``DEADLINE_MISS``, and the builds started during the hold are kept and
       discarded in turn for want of a buffer, so the last held strobe or the
       one after it gets the repeat of the held list. The GRANTED words of
       entry 0 must equal the words of its records in the lists sent, and the
       ledger registers are compared with the model. Reports go into the held
       frame and the frames before it only, so the builds started during the
       hold schedule no bytes
   * - ``held_strobes_five_traffic``, ``held_strobes_four_traffic``
     - small (five), default (four)
     - the five- and four-strobe holds with reports two to ``LOOKAHEAD + 1``
       frames ahead after every held strobe and a ``REGRANT_BOUND`` of 2,000
       bytes, so the builds discarded for want of a buffer hold bytes. The
       build whose strobe gets the repeat ended before that strobe, so its
       bytes are regranted and the repeat exposes none. Three more strobes
       bring in the outcomes, then every entry's ledger words are read and
       compared with the model. Both runs fail with a model that gives such
       a build's bytes to the repeat
   * - ``held_strobes_resync_mid``
     - default, small
     - the same hold over one normal strobe, a resync ten frames on and two
       more normal strobes, with reports during the hold. The strobes before
       the last get no list, the resync's empty record included, and the last
       gets the repeat of the held list (``DEADLINE_MISS`` 4, ``RESYNC`` 1)
   * - ``release_near_strobe``
     - small (two seeds), default
     - the framer holds the list of strobe A from its first beat while strobe
       B comes, takes every beat but the last, and takes the last one a set
       number of cycles before strobe C (24 down to 2 after C on the small
       build, 8 down to 2 after on the default build, one round each).
       Reports come after B and C is placed after the build started behind B
       has surely ended. The list after A must be B's when A ended before C
       and C's when it ended after C (either in C's own cycle), and
       ``DEADLINE_MISS`` must rise by one per round, or two where B got no
       list. After the outcomes every counter and every entry's ledger words
       are read and compared with the model. Two rounds of each run reach
       the ledger's late choice (``cp_list_choice_late``)
   * - ``repeat_binding``
     - small, default
     - every best-effort Alloc-ID backlogged, so every build outlasts
       ``MIN_STROBE_SPACING``. Strobe n - 1 misses while the build of n - 1
       runs, and strobe n (deadline 0) comes near that build's end with a
       ``COMMIT`` in its wait states. A search finds the boundary between a
       build of n that started before the strobe and one that never did, then
       the strobe is swept across the wait states (every second cycle, every
       fourth on the default build). The framer holds list n until the hold
       after strobe n shows which case it was. The build of n holds only
       bytes carried from n - 1, which its repeat must take (capped at the
       copied record's bytes) and no later build may regrant. Entry 0's
       records in the next frames and its ledger words are checked against
       the model and the test's own arithmetic
   * - ``switch_binding``
     - small; default by name
     - the set-up of ``repeat_binding`` with the port switched at the build of
       n, by a forced command for n or by the automatic request of strobe
       n - 1 (``HOLD_OFF`` 0) with the old port still faulted at strobe n.
       After the boundary search, strobe n comes four cycles past the
       boundary, where the ``COMMIT`` holds the build of n past the strobe,
       and eight cycles past the ``COMMIT``'s lead, where it does not, each
       with deadline 0 and with one that the build of n meets. One ONU
       without a fronthaul entry is ranged on each port alone, and polls give
       it a grant in every build on its port. The block must switch once, at
       n when the build of n started before the strobe. A build of n that the
       ``COMMIT`` held past the strobe must be built and sent on the old port,
       as the repeat with ``MISS`` at deadline 0, and the build of n + 1 must
       switch, with strobe n + 1's list on the new port. Without a build of n
       the build of n + 1 switches. No list may grant an ONU that its port
       does not serve. The ports show the side of the strobe on which the
       build of n started only when the advance hold after strobe n - 1 ends
       before strobe n, so the scoreboard holds strobe n until its list
       begins and follows its ``TDEST``. The test knows the side from the
       strobe's place
   * - ``onu_deactivate``
     - default, small
     - an ONU at the largest delay deactivated mid-frame and reactivated
   * - ``entry_reassign``
     - default, small
     - an entry moved to another Alloc-ID and ONU, generation flushes
   * - ``slot_forwarding``
     - default, small
     - reports on one slot at distances of one to four in a bank
   * - ``input_errors``
     - default, small
     - every malformed and refused message, every commit refusal reason,
       refused accesses, idle drops, early strobes, TOD alarms
   * - ``reset``, ``reset_pulse``
     - default, small, random start state
     - reset alone, during the walk, in mid-traffic and mid-list, one-cycle
       resets, and an access in the first cycle after each reset
   * - ``stop_traffic``
     - default, small, small four-wavelength
     - ``ENABLE`` cleared 16 cycles after the advance hold of strobe n + 1,
       with the list of n + 1 begun and held after three records, the build
       of n + 2 draining a bank of 1,000 reports (the status stream still
       held), reports in the other banks, exposures open, a backlog from a
       regrant bound of 300 bytes and 20% missing bursts, and best-effort
       demand. ``STATUS`` is polled back to back: ``RUNNING`` must fall
       while the list is still held and within the specification's bound
       from the later of the write and the build's end, taken from the end
       of the advance hold plus ``BUILD_CYCLES``, and the scoreboard checks
       the bound from ``BUILD_BOUND``. ``BUILD_CYCLES`` must cover the
       stopped build's reports and slots. The ledger words are read inside
       and at the ledger's bound, with ``OUTSTANDING`` 0 and delivered plus
       flushed equal to reported. A strobe in the stop walk (early) and one
       of the next number after the fall leave ``STROBE_EARLY``,
       ``RESYNC``, ``DEADLINE_MISS`` and ``CURRENT_FRAME`` as they were and
       get no list. Messages after the fall count ``IDLE_DROP``. The held
       list is then finished under backpressure, and the start strobe comes
       ``ALLOCS + 4`` cycles after the fall, so the first build after it
       shows any best-effort state left over. Five frames of traffic after the
       restart are compared with the model
   * - ``stop_switch``
     - default, small
     - ``ENABLE`` cleared inside the commit switch of the build of n + 2,
       whose commit rewrites the weight of every best-effort entry so that
       the Alloc-ID copy takes about 500 cycles. A ``FORCE`` to the active
       port for S = n + 2, written just before the stop, must be refused by
       the ``PASSED`` rule, which shows that the build had started. The
       write is swept from 48 cycles after the strobe through the copy
       (until ``COMMIT_DONE`` raises ``irq``) and the rest of the advance
       hold, every 41 cycles on the small build and every 160 on the default
       build, until it lands after the hold. Each stop must leave the
       stopped build's frame in ``LOAD_FRAME`` and its load report, and the
       model's ``FLUSHED_REPORTS``
   * - ``stop_edge``
     - small
     - stops with no build in progress and exactly 200 stored reports, so
       that each takes the same walk: the first finds the fall of
       ``RUNNING``, and the next place one ``STATUS`` read at each setup
       from three before to two after it, each followed at once by reads of
       ``FLUSHED_REPORTS``, exact from the fall on, and of entry 0's
       ``FLUSHED``. One read must show 1 and the read set up a cycle later
       0, so an access falls in the first cycle after ``RUNNING`` falls
   * - ``random_traffic``
     - default, small, random start state
     - random reports, outcomes and status with ratio, spacing and delay
       commits in flight
   * - ``ledger_regrant``
     - default, small
     - regrants within the bound after dropouts, duplicate, stale and unknown
       outcomes, the outcome timeout
   * - ``regrant_bound_switch``
     - default, small
     - ``REGRANT_BOUND`` raised, lowered, set to 0 and restored while every
       burst goes missing, so the backlog stays above every bound. Slot 0 of
       the frame before the switch carries ``ceil(old bound / 4)`` words and
       that of the switch frame ``ceil(new bound / 4)``. Ledger conservation
       is read back at the end
   * - ``ledger_slot_credit``
     - default
     - each outcome's credit capped at the bytes of its own slot
   * - ``ledger_queue_peak``
     - default
     - every slot of 32 entries granted with the framer always ready, printing
       the peak occupancy of the ledger's event queue
   * - ``outcome_drops``
     - default, small
     - duplicate, stale, unknown and timed-out outcomes on an entry that has a
       grant in every frame, with exact counts, and a backlog above the
       regrant bound after missing bursts
   * - ``outcome_timeout_resync``
     - default, small
     - entry 0 alone, with 8 fixed words and one report of 400 bytes for
       frame f, whose outcomes are withheld. The strobe of f + 5 closes f by
       the timeout (``OUT_TIMEOUT`` 1, ``FLUSHED`` 400, ``OUTSTANDING`` 0).
       An outcome of f at that strobe and one after the next strobe are stale
       (``OUT_STALE`` 2), and two after a resync back to f - 1 are unknown
       (``OUT_UNKNOWN`` 2, ``OUT_DUPLICATE`` 0). ``DELIVERED`` stays 0
   * - ``held_list_resync_back``
     - default, small
     - the framer holds the list of frame n at its first beat while a resync
       to n - 1 and the strobe of n come, so that n is built twice and the
       resync gets no list (``DEADLINE_MISS`` 1). Each list keeps the bytes of
       the build it was chosen from. After both lists entry 0 has ``FLUSHED``
       8,000 and ``OUTSTANDING`` 0, and an outcome of n with ``USED`` 2,004
       then credits nothing (``DELIVERED`` 0)
   * - ``held_list_generation``
     - default, small
     - the same with a new Alloc-ID for entry 0 switched in between the two
       builds of n, so the second build is of a newer generation
   * - ``discard_regrant``
     - default, small
     - entry 0's slot in mid-frame, after four best-effort records. The
       framer holds list n after two records until the build of n + 1, with
       8,300 bytes of entry 0, has ended. A resync to n + 10 comes four
       cycles after the last beat of list n, which is entry 0's record, and
       discards that build, and slot 0 of n + 11 must regrant the bytes
       (2,079 words). ``discard_regrant_spaced_small`` sends the resync 1,000
       cycles after the list
   * - ``held_list_timeout``
     - default, small
     - the framer holds the list of frame n at its first beat while the strobe
       of n + 1 and a resync to n + 5 come, with no outcome for n - 2 to n.
       The three frames time out (``OUT_TIMEOUT`` 3), n at the end of its
       list, and an outcome of n after the list is stale (``OUT_STALE`` 1,
       ``DELIVERED`` 0, ``FLUSHED`` 1,000)
   * - ``held_list_choice_wait``
     - default, small
     - the framer holds the list of n at its first beat while the strobes of
       n + 1 to n + 3 come, and a commit raises the delay of the last ONU at
       n + 2. The build of n + 2 has no buffer and waits for the choice of
       n + 1, which comes at strobe n + 2 (the status stream must stay held
       until then), so it ends after its strobe with 3,000 bytes of entry 0.
       Frame n + 2 gets no list, so the bytes reach the backlog at strobe
       n + 3. The list of n + 3 carries only the 4 fixed words, the model's
       build of n + 4 schedules the 3,000 bytes, n + 4 gets the repeat of
       n + 3 because its build had no buffer, and slot 0 of n + 5 carries
       754 words (``DEADLINE_MISS`` 3, ``OUTSTANDING`` 3,000)
   * - ``held_orphan_empty``, ``held_orphan_empty_late``
     - default, small
     - one slot of entry 0 in the last quarter, 4 fixed words, a quiet window
       after it and every best-effort Alloc-ID backlogged. The framer holds
       the empty record of a resync to n while a resync back to n - 2 and
       the strobes of n - 1 and n come, n at ``MIN_STROBE_SPACING`` with
       deadline 64 and a full bank of 4,080 bytes (the status stream must
       stay held to strobe n). The empty record ends 8 cycles after strobe
       n, or after the build of n has ended, and the repeat of n waits at
       its quiet record until then. The repeat takes the 4,080 bytes:
       entry 0 has 4 words in n + 1 (``OUTSTANDING`` 4,080), and after an
       outcome of the repeat 1,024 words in n + 3 only. The late run fails
       on the present block (regrant in n + 2)
   * - ``held_orphan_repeat``, ``held_orphan_repeat_late``
     - default, small
     - the same with the older list a repeat of n, which the first strobe n
       gets at ``MIN_STROBE_SPACING`` with deadline 0 over a full bank of
       1,020 bytes, held at its quiet record. The new repeat's exposure
       replaces the older one (``FLUSHED`` 1,020, ``OUTSTANDING`` 4,080)
   * - ``held_orphan_strobe``
     - default, small
     - the list of n held at its last beat over a resync back to n - 2 and
       the strobes up to n + 1, with full banks for n (4,080 bytes) and
       n + 1 (1,020 bytes). The build of n runs past strobe n, strobe n + 1
       comes while the build of n + 1 runs, and strobe n gets no list. The
       list of n + 1 must begin more than 16 cycles after the held list
       ends. Entry 0 has 259, 1,024 and 4 words in n + 1 to n + 3
       (``DEADLINE_MISS`` 3)
   * - ``held_orphan_early``
     - default, small
     - the list of n with 2,000 bytes held at its first beat, and a build of
       n with no buffer that ends before strobe n. The repeat of n takes no
       build, n + 1 regrants 4,080 bytes (1,024 words) and the repeat's
       empty exposure replaces the held list's (``FLUSHED`` 2,000)
   * - ``held_orphan_empty_buffer``
     - default, small
     - the empty-record hold with deadline 16,384: the build of n starts
       while the empty record is being sent and the build of n - 1 waits.
       The empty record holds no buffer, so the build of n has one, runs
       past strobe n and its list is sent when the empty record ends, with
       1,024 words of entry 0. The resync to n - 2 and strobe n - 1 get no
       list, and n + 1 carries the 4 fixed words (``DEADLINE_MISS`` 2,
       ``RESYNC`` 2, ``OUTSTANDING`` 4,080)
   * - ``held_orphan_repeat_buffer``
     - default, small
     - the same behind the older repeat of n held at its quiet record. The
       built list of n follows the repeat with 1,024 words of entry 0 and
       replaces its exposure (``DEADLINE_MISS`` 3, ``RESYNC`` 1,
       ``FLUSHED`` 1,020, ``OUTSTANDING`` 4,080)
   * - ``held_orphan_empty_buffer_early``
     - default, small
     - the empty-record hold with strobe n placed after the build of n has
       surely ended, with deadline 0. The build had a buffer, so its list is
       sent when the empty record ends. The scoreboard judges this case
       itself, as it would fail a list sent from a build with no buffer that
       ended before its strobe, or a miss of one with a buffer. Lists and
       counters as in ``held_orphan_empty_buffer``
   * - ``held_discard_build``
     - default, small
     - entry 0 has one slot at word 29,160 and 4 fixed words, every
       best-effort entry is enabled, and outcomes come from the test only.
       The list of 103, with 2,000 bytes of entry 0, is held at its first
       beat over a resync to 101, after which 1,020 reports of 8 bytes for
       103 (5,640 bytes in the slot, 2,520 past it) and a status report for
       every best-effort entry come. Strobe 102 comes once the build of 102
       has ended, so the second build of 103 has no buffer, and strobe 103
       follows at the least spacing with a deadline of 6,000. The framer
       takes the held list 8 cycles after strobe 103, and a status beat that
       waits from strobe 102 to strobe 103 shows that the second build ended
       after its strobe. Its bytes stay for the repeat at the deadline, so
       entry 0 has 634 words in the list of 104 and 914 in that of 106,
       after the repeat's outcome. At the end entry 0 has ``DELIVERED``
       8,160, ``FLUSHED`` 2,000, ``OUTSTANDING`` 0 and the ``GRANTED`` words
       of one grant per byte. On the default build entry 1, with no fixed
       words and no tag in the repeat, has 1,600 bytes in the discarded
       build, which its regrant carries in the list of 105, not 104
   * - ``held_discard_repeat``
     - default, small
     - the same, but the list held over the resync is a repeat. The list of
       101 is held while strobes 102 and 103 come, each once the build before
       has ended, so 102 gets no list and 103 the repeat of 101, which the
       framer holds after its first record (a quiet window). After the
       resync, strobe 103 has a deadline of 100 cycles, and the framer holds
       its repeat at the first beat until the advance hold after the strobe
       has ended
   * - ``resync_back_held``
     - default, small
     - the framer holds the list of 103 at its first beat while strobes 104
       and 105 come, each replaced before its list begins, and a resync back
       to 104. The list of 103 ends, then the empty record of 104, and 105
       to 107 follow as built lists (``DEADLINE_MISS`` 2, ``RESYNC`` 1). The
       end of the empty record passes the strobe of 104 chosen for no list.
       ``GRANTED`` of every index must equal its records in the lists sent
   * - ``resync_back_dropped``
     - default, small
     - the same with strobe 104 replaced by a resync to 104 itself
       (``DEADLINE_MISS`` 1)
   * - ``resync_back_far``
     - default, small
     - the list of 102 held while a resync goes back to 96, more than
       ``OUTCOME_FRAMES``, and strobe 97 follows, with outcomes of 91 to 101
       coming in
   * - ``resync_back_settled``
     - default, small
     - entry 0 has one report of 800 bytes past its slots, for 104, and a
       regrant bound of 0. The list of 103 is sent with the outcomes of
       entry 0 kept back, a resync to 102 builds 103 again with the carry,
       and the framer holds the second list of 103 once every record of
       entry 0 has moved. The kept outcomes, each a missing burst, then
       receive every tag of entry 0 with no ``OUT_UNKNOWN``, and a resync to
       108 over the held list times 103 out. From before the resync to after the list's end, entry
       0 keeps ``FLUSHED`` and ``OUTSTANDING``, and ``OUT_TIMEOUT`` rises by
       the other entries with records in the list (31 on the default build,
       0 on the small one)
   * - ``resync_back_settled_regrant``
     - default, small
     - the set-up of ``resync_back_settled`` with a ``REGRANT_BOUND`` of 500
       bytes, and strobes 104 and 105 over the held list instead of the
       resync. The builds started during the hold must not regrant the 800
       settled bytes, so entry 0 has its 4 fixed words in slot 0 of the list
       of 106. The first build after the list's end regrants 500 bytes and
       the next one 300, so entry 0 has 129 words in the list of 107 and 79
       in that of 108. Entry 0 keeps ``FLUSHED`` and ``OUTSTANDING`` across
       the list's end and ``OUT_TIMEOUT`` does not rise
   * - ``resync_back_settled_timeout``
     - default, small
     - the set-up of ``resync_back_settled`` with a ``REGRANT_BOUND`` of
       0xFFFFFF, so the 800 bytes that reach the backlog when 103 times out
       at the list's end are regranted. The build of 109, started during the
       hold, leaves entry 0 its 4 fixed words, and entry 0 has 204 words in
       the list of 110 and 4 in that of 111. ``FLUSHED``, ``OUTSTANDING``
       and ``OUT_TIMEOUT`` are checked as in ``resync_back_settled``
   * - ``resync_back_unsent_tag``
     - default, small
     - the set-up of ``resync_back_settled`` with the second list of 103
       held after the first record of entry 0 (slot 0, 204 words). On the
       default build the kept outcome for tag 1 of entry 0 comes before the
       record of tag 1 in the held list, so it is ``OUT_UNKNOWN`` and tag 1
       is outstanding at the list's end. The timeout then flushes the 800
       bytes of entry 0, so ``FLUSHED`` rises and ``OUTSTANDING`` falls by
       800, and ``OUT_TIMEOUT`` rises by 32. The small build has one tag per
       entry and gives the results of ``resync_back_settled``
   * - ``resync_back_settled_started``
     - default, small
     - the set-up of ``resync_back_settled`` with a ``REGRANT_BOUND`` of
       2,000. The framer takes the second list of 103 up to its last beat
       and strobe 104 comes over it. A ``COMMIT`` for 105, set up 30 cycles
       after the strobe, is refused with ``PASSED``, so the build of 105 has
       started, and the last beat moves after the ``COMMIT_STATUS`` read and
       before the advance hold ends. The build of 105 leaves the 800 settled
       bytes alone, and since it started with the list of 104 waiting it has
       no buffer, so the list of 105 is a miss. Entry 0 has 204 words in
       slot 0 of the list of 106
   * - ``resync_back_settled_started_timeout``
     - default, small
     - the same with a resync to 108 over the held list instead of strobe
       104, and a ``COMMIT`` for 109. The resync discards the ended build of
       104, so the build of 109 has a buffer and leaves entry 0 its 4 fixed
       words, and 103 times out at the list's end as in
       ``resync_back_settled``. Entry 0 has 204 words in the list of 110
   * - ``resync_back_held_random``
     - default, small (three seeds each)
     - holds from the first beat or part-way over two to five strobes, each
       the next number or a resync back or forward, between normal strobes
       and plain resyncs under random backpressure, with fronthaul and
       best-effort traffic. Every list, counter, ledger word and statistics
       word is compared with the model. A run that has made no resync back
       over a held list by half its frames makes one at a random place in
       its next hold and runs past its frames until it has. The test still
       fails if the run ends without one. Seed 2 of the small build under
       Verilator reaches the case of ``resync_back_settled``
   * - ``resync_back_held_random_sweep``
     - default (seeds 22, 29, 52 and 62)
     - ``resync_back_held_random`` on four seeds of a sweep of seeds 1 to
       70. On seed 52 an outcome of an earlier list of a frame number arrives
       while a list of the same number is held before the record of its tag,
       so the outcome is dropped as ``OUT_UNKNOWN`` and the tag stays
       outstanding until the timeout
   * - ``held_discard_before_strobe``
     - default, small
     - the build setup of ``held_discard_build``, with the second build of
       103 ending in the cycle before ``frame_start`` of 103 and the held
       list's last beat moving in the ``frame_start`` cycle, so the list end
       holds the discard back past the strobe. The build was discarded
       before strobe 103, so the repeat of 103 takes none of its bytes and
       entry 0 has 2,044 words in the list of 104
   * - ``statistics_back_to_back``
     - default, small
     - outcomes and status reports of one Alloc-ID at distances of one, two
       and three on the status stream, repeated outcomes of one pinned tag,
       and 65,540 outcomes that carry ``USED`` of one entry and ``UNUSED``
       of the next past 2**32 words. Every statistics word is read low word
       first and high word first and compared with the model
   * - ``commit_at_build_start``
     - small
     - a ``COMMIT`` for the frame of the next build, one per strobe, set up
       at every cycle from one that completes two cycles before the strobe to
       one 24 cycles after it, or four past the last one the block took
       before the build if that is later, then at every twelfth cycle until
       two in a row are set up after the advance hold has ended. Every access
       in its wait states at the build start must be accepted and switched in
       at that build, every access set up after the hold must be refused with
       ``PASSED``, and every list is compared with the model. Fixed words and
       phase of entry 0 change with each commit, so the pinned record shows
       the frame of the switch. In ``make test-commit_at_build_start_small``
       (seed 1) a ``COMMIT`` write took 17 wait states, the block took every
       access set up up to 10 cycles after the strobe before the build and
       refused every later one, and the advance hold ended 108 to 131 cycles
       after the strobe
   * - ``force_at_build_start``
     - small; default by name
     - a ``FORCE`` for S = n + 1, the port alternating with each accepted
       command, set up at every cycle from three before strobe n to 24 after
       it, then at every twelfth until two in a row are set up after the
       advance hold has ended. A command set up by the strobe cycle must be
       accepted and switch at n + 1. One set up after the hold must be
       refused with ``FORCE_REFUSED`` and ``COMMIT_REFUSED``. In between,
       ``PROTECT_STATUS``, ``SWITCH_FRAME``, ``COMMIT_REFUSED`` and the port of
       list n + 1 must agree with the outcome. In ``make
       test-force_at_build_start_small`` and ``make test-force_at_build_start``
       (seed 1) the block accepted every command set up up to 18 cycles after
       the strobe and refused every later one, and the advance hold ended
       about 120 cycles after the strobe
   * - ``counter_reads_in_flight``
     - small
     - every error counter, histogram bin, ledger count and statistics word
       of the entries in use read back to back for 12 frames of traffic,
       checked against the bounds above. In each frame a burst of 64
       advance reports and 64 status messages on one best-effort entry and
       the unknown entries is sent, and the counters it updates are read
       alone until it has gone. The test fails if fewer than 32 reads met an
       update of their counter in the model (80 of 27,193 bounded reads in
       ``make test-counter_reads_in_flight_small`` and 90 of 28,340 in
       ``make vtest-counter_reads_in_flight_small``, seed 1). Every word is
       then read again exactly once the inputs are quiet
   * - ``best_effort_fill``
     - default, small
     - assured words, polls, classes and maxima, status net of later grants,
       unknown and stale status
   * - ``fronthaul_wait``, ``upstream_efficiency``
     - default, small
     - the requirements' targets, below
   * - ``upstream_efficiency_small_half``
     - small
     - the efficiency run with the framer ready half the time, where lists
       stream long enough for builds to be discarded and strobes to get no
       list. Only frames sent from their build are measured
   * - ``wavelength_moves``
     - default, small four-wavelength
     - ONUs spread over the wavelengths, random moves with tuning times, a
       move back in the next frame, the load report
   * - ``record_deadline``, ``record_deadline_full``
     - default
     - lists of every pinned slot and of ``MAX_RECORDS`` records at half ready.
       In ``record_deadline_full`` the gaps after the 512 pinned grants take
       best-effort grants of 16 to 47 words, which the gap ends break into
       fragments up to ``MAX_RECORDS``
   * - ``worst_case_build``
     - default
     - a full bank, the 512 pinned items in colliding pairs spread evenly over
       each spacing, and best-effort grants of 16 to 47 words that the 256
       short gaps between the pairs break into fragments, so every build
       reaches ``MAX_RECORDS``; prints the build cycles against
       ``BUILD_BOUND``
   * - ``random_long``
     - default
     - the long random run, outside ``make test``
   * - ``wavelength_random``
     - default, small four-wavelength
     - random traffic with the ONUs spread over the wavelengths, best-effort
       entries and quiet windows on random wavelengths, commits in flight,
       the wavelength groups in rotating order
   * - ``wavelength_random_moves``
     - default, small four-wavelength
     - the same with random moves (random ONU, wavelength and ``TUNE_WORDS``
       up to FL) in the commits; ``wavelength_random_moves_long`` runs 2,000
       frames outside ``make test``
   * - ``wavelength_wait``, ``wavelength_efficiency``,
       ``wavelength_efficiency_unassured``, ``wavelength_deadline``
     - default (``wavelength_wait`` also small four-wavelength)
     - the requirements' targets with the ONUs spread over four wavelengths,
       below; ``wavelength_efficiency_unassured`` is the efficiency case with
       no assured words
   * - ``wavelength_build``
     - default
     - a full bank, every pinned item colliding on its own wavelength and a
       fill to ``MAX_RECORDS``, timed against ``BUILD_BOUND``
   * - ``move_old_burst_at_fl``
     - default
     - a move after a last burst ending at FL, so the end distance is 0
   * - ``move_tune_full_frame``
     - default
     - ``TUNE_WORDS`` equal to FL after a burst ending at FL blacks out the
       whole frame, and the next frame has every slot again
   * - ``move_slot_across_blackout``
     - default, small four-wavelength
     - a blackout ending inside a slot's overhead (not placed), and on the
       move back one ending exactly at a slot's overhead (placed)
   * - ``move_after_repeat``
     - default
     - a move after a repeated list, whose end distance is 0
   * - ``move_after_resync``
     - default
     - a move after a resync, whose empty record leaves no blackout although
       the list before it ran to FL
   * - ``move_back``
     - default, small four-wavelength
     - a move back in the next frame while the first move's blackout, with no
       grant after it, still runs
   * - ``move_delay_rise``
     - default, small four-wavelength
     - a move that raises the delay by 300 words, where the rise decides a
       slot, and a move back with the delay falling
   * - ``move_frame_length``
     - default, small four-wavelength
     - a move with FL lengthened in the same commit, refused one word above
       the old FL, where the FL of the frame before decides a slot
   * - ``move_reactivate``
     - default, small four-wavelength
     - reactivation on another wavelength after a frame inactive, and a move
       while inactive followed by reactivation on the same wavelength
   * - ``move_deactivate``
     - default
     - a move and a deactivation in one commit, then reactivation
   * - ``move_collision``
     - default
     - a move onto another entry's wavelength: grants after the blackout cut
       that entry's grants, a blacked-out grant over one of them cuts nothing
   * - ``move_wait``
     - default
     - bytes of a moving ONU predicted before the blackout end are granted
       within one spacing plus one overhead of the blackout end
   * - ``move_slow_list``
     - default
     - the list before a resync still streams under slow backpressure when the
       build of a move starts
   * - ``wavelength_quiet``
     - default, small four-wavelength
     - a quiet window beside a grant on the same words of another wavelength,
       and one on the grant's own wavelength that cuts it
   * - ``wavelength_record_cap``
     - default
     - the record cap on two consecutive frames, falling after the first group
       and on another wavelength each frame
   * - ``wavelength_commit_checks``
     - default, small, small four-wavelength
     - wavelengths out of range on ``small``, quiet windows overlapping on one
       wavelength (refused) and on two (accepted), ``TUNE_WORDS`` at its limit
       and one above, with a rise and a fall of the delay
   * - ``load_report``
     - default, small four-wavelength
     - the load report registers against the model and against the list of
       ``LOAD_FRAME``
   * - ``load_report_during_build``
     - default, small
     - every best-effort Alloc-ID backlogged, so each build outlasts the
       access guard after its strobe. After each of four strobes n,
       ``LOAD_FRAME`` and the words of one wavelength are read over and over
       until the status hold ends, and the whole report once right after it.
       ``LOAD_FRAME`` must read n during the advance hold, n or n + 1 during
       the build (never n once n + 1 was read) and n + 1 after the hold. The
       report read after the hold is checked against the list of n + 1, and
       every read against the model. The run fails if no read falls inside a
       build

Protection switching
====================

The testbench gives the block two ports behind one splitter. Both ports'
framers run from one frame sync: the framer of port 0 drives the strobe and
the record stream's TREADY, and each framer takes the lists whose TDEST names
its port and checks their maps as before. Each port has one burst receiver
per wavelength, and every receiver stamps its port on the status reports and
outcomes it sends into the one status stream.

.. list-table::
   :header-rows: 1

   * - model
     - behaviour
   * - fault driver
     - drives ``port_fault`` and changes a level only more than
       ``SYNC_DEPTH + 2`` cycles from every strobe, driven or planned; two
       assertions in ``tb_dsc_top`` check that rule on the pins
   * - fiber cut
     - from the cut on, the port's receivers report every burst of a list sent
       on that port as missing (``RECEIVED`` 0, ``USED`` 0) and send no status
       report, and the port's fault rises; a restore undoes both
   * - ONUs
     - follow the port of the lists they receive while that port's fiber is
       up. At a cut of their port they lose downstream sync, send nothing for
       a set number of strobes (2 unless a test sets it), then sync to the
       other port. A burst leaves at s - E with E the delay of the list's
       port, and data announced under the other port's delay moves by the
       difference
   * - receivers
     - can also send a copy of any message with the other port's stamp, which
       the block must drop as ``STS_WRONG_PORT``
   * - scoreboard
     - gives the model each strobe with the level that ``port_fault`` had
       ``SYNC_DEPTH`` cycles before it, and tells it the synchronized level
       for ``PROTECT_STATUS`` reads once the level has been steady for more
       than ``SYNC_DEPTH + 1`` cycles; checks TDEST and every invariant above
       on the list's port

The tests reach these through tasks of ``tb_dsc_top``:

.. list-table::
   :header-rows: 1

   * - name
     - use
   * - ``set_onu_ports(onu, ranged0, ranged1, eqd0, eqd1)``, ``range_both_ports(low, high)``
     - ``RANGED0``, ``RANGED1``, ``EQD0`` and ``EQD1`` in the test's
       configuration. ``default_config`` ranges every ONU on port 0 only with
       ``EQD1`` 0, so a test that never switches keeps its meaning
   * - ``set_auto_switch(enable, hold_off)``
     - ``PROTECT_CTRL``
   * - ``force_switch(port, frame, refused)``
     - ``FORCE_FRAME`` then ``FORCE``, and ``PROTECT_STATUS`` read back
       against the expected refusal
   * - ``check_protect(port, cause, frame)``
     - ``PROTECT_STATUS`` and ``SWITCH_FRAME``, against the model and the
       test's own values
   * - ``set_fault(port, level)``, ``cut_fiber(port)``, ``restore_fiber(port)``
     - a fault level alone, or a fiber cut with its fault
   * - ``sent_port(frame, port)``, ``expected_port(frame, port)``, ``first_list_on(port, first, last)``
     - the TDEST of the lists sent, and the model's port for them

Advance reports are converted with the delays of the port of the build after
the latest strobe, so ``report_at`` asks the model for that port once the
scoreboard has handed it the strobe.

Tests under traffic
-------------------

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - test
     - builds
     - case and checks
   * - ``protect_traffic_automatic``
     - default, small
     - every entry announces four bursts for the frame one lookahead ahead in
       every frame, so each of the ``LOOKAHEAD`` predicted frames holds
       reports at the switch, and best-effort entries are backlogged. Every ONU
       is ranged on both ports with its own ``EQD1``. Port 0's fiber is cut
       with ``HOLD_OFF`` 2, and the test expects the switch at
       ``S = c + HOLD_OFF + 2`` for a cut in frame c, every list before S on
       port 0 and every one from S on port 1, and ``SWITCH_FRAME`` and
       ``LAST_CAUSE``. Port 0 recovers and the block stays. Prints the frames
       from the fault and from the decision to the first list on port 1, and
       the fronthaul wait of the data of 6 frames from ``S + LOOKAHEAD`` on
       (99.9% target, misses printed, and the late bytes of each frame). Every
       byte is delivered by the end, and the ledger registers balance. The
       strobes come with a fixed deadline of 12,000 cycles to keep the run
       short
   * - ``protect_traffic_forced``
     - default, small
     - the same traffic with a command written in frame n for ``S = n + 2``,
       the frames to the first list on port 1 and the wait after it printed;
       then port 1's fiber is cut with the automatic rule on and a command
       back to port 0 names the frame at which the automatic rule switches, so
       that build switches once with ``LAST_CAUSE`` 3
   * - ``protect_traffic_no_rise``
     - default
     - the forced run with every ``EQD1`` at or below the ONU's ``EQD0``, so
       that no report converted with the old delays has its data reach the
       OLT after its grant. The wait from ``S + LOOKAHEAD`` must meet the
       99.9% target. The default runs of the two tests above miss it where
       delays rise at the switch (see *Known issues*), and this run shows
       that the misses come from the rises alone
   * - ``protect_larger_delays``
     - default, small
     - a forced switch from ``EQD0`` 1,000 to ``EQD1`` 5,000 for ONU 0, whose
       entry has fixed words in a last slot ending 10 words before ``FL``
       38,880 (finding P1). The test computes the blackout end of frame S from
       the end of ONU 0 in frame S - 1 and checks that its first burst of S
       lies past it and leaves the ONU after the last burst of S - 1 ends. On
       the default build a first slot inside the blackout is dropped and counted
       in ``BLACKOUT_DROP``
   * - ``protect_wait_load``
     - default, small, small four-wavelength
     - a load aimed at the reports converted before a switch. After every
       strobe n each entry reports three bursts for frame n + ``LOOKAHEAD``,
       with their data in the last 2,000 words of that frame, and every
       ``REGRANT_BOUND`` is 0xFFFFFF. ``FL`` is 38,880, the ratio 81/32, and
       every ONU is ranged on both ports with ``EQD0`` below 1,000. The small
       builds have one slot, with ``PHASE`` at most 20 words above the
       overhead, bursts of 4,000 to 20,000 bytes and every ``EQD1`` 2,000 to
       3,000 words above ``EQD0``. The default build has eight slots per
       entry, bursts of 40 to 160 bytes, which keep every pinned grant clear
       of the next entry's slot, and ``EQD1`` drawn up to 5,000 words.
       Outcomes come one or two strobes after their list. A command written
       in frame n switches to port 1 at ``S = n + 2``. The test prints the
       fronthaul wait of the data of 31 frames from ``S + LOOKAHEAD`` (10 on
       the default build) with the late bytes of each frame and fails below
       99.9%. It also checks that no report was counted late, that every list
       from S on went to port 1, that every byte was delivered and that the
       ledger registers balance. Every build misses the target (see *Known
       issues*)
   * - ``protect_wait_load_automatic``
     - default, by name
     - the same load, switched by a cut of port 0's fiber with ``HOLD_OFF`` 2,
       on seeds 1 to 4
   * - ``protect_wait_load_no_rise``, ``protect_wait_load_no_rise_small``
     - default, small, by name
     - the forced run with ``EQD1`` equal to ``EQD0`` for every ONU, on seeds
       1 to 4. It must meet the 99.9% target, which shows that the load
       itself is served in time and that the misses of ``protect_wait_load``
       come from the delay rises
   * - ``protect_random``
     - default, small (two seeds), small four-wavelength
     - 40 frames (60 on the small builds) of random reports, outcomes with
       dropouts and wrong-port copies, status reports, fiber cuts, fault
       pulses without a cut, forced commands (some late, which must be
       refused), automatic settings changed in flight, skipped frame numbers
       and commits of ratio, layout, regrant bounds, delays, ranged bits and,
       with four wavelengths, moves. A run with no switch by the middle of
       the event window forces one to the standby port in a frame drawn from
       the rest of it, with no other event until that command's frame. The
       test still fails if ``SWITCH`` reads 0 at the end. Ledger registers and
       counters are compared with the model at the end
   * - ``protect_random_long``
     - default
     - the same for 2,000 frames, outside ``make test``. The run of seed 3
       took 2,673 s on a loaded machine, past the default ``SIM_TIMEOUT``, so
       it is started as ``make test-protect_random_long SIM_TIMEOUT=8400``

Directed protection tests
=========================

These tests take one case of protection switching each. Every ONU is ranged
on both ports unless the case says otherwise, so a switch changes only the
port and the delays. Besides the word-exact lists and the TDEST of every list
that the scoreboard checks, each test reads ``PROTECT_STATUS``,
``SWITCH_FRAME``, ``COMMIT_STATUS`` and the counters it is about, and checks
them and the ports of the lists around each switch against values worked out
by hand from the specification. The last column names the finding of the
review of the protection section (see *Design review*) that the test covers.

.. list-table::
   :header-rows: 1
   :widths: 24 14 50 12

   * - test
     - builds
     - case and checks
     - finding
   * - ``protect_short_fault``
     - default, small
     - a fault of ``HOLD_OFF`` strobes and two such faults one clear strobe
       apart do not switch, ``HOLD_OFF + 1`` strobes switch at the next frame,
       and with ``HOLD_OFF`` 0 one faulted strobe does; a normal strobe, a
       resync and a repeated number count alike; prints the frames from the
       first faulted strobe to the first list on the new port
     - P2, P8
   * - ``protect_both_faulted``
     - default, small
     - both ports faulted past the hold-off: no switch until the standby port
       clears, then a switch at the next frame; ``FAULT`` reads both levels
     - P2
   * - ``protect_auto_disabled``
     - default, small
     - faults counted while ``AUTO_ENABLE`` is clear, on either port; enabling
       it switches at the next strobe if the count is past the hold-off and
       not before
     - P2
   * - ``protect_force_active_port``
     - default, small
     - a command naming the active port at the frame of an automatic switch
       (one switch, cause automatic), then one naming the other port (one
       switch, cause both)
     - P2
   * - ``protect_force_replaced``
     - default, small
     - a command replaced by one for a later frame, by one naming the active
       port and by one for an earlier frame; ``FORCE_PENDING`` and
       ``FORCE_PORT`` after each step
     - P2
   * - ``protect_recover``
     - default, small
     - port 0 fails and the block moves to port 1; a fault of port 1 while
       port 0 is still faulted does nothing; port 0 recovers and the block
       moves back; a recovery alone brings nothing back, a new fault of the
       active port does
     - P2
   * - ``protect_force_late``
     - default, small
     - a command written before the block runs, for a frame long past by the
       first build, switches at that build; commands for the latest build's
       frame, an older one and one half the frame space back are refused,
       count ``COMMIT_REFUSED`` and leave the pending command alone
     - P2
   * - ``protect_commit_after_switch``
     - default, small
     - a forced switch with a commit pending for two frames later; the switch
       registers are written while the commit is pending, a shadow write is
       refused; the commit and a later one keep port 1, ``EPOCH`` steps once
       per switch and per commit
     - P3
   * - ``protect_resync_pending``
     - default, small
     - a command and a commit for the same frame, pending across a resync that
       skips it (both at the build after the resync, one ``EPOCH`` step, the
       resync's empty record on the old port) and across a resync to an
       earlier number (both stay pending)
     - P4
   * - ``protect_miss_at_switch``
     - default
     - the build of the switch frame misses its deadline: the empty record with
       ``MISS`` goes to the new port, nothing is flushed, every byte of the
       discarded build is regranted on the new port and conservation holds
     - P5
   * - ``protect_new_port_reports``
     - default, small
     - an ONU ranged only on port 1: its reports are dropped while port 0 is
       active, and reports that arrive after the build of S has started are
       converted with ``EQD1``, one of them landing in a slot that ``EQD0``
       would have missed
     - P6
   * - ``protect_unranged_onu``
     - default, small
     - an ONU ranged only on port 0 across a switch to port 1: stored reports
       flushed (``FLUSHED_REPORTS``), new ones dropped, no grant, until a
       commit ranges it on port 1
     - P6
   * - ``protect_wrong_port``
     - default, small
     - status reports and outcomes naming the wrong port for the oldest kept
       frame, the oldest frame the DBA accepts and the newest; stale, malformed
       and right-port reports beside them; ``STS_WRONG_PORT``, ``STS_DROP``
       and no ledger count from the dropped outcomes; the right report sets the
       demand
     - P7
   * - ``protect_switch_back``
     - default, small
     - a switch to port 1 and back within ``OUTCOME_FRAMES`` frames with
       outcomes of both ports mixed, and the outcomes of one frame of each port
       held until ``OUTCOME_FRAMES`` strobes later, when the other port is
       active; no drop, time-out or unknown outcome
     - P7
   * - ``protect_tuning_unranged``
     - default, small four-wavelength
     - moves of an ONU with a large delay on a port where it is not ranged,
       on the side of the largest new delay and of the smallest active one,
       on port 0 and on port 1, accepted; the same move ranged on both ports
       refused with ``TUNING``; blackout ends and ``BLACKOUT_DROP`` of each move
     - P9
   * - ``protect_switch_with_commit``
     - default
     - a forced switch in the frame of a commit that lengthens FL, moves one
       ONU, deactivates another and, through the switch, raises a delay from
       1,000 to 5,000 words after a last burst at FL; blackout ends, dropped
       items, no grant to the deactivated ONU, one ``EPOCH`` step
     - P1
   * - ``protect_slow_build``, ``protect_slow_build_auto``
     - default
     - the build of the switch frame, after a copy of the Alloc-ID table and
       with a full bank, still runs at its strobe (forced switch); the build of
       the frame before runs past the strobe of the automatic decision
       (automatic switch). Each list goes to the port of its strobe
     - P2
   * - ``protect_reset``
     - default, small
     - resets just after the strobe that starts the switching build, during the
       list before it and later, each with a read of ``PROTECT_STATUS`` in the
       first cycle after the reset (``FAULT`` of a level held through the reset,
       everything else 0); after a reset with a fault held, the counts start
       again from the first strobe
     - P2, P8

Unit tests
==========

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``common_*``
     - FIFO, register slice, multiplier, divider and RAM wrappers against plain
       models, with resets under traffic
   * - ``timebase_convert``, ``timebase_sequencer``
     - the exact conversion against wide arithmetic, strobes, holds, resyncs,
       and a stop in every cycle of a switch request, whose build must still
       start, end and be counted before the disable walk
   * - ``ingest_*``
     - validation order and counters with a stub time base
   * - ``predictor_*``
     - banks, binning, forwarding at every distance, generation flushes,
       and disabled entries holding fields that the commit checks refuse only
       for an enabled entry (``SPLITS`` of 0 or above ``MAX_SPLITS``, slots
       past the frame end), which must give no slot, demand or carry
   * - ``splitter_*``
     - split and cap, merge into (wavelength, start word) order at one grant per
       cycle, with equal start words on several wavelengths
   * - ``packer_*``
     - pinned placement, collisions, burst membership, gaps and fill, per
       wavelength and in group order (``packer_one`` with one wavelength);
       blackout ends from each list choice, blackout drops, the wait for a
       late choice, the record cap across groups and the load sums
   * - ``dba_*``
     - status demand, assured walk, polls, class walks, deficits, capacity and
       overhead per wavelength, moving ONUs, group order and the demand left
       per wavelength, with one wavelength (``dba_one``, ``dba_small``), two
       and four. Every list item is compared with the testbench's model,
       which merges an entry's grants into one item and returns unplaced
       words part by part
   * - ``ledger``, ``ledger_small``
     - byte places, outcome matching by frame and tag, regrant, timeouts,
       and deferred builds and bindings tied to the list chosen for each
       strobe: lists of the same number held over a resync back, a strobe
       with no list, a late repeat choice, a build started after its strobe,
       a context reused under a held repeat, and discards that a strobe
       passed in the emitter, released at once or kept for the repeat of the
       strobe before
   * - ``ledger_short_queue``
     - the ledger test with a queue of four events, so that the emitter's
       reports often wait for ``sent_ready``
   * - ``ledger_queue``
     - the ledger's event queue: the room signal, the reserve, pushes into the
       full queue while its head pops, and the one loss it flags
   * - ``emitter``, ``emitter_small``
     - lists, deadline, repeat, discards, backpressure, reports held for the
       ledger, list choices, and the wavelength field of build lists, repeats
       and the empty record
   * - ``regs``, ``regs_small``, ``regs_small4``, ``regs_two``, ``regs_header``
     - register map, commit checks and switch, moves and tuning need at
       ``switch_grant``, tuning rises from the smallest active delay on
       either port, Alloc-ID copy, C header, with 4, 1 and 2 wavelengths. A
       build requested before the strobe of its own frame and held past it
       by a ``FORCE`` or a ``COMMIT`` write, with an automatic request and
       with a forced command, keeps the port and takes a due commit, and the
       next build switches
   * - ``stats``, ``stats_small``
     - per-Alloc-ID words, histogram, load report latches, readout under load
   * - ``model_directed``, ``model_random``, ``model_random_wavelengths``
     - the reference model against hand-worked cases in ``dv/model/tests/cases``
       (one of them with four wavelengths, moves, blackouts and the load
       report, one with the ledger cases of held lists: a resync that
       gets no list, a frame number sent twice, a timeout before the list and
       a discard's bytes in the next regrant, and one with builds discarded
       for want of a buffer before and after their strobes) and its own
       invariants, the last with four wavelengths and moves committed in
       flight

DBA list items
--------------

An entry's grants of one build form one item, so most of what can go wrong
shows only in the words of a later frame. We work these cases by hand:

.. list-table::
   :header-rows: 1

   * - case
     - where
     - what is worked
   * - assured and both class walks in one item
     - ``best_effort_items.case`` (frame 12), ``dba_*`` (``case_item_parts``)
     - the item keeps the place of the assured grant, later grants pay no
       overhead, and the next item of another ONU pays one
   * - a return that spans two parts
     - ``best_effort_items.case`` (frames 12 and 13), ``dba_*``
       (``case_item_parts``)
     - the unplaced words come back from the second class walk's part first
       and the rest from the first class walk's part, so only those reach the
       deficit. The next build's share grant shows the deficit, and the load
       report shows the demand
   * - a poll followed by a class grant
     - ``best_effort_items.case`` (frame 14), ``dba_*``
       (``case_poll_then_class``)
     - one item with ``STATUS_REQUEST`` holding both grants. The unit case
       also returns the share part whole and part of the poll part
   * - a deficit above a lowered maximum
     - ``dba_*`` (``case_deficit_above_maximum``)
     - an item's return saturates the deficit at the build's maximum also
       when no word returns, which a later, higher maximum shows
   * - items merged in a frame with a quiet window
     - ``best_effort_fill.case``
     - a class grant joins the assured item of its entry, and an item of the
       ONU of the item before it joins that burst in the fill

The DBA unit test bounds the list time, from ``dba_start`` to the end beat,
by the walks plus the readout of the list RAM. The readout takes one cycle
per item and per cycle in which the sink held a beat back, and
``WAVELENGTHS + 5`` more.

Targets of the requirements
===========================

Each target is printed by the test that measures it, with the figure beside
the target, and the test fails when the target is missed.

.. list-table::
   :header-rows: 1

   * - target
     - figure printed
     - make target
   * - every record word for word over 2,000 random frames with commits in flight
     - lists and records matched, commits in flight
     - ``make test-random_long``
   * - radio slot boundary on the model's word
     - mismatching boundaries, if any
     - ``make test-radio_slot_boundary``
   * - fronthaul wait within one spacing plus one overhead for 99.9% of bytes
     - share of bytes in time, each miss
     - ``make test-fronthaul_wait``
   * - 1,024 records within 6,000 cycles of the strobe, ready half the time
     - cycles from the strobe to the list's last beat
     - ``make test-record_deadline_full``, ``make test-worst_case_build``
   * - build within the specification's ``BUILD_BOUND``
     - ``BUILD_CYCLES`` of the longest build
     - ``make test-worst_case_build``, ``make test-record_deadline_full``
   * - 97% of the words outside overhead and quiet windows granted
     - granted share in the worst frame
     - ``make test-upstream_efficiency``
   * - every record word for word with four wavelengths and moves in flight
     - lists and records matched, commits, moves
     - ``make test-wavelength_random_moves_long``
   * - fronthaul wait, four wavelengths, no ONU moving
     - share of bytes in time, each miss
     - ``make test-wavelength_wait``
   * - fronthaul wait from ``S + LOOKAHEAD`` after a switch to larger delays
       (missed on every build, see *Known issues*)
     - share of bytes in time, late bytes of each frame
     - ``make test-protect_wait_load``, ``make test-protect_wait_load_small``,
       ``make test-protect_wait_load_small4``, ``make
       test-protect_traffic_forced``, ``make test-protect_traffic_automatic``
   * - 1,024 records within 6,000 cycles, four wavelengths
     - cycles from the strobe to the list's last beat
     - ``make test-wavelength_deadline``, ``make test-wavelength_build``
   * - build within ``BUILD_BOUND``, four wavelengths
     - ``BUILD_CYCLES`` of the longest build
     - ``make test-wavelength_build``
   * - 97% efficiency, four wavelengths
     - granted share over all wavelengths and on the worst one
     - ``make test-wavelength_efficiency``, ``make
       test-wavelength_efficiency_unassured``

The record deadline is measured with the framer's alternating ready, so the
output is ready exactly every other cycle. ``worst_case_build`` gives every
strobe deadline 0, which puts it after the bound by which its build has ended,
so the figure is the list alone.

The DBA lists each best-effort Alloc-ID at most once per build, so the 480
best-effort entries of the default build give at most 480 fill items beside
the 512 pinned records. A list reaches ``MAX_RECORDS`` only when gap ends split
fill grants into fragments. ``record_deadline_full`` gives every slot a pinned
grant of fixed words followed by gaps of 43 and 73 words, and grants each
best-effort entry at most 16 to 47 words. These sizes do not tile the gaps, so
most gaps end inside a grant and the fill stops at the cap in every measured
frame. The four-wavelength tests (``wavelength_deadline``,
``wavelength_build``, ``wavelength_record_cap``) allow up to 2,000 words per
entry, more than any gap, so their grants are split at nearly every gap end.

Coverage runs
=============

Line and branch coverage and the cover points come from different runs.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - figure
     - runs
     - target
   * - line and branch coverage of ``rtl/dsc_*.v``
     - every unit test, and every top-level test of the small builds
       (``small`` and ``small4``), under Verilator with line coverage. Some of
       the random and wait tests run shorter there (table below)
     - ``make coverage``
   * - cover points
     - every run of ``make test`` in the simulator, the default build
       included, on all seeds and at full length
     - ``make coverage``, which reads the runs that ``make test`` left in
       the same build folder

The default build's top-level tests run only in the simulator. Under
Verilator their runs took 150 to 200 seconds each and their model 20 to 40
minutes to build, the largest share of the coverage target. Every unit also has a unit test at its default
parameters (``dba_default``, ``emitter``, ``ingest_default``, ``ledger``,
``packer_default``, ``predictor_default``, ``regs``, ``splitter_default``,
``stats``, ``timebase_convert``, ``timebase_sequencer`` and ``common_ram``
for the RAM wrappers), so the lines that only the default sizes reach are
measured there.

We compared the two sets once, with Verilator coverage runs of 84 of the 86
runs of the default build's top-level tests beside the coverage set (the two
seeds of ``random_traffic`` ran past their time limit at full length and gave
no data). The coverage set reached every line they reached and every branch
but one, the clamp of a fronthaul entry's ``SPLITS`` above ``MAX_SPLITS`` in
the predictor's slot walk, which each of those runs reached once. The
predictor's unit test now drives disabled
entries with such fields, which the commit checks allow, and reaches it.
No exclusion was added for the default build.

The runs in the table below are shorter under coverage, because what they
exist for is reached early and the rest of their length repeats random
traffic of the same kind or only adds bytes to a measured figure. ``make
test`` keeps every seed and frame count, and the figures are taken from it. A
coverage run's options are read ahead of the test's own, so ``frames=N``
there replaces the test's count.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - test
     - coverage run
     - why the purpose allows it
   * - ``random_traffic_small``
     - seed 1, ``frames=30``
     - ``make test`` runs 200 frames on two seeds. The first commit in
       flight comes by frame 12, so 30 frames still hold at least one
   * - ``random_traffic_small_random_state``
     - ``frames=20``
     - the random start state matters up to the reset and the first lists,
       and 20 frames still hold a commit in flight
   * - ``wavelength_random_small4``, ``wavelength_random_moves_small4``
     - ``frames=24``
     - the first commit comes by frame 6, so 24 frames hold at least one
       commit in flight, and with moves the test still fails if no ONU moved
   * - ``fronthaul_wait_small``, ``wavelength_wait_small4``
     - ``frames=10``
     - the frame count only sets how many bytes the wait figure is taken
       over. Ten measured frames go through the same checks, the 99.9% share
       included
   * - ``protect_wait_load_small``, ``protect_wait_load_small4``
     - ``frames=10``
     - the misses after the switch lie in the first measured frames, so ten
       frames still reach them and go through the same checks. The other
       frames only add bytes to the figure
   * - ``protect_random_small``
     - seed 1
     - the second seed draws the same kinds of events on the same build
   * - ``protect_random_small4``
     - ``frames=40``
     - protection events are still drawn in frames 3 to 31, and the test
       still fails without a switch

Cover points
============

``dsc_cover`` watches the top's ports, the bus-functional models and the
reference model's state, never the RTL's internals. It samples at the falling
edge, after the scoreboard has handed the rising edge's traffic to the model.
Counter cover points are hit when a counter read over APB returns more than
the previous read of that counter. The model counts collision cuts and drops,
last slots capped at the frame end and regrants held to their bound for the
cover points; it never reads these counts back.

A cover point is a cover property labelled ``cp_NAME``, in ``dsc_cover`` or
in a unit checker. Each one counts its own hits in its action block, and at
the end of a run the counts are appended to the file named by
``+cover_log``. Every run of ``make test`` in the simulator writes
``covers.txt`` beside its result, and ``make coverage`` adds these files up
over the runs that passed or are known failures. It fails on a cover point
with no hit, a label declared twice, a line it cannot read and a missing or
unreadable result of ``make test``, so ``make test`` must run first in the
same build folder. A failed run is not counted. Verilator does not run the
action blocks, so its runs count no cover point. A run started by hand with
``+cover_report`` also prints every cover point's count after the verdict.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
     - hit by
   * - ``cp_commit_eight_frames_in_flight``
     - a switch while running finds reports in eight frames from the built one on
     - ``commit_in_flight``
   * - ``cp_report_after_records_out``
     - a late report targets a frame whose list is already sent
     - ``late_report``
   * - ``cp_slot_crosses_frame_end``
     - a last slot's demand runs past ``FL``
     - ``frame_edges``
   * - ``cp_max_eqd_onu_deactivated``
     - a switch deactivates an ONU whose delay equals ``FL`` while its entry
       has reports stored
     - ``onu_deactivate``
   * - ``cp_eqd_change_collision``
     - pinned records of two ONUs carry ``COLLISION`` in a frame built under a
       switch that changed a delay
     - ``pinned_collision``
   * - ``cp_flag_pinned``, ``cp_flag_first``, ``cp_flag_empty``
     - a record with that flag is sent
     - ``fronthaul_path``
   * - ``cp_flag_status_request``
     - as above
     - ``best_effort_fill``
   * - ``cp_flag_quiet``
     - as above
     - ``frame_edges``
   * - ``cp_flag_collision``
     - as above
     - ``pinned_collision``
   * - ``cp_flag_repeat``, ``cp_flag_miss``
     - as above
     - ``deadline_miss``
   * - ``cp_count_adv_malformed``, ``cp_count_adv_unknown``,
       ``cp_count_adv_onu_mismatch``, ``cp_count_adv_bank_full``,
       ``cp_count_sts_malformed``, ``cp_count_tod_alarm``,
       ``cp_count_strobe_early``
     - the counter reads back higher
     - ``input_errors``
   * - ``cp_count_adv_onu_inactive``
     - as above
     - ``onu_deactivate``
   * - ``cp_count_adv_out_of_window``, ``cp_count_adv_late``
     - as above
     - ``late_report``
   * - ``cp_count_sts_unknown``, ``cp_count_sts_stale``
     - as above
     - ``best_effort_fill``
   * - ``cp_count_out_duplicate``, ``cp_count_out_stale``,
       ``cp_count_out_unknown``, ``cp_count_out_timeout``
     - as above
     - ``ledger_regrant``, ``outcome_drops``
   * - ``cp_count_collision``
     - as above
     - ``pinned_collision``
   * - ``cp_count_deadline_miss``
     - as above
     - ``deadline_miss``
   * - ``cp_count_record_cap``
     - as above
     - ``record_deadline_full``, ``worst_case_build``
   * - ``cp_count_commit_refused``
     - as above
     - ``frame_edges``
   * - ``cp_count_resync``
     - as above
     - ``resync``
   * - ``cp_count_idle_drop``
     - as above
     - ``reset``
   * - ``cp_count_flushed_reports``
     - as above
     - ``entry_reassign``
   * - ``cp_drop_adv_idle``, ``cp_drop_adv_malformed``, ``cp_drop_adv_unknown``,
       ``cp_drop_adv_onu_mismatch``, ``cp_drop_adv_onu_inactive``,
       ``cp_drop_adv_bank_full``, ``cp_drop_sts_idle``,
       ``cp_drop_sts_malformed``, ``cp_drop_out_malformed``
     - the model drops an advance report, status report or outcome for that
       reason
     - ``input_errors``
   * - ``cp_drop_adv_out_of_window``
     - as above
     - ``late_report``
   * - ``cp_drop_sts_unknown``, ``cp_drop_sts_stale``
     - as above
     - ``best_effort_fill``
   * - ``cp_drop_out_duplicate``, ``cp_drop_out_stale``, ``cp_drop_out_unknown``
     - as above
     - ``ledger_regrant``, ``outcome_drops``
   * - ``cp_miss_repeat``, ``cp_miss_empty``
     - a record with ``MISS`` and ``REPEAT``, or with ``MISS`` and ``EMPTY``
     - ``deadline_miss``
   * - ``cp_resync_skip``, ``cp_resync_repeat``, ``cp_resync_back``
     - a resync to a later, the same or an earlier frame number
     - ``resync``
   * - ``cp_collision_cut``, ``cp_collision_drop``
     - the model's placement cuts, or drops, a grant
     - ``pinned_collision``
   * - ``cp_collision_quiet``
     - a quiet window record carries ``COLLISION``
     - ``frame_edges``
   * - ``cp_regrant_bound``
     - a build takes a regrant held to ``REGRANT_BOUND`` from a larger backlog
     - ``ledger_regrant``, ``outcome_drops``
   * - ``cp_status_later_grants``
     - an accepted status report's Alloc-ID has words placed in frames built
       after the report's frame
     - ``best_effort_fill``
   * - ``cp_move``
     - a build of the model moves an ONU
     - ``wavelength_random_moves``
   * - ``cp_move_old_burst_at_fl``
     - a moving ONU's end distance is 0 after a list from a build
     - ``move_old_burst_at_fl``
   * - ``cp_move_tune_full_frame``
     - a moving ONU has ``TUNE_WORDS`` equal to FL
     - ``move_tune_full_frame``
   * - ``cp_move_slot_across_blackout``
     - a slot of a moving ONU has its overhead before the blackout end and its
       start at or after it
     - ``move_slot_across_blackout``
   * - ``cp_move_after_repeat``, ``cp_move_after_resync``
     - an ONU moves in the build after a repeated list, or after a resync
     - ``move_after_repeat``, ``move_after_resync``
   * - ``cp_move_back_in_blackout``
     - an ONU moves one build after its last move, with the end distance taken
       from that move's blackout end
     - ``move_back``
   * - ``cp_move_delay_rise``, ``cp_move_frame_length``
     - a move whose commit raises the ONU's delay, or changes FL
     - ``move_delay_rise``, ``move_frame_length``
   * - ``cp_move_reactivate``, ``cp_move_deactivate``
     - a move whose commit activates, or deactivates, the ONU
     - ``move_reactivate``, ``move_deactivate``
   * - ``cp_move_collision``
     - a pinned record of a moving ONU carries ``COLLISION`` on its new
       wavelength
     - ``move_collision``
   * - ``cp_blackout_beside_pinned``
     - another ONU's pinned record without ``COLLISION`` starts before the
       blackout end on the moving ONU's new wavelength
     - ``move_collision``
   * - ``cp_move_bytes_after_blackout``
     - a slot of a moving ONU after a blacked-out slot of the same entry
       carries bytes
     - ``move_wait``
   * - ``cp_move_list_streaming``
     - a move's build starts at a strobe while a list is still being sent at
       the port (the model runs the build later, at the first message or
       access after the strobe, so the list open at the strobe counts)
     - ``move_slow_list``
   * - ``cp_quiet_beside_grant``
     - a built list has a quiet window and a grant of another wavelength on
       common words
     - ``wavelength_quiet``
   * - ``cp_cap_rotates``
     - builds of two consecutive frames both reach ``MAX_RECORDS``, and their
       fill stops on different wavelengths
     - ``wavelength_record_cap``
   * - ``cp_refused_onu_wavelength``, ``cp_refused_quiet_one_wavelength``,
       ``cp_quiet_overlap_two_wavelengths``, ``cp_refused_tuning``,
       ``cp_tuning_at_limit``
     - a commit refused for an ONU wavelength out of range, for overlapping
       windows of one wavelength or for tuning; a commit accepted with
       overlapping windows of two wavelengths, or with a move whose
       ``TUNE_WORDS`` plus rise equals the smaller FL
     - ``wavelength_commit_checks``, ``wavelength_commit_checks_small`` (the
       wavelength out of range)
   * - ``cp_load_report_read``
     - a load report register reads nonzero
     - ``load_report``, ``load_report_during_build``
   * - ``cp_count_blackout_drop``
     - the counter reads back higher
     - ``protect_larger_delays``
   * - ``cp_count_switch``
     - as above
     - ``protect_larger_delays``, ``protect_traffic_automatic``
   * - ``cp_count_sts_wrong_port``
     - as above
     - ``protect_random``
   * - ``cp_switch_automatic``
     - a build switches with ``LAST_CAUSE`` 1
     - ``protect_traffic_automatic``
   * - ``cp_switch_forced``
     - a build switches with ``LAST_CAUSE`` 2
     - ``protect_traffic_forced``
   * - ``cp_switch_both``
     - a build switches with ``LAST_CAUSE`` 3, once, to the other port
     - ``protect_traffic_forced``
   * - ``cp_switch_frames_in_flight``
     - a switch finds reports in ``LOOKAHEAD`` frames from the built one on
     - ``protect_traffic_automatic``
   * - ``cp_force_refused``
     - a ``FORCE`` write is refused as late
     - ``protect_force_late``, ``protect_random_small``
   * - ``cp_force_replaced``
     - an accepted ``FORCE`` write finds a command pending
     - ``protect_force_replaced``
   * - ``cp_force_active_port``
     - a pending command naming the active port is taken at a build that the
       automatic rule switches
     - ``protect_force_active_port``
   * - ``cp_rise_blackout_switch``
     - an ONU is blacked out by a delay rise without a move, at a build that
       switches the port
     - ``protect_larger_delays``
   * - ``cp_rise_blackout_commit``
     - as above, at a build that switches in a commit and not the port
     - ``commit_in_flight``, ``protect_random``
   * - ``cp_wrong_port_status``, ``cp_wrong_port_outcome``
     - a status report or an outcome is dropped as ``STS_WRONG_PORT``
     - ``protect_random``
   * - ``cp_cut_missing_outcome``
     - a missing outcome from the receiver of a cut port reaches the ledger
     - ``protect_traffic_automatic``
   * - ``cp_list_on_port1``
     - a list ends with TDEST 1
     - ``protect_traffic_forced``

The checkers of the register unit's protection block and of the ingest carry
cover points of their own for the protection rules. They watch the RTL's
state, so they show that the design itself, and not only the model, went
through each case. The coverage target requires them as well.

.. list-table::
   :header-rows: 1

   * - cover point
     - hit when
     - hit by
   * - ``cp_protect_switch_automatic``, ``cp_protect_switch_forced``,
       ``cp_protect_switch_both``
     - ``switch_event`` with ``last_cause`` 1, 2 or 3
     - ``protect_traffic_automatic``, ``protect_traffic_forced`` (2 and 3)
   * - ``cp_protect_force_refused``
     - ``force_refused`` pulses after a late ``FORCE`` write
     - ``protect_force_late``
   * - ``cp_protect_force_replaced``
     - a ``FORCE`` write accepted while a command was pending
     - ``protect_force_replaced``
   * - ``cp_ingest_wrong_port_status``, ``cp_ingest_wrong_port_outcome``
     - the last beat of a status report, or an outcome, naming the wrong
       port while the block runs
     - ``protect_wrong_port``, ``protect_random``
   * - ``cp_list_choice_late``
     - a list choice reported to the ledger in the cycle of a strobe or the
       one after, which the ledger gives to the strobe before
     - ``release_near_strobe``

Limits
======

* The hit table comes from the simulator runs of ``make test``, which are
  also the runs that the coverage target counts. Sixteen points are hit only
  on the default build: ``cp_commit_eight_frames_in_flight``,
  ``cp_eqd_change_collision``, ``cp_flag_repeat``, ``cp_flag_miss``,
  ``cp_count_deadline_miss``, ``cp_count_record_cap``, ``cp_miss_repeat``,
  ``cp_miss_empty``, ``cp_move_old_burst_at_fl``, ``cp_move_after_repeat``,
  ``cp_move_after_resync``, ``cp_move_collision``,
  ``cp_blackout_beside_pinned``, ``cp_move_bytes_after_blackout``,
  ``cp_move_list_streaming`` and ``cp_cap_rotates``.
* Pairs of rows such as ``cp_move_after_repeat`` and ``cp_move_after_resync``
  name their tests in the same order, one test for each point.
* ``record_deadline`` and ``record_deadline_full`` strobe with random
  deadlines. A large deadline lets a strobe come while its build still runs,
  and the measured time then includes the wait for the build. Only the first
  measured frame is exposed, because the testbench waits for every later
  build to end before the next strobe.
* The specification's lower bound of a build stays below the minimum strobe
  spacing, so a deadline miss cannot be forced from the specification alone.
  The miss tests run open strobes on the default build and fail if the miss
  they need does not happen.
