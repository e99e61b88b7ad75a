=============================
Discus-DBA microarchitecture
=============================

The block is ten units on one clock, wired in ``dsc_top``. A build passes from
the predictor through the splitter and the packer to the DBA and back to the
packer's fill, each stage started by the one before and answering with its end
beat, while the ingest, the ledger and the statistics follow the inputs and
the records sent. Every boundary between units is a valid/ready stream or a
pulse with a fixed latency, given below with what each signal means and when
it is valid. Shared widths are in ``rtl/dsc_widths.vh``, and field positions
and event numbers in ``rtl/dsc_defs.vh``.

Beside the ten units, ``dsc_top`` holds one instance of its own,
``u_fault_sync``, the two-flop synchronizer wrapper (``dsc_sync``) that takes
the asynchronous ``port_fault`` levels to the register unit as
``port_fault_sync``. No other input crosses from another clock.

General rules
=============

* One clock, synchronous active-low reset. Every unit resets its control state
  and reaches a defined idle state in the cycle after reset is released.
* Units with state in RAM run an initialization walk after reset and then hold
  ``init_done_<unit>`` high until the next reset. ``init_done`` is the AND of
  them all. The ingest keeps both TREADY outputs low, the emitter keeps TVALID
  low and the register unit holds PREADY low until ``init_done``.
* A pulse is high for exactly one cycle. A level stays until its condition ends.
* Valid/ready streams follow AXI rules: data is held while valid is high and
  ready is low, and valid does not wait for ready.
* Every stream of one build ends with a beat whose ``end`` bit is set. That
  beat carries no data. A build with no items sends only the end beat.
* Every array of 64 or more entries sits behind a RAM wrapper, except the
  tables that must be read in parallel, switched or cleared in one cycle. These
  stay flops: the ONU table's shadow and active copies (the delay and ranged
  bit of each port, wavelength and active bit, 128 entries each, switched at
  once at a commit) with the served bits and delays of the active port,
  the shadow tuning table (``TUNE_WORDS``, 2,048 bits) with the active tuning
  need derived from it at each switch, the register
  unit's changed-ONU and dirty-entry bits, which are scanned many at a time,
  and the fill's fragment-number valid bits, which are cleared at the start of
  every build.

Configuration
=============

``dsc_regs`` drives the active configuration on the ``cfg_*`` buses, flattened
with entry 0 in the low bits. The buses change only at the clock edge that
raises ``switch_grant``, so in the cycle where ``switch_grant`` is high they
already hold the new values. ``cfg_profile_overhead`` is guard plus preamble
plus delimiter of each profile. ``cfg_fh_flush`` is a pulse vector in the
``switch_grant`` cycle, with a bit set for every fronthaul entry whose
generation was incremented by that switch. ``cfg_onu_active`` is the served
bit (``ACTIVE`` and ``RANGEDp``) and ``cfg_onu_eqd`` the delay ``EQDp`` of the
port p of the build, both registers of their own that load at the switch
edge, so no port select sits in front of their readers.

The register unit is split by job. ``dsc_regs`` only wires the parts:

* ``dsc_regs_apb`` decodes and answers APB accesses, and its
  ``dsc_regs_control`` holds the control and protection registers, their
  read views and the interrupt status;
* ``dsc_regs_switch`` holds the commit status and the switch handshake with
  the time base and ``dsc_regs_protect``;
* ``dsc_regs_protect`` holds the fault counts, the automatic request, the
  forced command and the port (see `Port switch`_);
* ``dsc_regs_shadow`` holds the shadow copy with its read view, and
  ``dsc_regs_config`` the active copy and the generations;
* ``dsc_regs_tuning``, ``dsc_regs_check`` and ``dsc_regs_alloc`` are described
  below.

A write to a register or a flop table is registered in its setup cycle as the
word, its byte strobes and its word address. At the edge that completes the
access each table writes the byte lanes whose strobe is set in the addressed
entry, so the read multiplexer is not on the write path. The ONU table and the
tuning table take the word and the strobes from copies of their own
(``keep``), which keeps each of these nets near 150 loads.

APB read path
-------------

A read of a register or a flop table takes one wait state, so that no table
multiplexer starts at the port:

* In the setup cycle ``dsc_regs_apb`` registers the word address in
  ``read_address_reg`` and a one-hot select of the read source in
  ``read_select_reg``. Both are loaded by reads only, so the read views and
  the write selects are driven by different flops.
* In the first access cycle every source forms its view of
  ``read_address``, and one AND-OR under the registered select loads
  ``prdata_reg``. PREADY is raised at the same edge, so the access completes
  in the next cycle.
* An empty select is an unmapped read and returns PSLVERR after the same
  wait state.

Sources 0 and 1 are the control and the protection registers of
``dsc_regs_control``. Each table module is one more source with two outputs:
``hit``, decoded from the port address in the setup cycle, and ``read_data``,
formed from ``read_address`` alone. The hits also decide writes, which stay
without wait states. The hits of the sources must never overlap, because their
views are ORed. The table sources are ``dsc_regs_shadow`` (scalars, fronthaul,
ONU, profile and quiet window tables) and ``dsc_regs_tuning``. Alloc-ID and
counter reads keep their own states (``AP_ALLOC``, ``AP_READOUT``) and load
``prdata_reg`` when their owner answers.

A new table joins the read path in ``dsc_regs`` as follows:

* its module takes ``address`` and ``read_address`` and drives ``hit`` and
  ``read_data`` as above;
* ``READ_SOURCES`` grows by one, and the table gets its own ``SOURCE_*``
  index into ``source_hit`` and ``source_data``;
* a write to it is taken with ``config_write``, ``write_address`` and the
  registered write word, like the other shadow tables.

The dispatch treats every table hit as a shadow write, so a read-only table
also needs its writes refused there.

A new control register sets its bit in ``CONTROL_MAPPED``, and in
``CONTROL_WRITABLE`` if it can be written, and gets an item in the control
read view, which decodes ``read_address_reg``.

Commit switch
-------------

The time base raises ``switch_request`` with ``switch_frame`` (the frame of the
build about to start) and holds both until ``switch_grant``. The build starts
in the cycle in which the request is taken: ``dsc_regs_switch`` pulses
``decide`` to ``dsc_regs_protect`` and, from the next cycle (``SW_LOW``), holds
``switch_frame`` as the latest started build for the ``PASSED`` check and the
forced command's late check. ``switch_port`` answers in ``SW_COMPARE``. There
the unit either grants at once, when neither a commit (``switch_frame >= C``)
nor a port change is due, or runs the switch steps and grants at their end. No
build is decided while a ``COMMIT`` access is in its setup phase or, when it
is checked, in its wait states or the cycle that completes it
(``commit_hold``), or while a ``FORCE`` write is in its setup or access phase
or in the two cycles after it (``force_hold``). The late checks of both
therefore compare against a build that started before the access. An access
that begins after the decision can see the grant in its wait states. Such a
hold can carry a build's start past the strobe of its own frame. The build
still takes a due commit, and only its port decision changes (see `Switch
control`_).

Every grant is followed by ``build_start`` in the next cycle, also when
``ctrl_enable`` fell while the request was up (see `Frame sequencing`_).

A switch made while the block is not running changes the ``cfg_*`` buses and
pulses ``cfg_fh_flush`` with no ``switch_grant``. A ``switch_request`` that
arrives during it waits for it and then starts with its own port decision.
``cfg_fh_eligible`` marks the enabled entries whose ONU is served; the
predictor walks only those. ``cfg_epoch`` moves on once at every switch, a
commit, a port change or both, with or without ``switch_grant``, and the
predictor rebuilds its slot-start table and the multiples of ``WAIT_BIN`` only
when the epoch has changed.

The switch cycle (``SW_APPLY``) is flagged one cycle ahead, and the flag is
registered into copies of the switch enable. ``dsc_regs_config`` has one for
the scalars, one for the profiles and quiet windows, one for every two
fronthaul entries and one for every eight ONUs, each in two kinds: the copy of
the shadow copy, which loads only when a commit is switched in, and the
presented served bits, delays, eligible entries and generations, which load
at every switch. ``dsc_regs_tuning`` has one for every eight ONUs. All copies
load from the same condition in the same edge, so the whole active copy still
changes in one edge, while no enable drives more than about 300 flops.
``switch_apply_reg`` in ``dsc_regs_switch`` is one more copy and drives only
the commit status, ``cfg_epoch``, ``apply_switch`` and the ``COMMIT_DONE``
interrupt bit, which a port change alone leaves alone, as it leaves
``PENDING``.

Everything a switch loads is prepared in two steps from the copy that the
build will use (the shadow copy at a commit, the active one otherwise) and
from its port. The selects are registered per group of ONUs and entries in
``SW_PREPARE``. At the end of ``SW_PREPARE_SECOND`` each ONU's next served bit
and delay are registered, with each entry's next ``ENABLE`` and ``ONU`` and
whether a commit changes its fields. One step later the generation bumps (a
field change, or a served bit of the entry's ONU that differs from the
presented one) and the eligible entries are registered. The blackouts of the
build are taken from the same steps (``dsc_regs_tuning``):

* ``cfg_onu_moving`` is set for every ONU that moves (its ``WAVELENGTH``
  differs between the copies at a commit) or whose delay rises (the next
  delay is above the presented one), but only when the switch answers a
  build's ``switch_request``. A switch made while not running clears it, and
  so does a ``switch_grant`` with nothing switched. The set and the need are
  loaded at every switch, and each group of eight ONUs has a valid flag that
  masks its outputs. Only the flags are cleared, because the grant decision
  comes late in its cycle and would otherwise reach every flop of both tables.
  The buses still change in the edge that raises ``switch_grant``.
* ``cfg_onu_tune_need`` is ``T + E_Y - E_{Y-1}`` in one 18-bit three-input add
  (``T`` the shadow ``TUNE_WORDS`` of a moving ONU, else 0), registered a step
  ahead, then set to 0 when not positive and to ``FL(Y)`` when above it as it
  loads. It is the only active form of ``TUNE_WORDS``, so the tuning table has
  no active copy.
* ``cfg_fh_wavelength``, like ``cfg_fh_eligible``, is registered every cycle
  from the shadow copy through one ONU select per fronthaul entry and copied at
  the switch. The shadow copy is frozen for many cycles before any switch, so
  the copied value has settled and no ONU select sits on the splitter's path.

Commit checks
-------------

``dsc_regs_check`` walks the shadow copy one fronthaul entry and one group of
``ceil(ONUS / 32)`` ONUs per step, in as many steps as the larger of
``FH_ALLOCS`` and the number of groups (32 steps in the default build). Each fronthaul entry's
last slot start is formed by five shifted adds, one per stage. Each ONU is
checked for ``EQD0``, ``EQD1`` and ``WAVELENGTH`` in the stage after its
select, and a moving ONU's tuning time in four stages of one add or compare
each: the largest shadow delay of the shadow ranged ports and the smallest
active delay of the active ranged ports, their rise (0 when negative or when a
side has no ranged port), ``TUNE_WORDS`` plus the rise, and the compare with
the smaller of the active and shadow ``FL``, which is taken at the start. The
tuning stages end before the last slot start, so they add no wait state. The
quiet-window pairs (order and overlap within one wavelength) and the scalars
are decided in the first two cycles. A ``COMMIT`` write completes after 41
wait states in the default build, against the specification's 64.

Port switch
-----------

The switch state lives in two places. ``dsc_regs_protect`` keeps the fault
counts, the automatic request, the forced command, ``active_port`` (toggled
by ``apply_switch`` in the switch edge) and the cause and frame of the last
switch. Its ``build_port`` is the port of the latest build started, which
moves in the cycle after a ``decide`` that switches, and leaves the register
unit as ``active_port`` for the ingest and the emitter, so a strobe that comes
during the switch steps already gets the new port. ``dsc_regs_switch`` keeps
whether the switch in progress copies a commit and whether it changes the
port, and ``dsc_regs_config`` the presented served bits and delays.

A port change alone takes the same steps as a commit switch but starts no
Alloc-ID copy, so ``SW_COPY`` lasts one cycle. From the request, a build start
with nothing to switch is granted in 3 cycles, one with a port change alone in
7 and one with a commit (no Alloc-ID entry written) in 8, as measured by the
unit testbench. A commit and a port change at one build cost the same as the
commit alone.

The register checker asserts that no build is decided in a ``COMMIT`` access's
wait states or while an access holds the start, that ``EPOCH`` steps by one
and only at a switch, that ``active_port`` changes only in the cycle after a
decision while running, that a decision for the frame of the latest
``strobe_event`` (its ``strobe_frame``) leaves ``active_port`` as it is, and
that no tuning need is above ``FL``.

Switch control
--------------

``port_fault`` passes through ``u_fault_sync`` in ``dsc_top`` (``dsc_sync``,
two flops) and reaches ``dsc_regs_protect`` as ``fault_sync``.
``PROTECT_STATUS.FAULT`` shows these levels as they are. The time base raises
``strobe_event`` one cycle after ``frame_start``, so the unit delays the
levels by two more flops, and the sample that a strobe counts is the input
level of the third cycle before its ``frame_start``. The delay is
``SYNC_DEPTH + STROBE_LATENCY - 2`` flops, and ``STROBE_LATENCY`` must be
raised if ``strobe_event`` ever reaches the unit later.

At each ``strobe_event`` both counts are updated and the automatic request is
worked out for either port as the active one. The port of the latest build
started picks the answer last, with a build decided in the same cycle already
counted, so the strobe and the build's decision meet on a short path. The
register unit takes no build decision in a ``strobe_event`` cycle, because
the ingest and the emitter sample the strobe's port in that cycle. A request
seen then is decided one cycle later, with the strobe's own automatic
request. ``dsc_regs_protect`` alone would give a ``decide`` in the strobe's
cycle the request from before the strobe and leave the strobe's request for
the next build, and its unit test drives that case.

The forced command's late check is one 32-bit subtraction in the cycle of
the ``FORCE`` write, and the check that a pending command is due (the build's
frame at or after S) one subtraction in the ``decide`` cycle. The decision,
its cause and the build's frame are held until ``apply_switch``, which loads
``LAST_CAUSE`` and ``SWITCH_FRAME`` in the edge that toggles ``active_port``.
``switch_port`` is cleared only by ``apply_switch``. A stop between a
decision and its switch edge keeps it, because the register unit runs the
steps of a started build to their end, and the served bits and delays must
switch with the port. A ``COMMIT`` write holds build decisions from its setup
phase through the cycle that completes it, so a build decided next to it
always follows the status that the write leaves.

A build whose frame is already the current frame takes neither the automatic
request nor the forced command. ``own_strobe_reg`` registers
``switch_request & (switch_frame == current_frame)`` every cycle, and a
``decide`` with it set decides no port change and leaves the request and the
command as they are. The register is exact in every decide cycle, because
``current_frame`` moves only in a ``strobe_event`` cycle, in which no build is
decided, and a request never begins with its own frame current. The 32-bit
compare therefore stays off the decide path, which gains one gate.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - ``frame_start``
     - ``strobe_event`` (time base)
     - 1
   * - ``frame_start``
     - fault counts and automatic request of that strobe
     - 2
   * - ``decide``
     - ``switch_port``, ``build_port``, pending command cleared
     - 1
   * - ``apply_switch``
     - ``active_port``, ``LAST_CAUSE``, ``SWITCH_FRAME``, ``switch_event``
     - 1
   * - ``force_write``
     - ``force_refused``, ``FORCE_PENDING``, ``FORCE_REFUSED``
     - 1

Alloc-ID table port
-------------------

``alloc_rd_enable`` with ``alloc_rd_index`` returns the active entry on
``alloc_rd_data`` two cycles later (RAM latency). Only the DBA reads it, and
never during a switch. Bits: [13:0] ALLOC_ID, [21:14] ONU, [23:22] CLASS,
[25:24] PROFILE, [26] ENABLE, [42:27] ASSURED, [58:43] MAXIMUM, [66:59] WEIGHT,
[71:67] 0.

Counter readout
---------------

For a read of a counter range the register unit raises ``readout_request`` for
one cycle with ``readout_address`` (held until the answer). The unit that owns
the range answers with a ``readout_ack`` pulse and ``readout_data`` within 64
cycles. The statistics unit owns 0x0100 to 0x01FF, 0x0E00 to 0x0E3F and 0x8000
to 0xBFFF; the ledger owns 0x0C00 to 0x0DFF. The register unit decides whether
an address is mapped before it asks.

Events
------

Each unit drives an ``event_<unit>`` vector of pulses, bit k for error counter
k, at most one pulse per bit and cycle. The top ORs them into ``event_pulse``
for the statistics unit (counters) and the register unit (interrupt status).
Every counter has one source:

.. list-table::
   :header-rows: 1

   * - unit
     - events
   * - registers
     - ``COMMIT_REFUSED`` (refused commits and forced commands), ``SWITCH``
   * - time base
     - ``RESYNC``, ``TOD_ALARM``, ``STROBE_EARLY``
   * - ingest
     - ``ADV_MALFORMED``, ``ADV_UNKNOWN``, ``ADV_ONU_MISMATCH``, ``ADV_ONU_INACTIVE``, ``ADV_OUT_OF_WINDOW``, ``ADV_LATE``, ``STS_MALFORMED``, ``IDLE_DROP``
   * - predictor
     - ``ADV_BANK_FULL``, ``FLUSHED_REPORTS``
   * - packer
     - ``COLLISION``, ``RECORD_CAP``, ``BLACKOUT_DROP``
   * - emitter
     - ``DEADLINE_MISS``
   * - ledger
     - ``OUT_DUPLICATE``, ``OUT_STALE``, ``OUT_UNKNOWN``, ``OUT_TIMEOUT``
   * - DBA
     - ``STS_UNKNOWN``, ``STS_STALE``

Wavelength signals
==================

The wavelength field is ``WAVELENGTH_W`` (2) bits wherever it appears, and
vectors per wavelength are flattened with wavelength 0 in the low bits. With
``WAVELENGTHS = 1`` every wavelength field is 0.

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning and timing
   * - ``cfg_onu_wavelength``
     - registers, DBA
     - ``ONUS x WAVELENGTH_W``, the active ``WAVELENGTH`` of each ONU, switched
       with the other ``cfg_*`` buses
   * - ``cfg_fh_wavelength``
     - registers, splitter
     - ``FH_ALLOCS x WAVELENGTH_W``, the active wavelength of each fronthaul
       entry's ONU, switched with the other ``cfg_*`` buses
   * - ``cfg_quiet_wavelength``
     - registers, packer
     - ``QUIET_WINDOWS x WAVELENGTH_W``, active ``WAVELENGTH`` of each window
   * - ``cfg_onu_moving``
     - registers, packer and DBA
     - ``ONUS`` bits, set at a ``switch_grant`` for every ONU that the switch
       blacks out (it moves or its delay rises), and cleared at every other
       ``switch_grant`` and at a switch made while the block is not running;
       so it holds for the whole build that the switch started
   * - ``cfg_onu_tune_need``
     - registers, packer
     - ``ONUS x WORD_W``, ``NEED_Y`` of each ONU (0 where
       ``cfg_onu_moving`` is clear), with the same timing
   * - ``m_pin_wavelength``
     - splitter, packer
     - the item's wavelength, the most significant part of the merge key
   * - ``dba_capacity``
     - packer, DBA
     - ``WAVELENGTHS x FREE_WORDS_W``, the gap words of each wavelength, valid
       with ``dba_start``
   * - ``m_be_wavelength``
     - DBA, packer
     - the list item's wavelength; the DBA sends the list grouped by
       wavelength in the group order of the frame being built, each group in
       the order its grants were made
   * - ``list_choice_valid``, ``list_choice_frame``, ``list_choice_source``
     - emitter, packer, ledger
     - a pulse when the emitter decides what strobe n gets, with n and the
       source (0 the build's list, 1 a repeat, 2 the empty record, 3 no
       list); one pulse per accepted strobe while running,
       in strobe order, one cycle after the decision. A strobe that gets no
       list is decided in the cycle of the strobe that passes it, or of the
       fall of ``running``
   * - ``load_pinned``, ``load_be``, ``load_idle``
     - packer, statistics
     - ``WAVELENGTHS x LOAD_W``, the build's load sums, final in the
       ``build_done`` cycle and held until the next ``build_done``
   * - ``load_unserved``
     - DBA, statistics
     - ``WAVELENGTHS x LOAD_W``, final four cycles after ``build_done`` and
       held until the DBA's next assured walk begins
   * - ``discard_passed``
     - emitter, ledger
     - with ``build_discard``, a strobe reached the ledger while the discard
       waited in the emitter
   * - ``sent_ready``
     - ledger, emitter
     - the ledger's event queue has room for a report; ``sent_valid``,
       ``list_done`` and ``build_discard`` are taken in a cycle with
       ``sent_ready`` high and held until then. It comes from the queue's
       count register alone

The statistics unit latches the packer's sums and ``build_frame`` in the
``build_done`` cycle, taken from the packer's copies (``stats_build_done``),
and ``load_unserved`` four cycles later. It owns the load report range
0x1200 to 0x1243 for the counter readout. ``BLACKOUT_DROP`` is an
event of the packer.

Frame sequencing
================

The time base owns the frame sequence.

* ``running`` is high from the first accepted strobe after ``ctrl_enable`` rises
  until the disable walk ends. ``current_frame`` is the latest accepted strobe's
  number.
* ``strobe_event`` pulses one cycle after each accepted ``frame_start`` while
  running, with ``strobe_kind`` (start, normal, resync), ``strobe_frame`` and
  ``strobe_deadline`` held until the next one. The ingest's port records
  shift on register copies of it (``ingest_strobe``, one per record), because
  their frames alone load 160 flops from the pulse.
* ``adv_hold`` and ``sts_hold`` are flop outputs, high from the cycle after an
  accepted ``frame_start``. The ingest ANDs them into TREADY with no register in
  between, so no beat is accepted in the cycle after the strobe.
* Before a build starts, the time base waits for ``ingest_drained`` (no advance
  report between the input and the store write) and ``store_ready`` (the
  predictor has finished its bank work for the latest strobe). Both are trusted
  only from the fourth cycle after a hold rises, so ``store_ready`` must fall by
  the second cycle after ``strobe_event`` and ``ingest_drained`` by the second
  cycle after a report's last beat is accepted. The time base then does the
  switch handshake and pulses ``build_start`` with ``build_frame``.
  ``build_frame`` holds until the next ``build_start``.
* The build request also waits until the emitter owes the ledger no list end
  or discard and the ledger has applied every event it has taken, so that
  the regrant of the build holds every byte that a discard, a list end or a
  repeat moved to the backlog before the request. Both signals are flops at
  their source, loaded from the next state of the registers they stand for,
  so each falls in the cycle after the event that clears it.

  .. list-table::
     :header-rows: 1

     * - signal
       - source
       - low while
     * - ``reports_idle``
       - ``dsc_emitter_reports``
       - a discard waits in a slot or on ``build_discard``, or a list end
         waits on ``list_done``
     * - ``ledger_settled``
       - ``dsc_ledger_queue``
       - the event queue holds an event or its head register is full

  A report leaves the emitter in the cycle in which the queue takes it, so
  one of the two is low in between. The head leaves the queue with its last
  step, which is also the cycle of its last byte move, and the accounts add
  that move two cycles later. The request leads ``build_start`` by at least
  two cycles and the regrant reads the backlog in the cycle after
  ``build_start``, so the move is in the regrant.

  The ledger takes the strobe, and the emitter raises the discards of the
  lists that the strobe passes, in the cycle of ``strobe_event``. A discard
  at a build's end is raised in the cycle of ``build_done``. No request can
  come in either cycle (the settle count and ``build_busy`` block it), and
  in the next one the flag is already low. ``dsc_moves_checker`` asserts
  this order at every request, and that each flag agrees with the registers
  it stands for.

  Record reports are left out, because they move no bytes, and so a list
  that the framer holds for a whole frame does not hold the next build. Its
  list end counts only if it comes before the request. A discarded build
  that the ledger keeps for the list chosen for the latest strobe moves at
  that list's end, which may come after the request.

  The wait is bounded because the status stream is held from the strobe, so
  outcomes leave the ledger's pipeline within 8 cycles of it, and no flush
  or regrant stalls a list step before the request. Each event then takes
  at most these cycles at the queue head:

  .. list-table::
     :header-rows: 1

     * - event
       - cycles
     * - record
       - 1, or ``OUTCOME_FRAMES + 7`` for the first of a list that gives up
         frames after the current one
     * - list end
       - 7
     * - discard
       - 4
     * - strobe
       - ``4 * CONTEXTS + OUTCOME_FRAMES + 5``

  At most 17 events wait in the queue and 5 in the emitter, among them one
  strobe, two list ends, two first records and four discards, which is 106
  cycles of work in the default build with the outcome drain. Records that
  come during the wait take the head at most every second cycle, so the
  wait ends within ``2 * 106 + 22`` = 234 cycles of the strobe or of the
  build end that raised the discard. The moves checker asserts 256 cycles
  (``MOVES_BOUND``) from the cycle in which nothing else holds the request.
  Because the wait runs from the strobe, the advance hold stays within
  ``HOLD_BOUND`` when it meets a commit access (64 cycles), a commit switch
  (``ALLOCS + 64``) and the handshake and exact time (about 100), which add
  up to 996 cycles in the default build. The longest wait seen in the
  top-level tests was 9 cycles.
* It then computes the exact time of the current frame with the active
  configuration, samples the TOD result, and lowers ``adv_hold``. ``sts_hold``
  falls after ``build_done``.
* ``build_busy`` is high from ``build_start`` to ``build_done``. The build's
  cycle count goes to ``build_cycles_last`` and ``build_cycles_max``.
* When ``ctrl_enable`` falls, after the build in progress, the time base pulses
  ``flush_request``, the predictor flushes every bank and carry, and answers
  with ``flush_done``. A build whose ``switch_request`` is up at the fall
  counts as in progress. It starts at its grant and ends as usual, with its
  cycle count, and ``flush_request`` waits for its ``build_done``. Its frame
  time is computed without the TOD step, as for a build still in its advance
  hold at the fall, because that hold is not released again before the walk.
* ``running`` and ``build_start`` leave the time base as vectors of copies
  (``keep``), all loaded in the same cycle from the same condition. Every unit
  sees the same cycle as with a single flop. The time base checker asserts
  that the copies agree, and the ledger's and packer's checkers assert it for
  the copies they take.

  .. list-table::
     :header-rows: 1

     * - signal
       - bits (default build)
       - consumers
     * - ``running``
       - 8
       - register unit, ingest, DBA, emitter, then the ledger's
         ``min(FH_ALLOCS, 4)`` copies
     * - ``build_start``
       - 23
       - predictor, DBA, emitter, then the ledger's ``CONTEXTS + 1`` copies
         and the packer's ``WAVELENGTHS + 9`` copies (``WAVELENGTHS + 6``
         when ``FH_ALLOCS`` is below 4)

* Inside the ledger, each ``running`` copy serves an equal share of the
  fronthaul accounts (eight entries in the default build, one each when
  ``FH_ALLOCS`` is below 4), and copy 0 also goes to the control.
  ``build_start`` copy 0 serves the build tracking, the regrant start and the
  list wait, and copy c + 1 the state and tables of build context c.
* Inside the packer, ``build_start`` copy 0 drives the build state, the
  blackout unit's own state and the pinned placement. Copies 1 to 4 clear the
  blackout tables of a quarter of the ONUs each, the next four clear the
  spill table of a quarter of the entries each (one copy when ``FH_ALLOCS``
  is below 4), and the last ``WAVELENGTHS`` copies clear the load sums of one
  wavelength each.
* The packer gives the statistics ``stats_build_done``, one copy of
  ``build_done`` per wavelength, and each copy loads that wavelength's load
  latches. Copy 0 also latches ``build_frame`` and starts the delay of
  ``load_unserved``.

Exact time conversion
=====================

The ingest presents an advance report on ``conv_in_valid`` with
``conv_in_arrival``, ``conv_in_onu`` and 32 bits of ``conv_in_meta`` that ride
along. The time base returns it on ``conv_out_valid`` a fixed number of cycles
later, in order, one per cycle, with ``conv_out_class`` (in window, late, out of
window), ``conv_out_frame`` (the target frame, n + 2 for a late report) and
``conv_out_word`` (0 for a late report; both carry no meaning for an
out-of-window report). The conversion uses the current frame,
its exact time and the active configuration of the cycle in which the report
entered. There is no backpressure.

Report store
============

The ingest writes each in-window or late report with a ``store_write_valid``
pulse carrying the target frame, fronthaul index, word, bytes, late mark and the
entry's generation. The predictor finds the bank whose frame tag equals
``store_write_frame``, drops the report with ``ADV_BANK_FULL`` if the bank holds
``REPORT_DEPTH`` reports, and otherwise stores it and pulses
``ledger_report_valid`` with its index and bytes. It accepts one write per
cycle.

At each ``strobe_event`` the predictor lowers ``store_ready``, tags the banks for
frames ``strobe_frame + 1`` to ``strobe_frame + L + 1``, flushes each bank whose
frame left that range with reports still in it (a ``ledger_flush_valid`` pulse
per report and ``FLUSHED_REPORTS``), and raises ``store_ready``.
A write that arrives after the rotation for a frame that left the window at
that strobe is counted (``ledger_report_valid``) and flushed at once
(``ledger_flush_valid``, ``FLUSHED_REPORTS``).

``status_valid`` and ``outcome_valid`` pulse in the cycle after the last beat is
accepted. Their fields are loaded at the end of every message, dropped ones
included, so they hold meaning only with the pulse. A message accepted in a strobe's own cycle therefore pulses with
``strobe_event`` and is applied before that strobe's timeout check. When both
streams end an idle message in one cycle, the second ``IDLE_DROP`` pulse follows
later, so the count stays exact. ``flush_request`` is given only while no build
is in progress.

The check and reduce stages of the advance path load in every cycle, and
their fields hold meaning only with the valid flag of their stage.

Port records
------------

``dsc_ingest_port``, inside the status path, keeps the frame and port of the
last ``OUTCOME_FRAMES + 1`` strobes as a shift register with the newest
first. Each ``strobe_event`` shifts in ``strobe_frame`` and ``active_port``,
and the valid bits clear while ``running`` is low and at reset. The header's
frame is compared with every record when beat 0 is accepted, and each later
strobe adds one compare of its own frame, so a match bit per record shifts
along with it. The last beat then only picks the newest valid match, compares
its port with ``PORT`` (beat 0 bit 48) and turns a well-formed message of the
other port into an ``STS_WRONG_PORT`` pulse instead of ``status_valid`` or
``outcome_valid``, with the latency that those have. A message whose last beat
comes with ``strobe_event`` is checked against that strobe too, and the oldest
record is then out of the window. One whose last beat comes in the
``frame_start`` cycle is checked without it. At the top level the holds keep
every last beat out of the ``strobe_event`` cycle.

Front-end latencies
===================

The fixed latencies of the front end are listed below. A count of n cycles
means that the output is high n cycles after the cycle of the event. L is
``LOOKAHEAD``.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - cycles
   * - last beat of an advance report accepted
     - ``conv_in_valid``
     - 4
   * - ``conv_in_valid``
     - ``conv_out_valid``
     - fixed per build, 30 in the default build
   * - ``conv_out_valid``, in window or late
     - ``store_write_valid``
     - 1
   * - ``store_write_valid``
     - ``ledger_report_valid`` or ``ADV_BANK_FULL``
     - 2
   * - ``strobe_event``, no bank to flush
     - ``store_ready``
     - L + 6
   * - ``switch_request``, nothing due
     - ``switch_grant``
     - 3
   * - ``cfg_epoch`` changed
     - slot-start table ready for the drain
     - 162 in the default build (one load cycle and log2(MAX_SPLITS) steps per entry)

A build under an unchanged configuration does not wait for the slot-start
table. Carry pulses from the splitter and the packer reach the carry
registers five cycles later, long before the next build takes them.

Build chain
===========

``build_start`` starts the predictor's drain of the bank of ``build_frame``.
The chain then streams:

#. predictor to splitter, ``slot``: for each enabled fronthaul entry in index
   order, its slots in order, with the slot's demand in bytes (slot 0 includes
   the carry and ``regrant_bytes`` of the entry), then the end beat;
#. splitter to packer, ``pin``: every slot as a pinned item in order of
   wavelength and start word, ties by index, with words, bytes, cap, ONU,
   profile and wavelength, then the end beat.
   The splitter pulses ``carry_*`` with the excess of each entry's last slot;
#. packer: pinned placement, then a ``dba_start`` pulse with the free words of
   each wavelength in ``dba_capacity``. The gaps lie inside one frame, so each
   capacity is below ``2**16`` and only its low bits are used; the DBA streams its list on ``be`` and ends it with the end
   beat; the packer fills, pulses ``placed_*`` once per list grant that
   placed at least one word and ``unplaced_*`` once per list grant with words
   left (both may come in one cycle), ``scheduled_*`` per placed pinned record with its bytes,
   and ``carry_*`` with each entry's nonzero spill;
#. packer to emitter: ``record_write_valid`` with a record (``FRAME`` is
   ``build_frame``) for each record of the list, grouped by wavelength in the
   frame's group order and in start-word order within a group, with
   ``record_write_pinned`` for pinned and quiet records; then ``build_done``.

The predictor reads ``regrant_bytes`` (one 32-bit field per fronthaul entry)
in its walk, which begins in the third cycle after ``build_start`` at the
earliest because the drain takes two cycles. The ledger writes the regrant,
and takes those bytes out of the backlog, at the edge that begins that cycle.
The predictor checker asserts that no walk read comes sooner. Carry pulses add
to a per-entry carry in the predictor that is read by the next build.

The carry registers take additions on two lanes, each through a merge, a read
and an add stage. A lane whose entry is still in the add stage of either lane
takes that lane's new sum in place of the value read. To keep this forward
select off the adder, each lane adds its bytes to both lanes' sums and to its
read value at once and picks one result after the adders. The merge stage
likewise adds the two lanes' bytes in every cycle and uses the slot compare
only to pick that sum.

Micro-TDM splitter
==================

The splitter takes one slot per cycle through a ten-stage pipeline that reads
the entry's configuration, forms the slot start and cap, carries the excess
from slot to slot and writes the item's words, bytes and cap into a payload
RAM indexed by entry and slot. The entry index is registered one-hot in the
first stage, so that the configuration tables and the leaves of the merge tree
are selected without a wide decode. Each entry has a leaf that generates its
slot starts from the configuration, and a tree of two-input merge nodes with
two-entry FIFOs orders the keys. A key holds the entry's wavelength above the
start word, so a node compares 18 bits, and the index breaks ties because the
left input of a node holds the lower indices. A leaf takes its wavelength from
``cfg_fh_wavelength`` while it is idle, with the bits above ``WAVELENGTHS - 1``
masked, so a one-wavelength build has constant key bits. The root reads an item's
payload only once its slot has been written, so the first item waits for the
slot of the earliest start. The payload RAM, the fetch at the root and the
output FIFO form the output stage (``dsc_splitter_output``).

.. list-table::
   :header-rows: 1

   * - path
     - cycles
   * - slot accepted to payload write
     - 10
   * - leaf to root (32 entries)
     - 5, one per merge node
   * - root fetch to ``m_pin_valid``
     - 3
   * - throughput, in and out
     - one slot or item per cycle

With 512 slots the unit testbench measures 512 cycles from the first item to
the end beat, and 1,018 cycles from the first slot to the end beat.

Timeline packer
===============

Pinned placement
----------------

Pinned items pass an input FIFO and three preparation stages, each one add
deep, which merge the quiet windows in by wavelength and start word. The
windows are in start order only within a wavelength, so the head keeps the
order of every pair of windows in flops, taken from the configuration a cycle
earlier, and offers the pending window that comes before all other pending
ones. The head item is then placed on a stack whose top four items are flops
and whose rest is the list RAM, refilled two reads ahead. In the cycle the head arrives, the engine
compares it with the top of the stack and either skips it, drops it, cuts the
top and pushes it, or pushes it. An item that covers the whole of a
lower-priority top pops it in the same cycle and enters the collision loop,
which pops one more item per cycle and ends with a push, a cut and push, or a
drop.

Every stack item carries its wavelength. The engine compares the head only
with a top of its own wavelength, so at the first item of a new wavelength the
top counts as absent, and the collision loop stops at an item of an earlier
wavelength as it would at an empty stack. Pops take only items of the head's
wavelength, so the items of one wavelength stay contiguous. A count per
wavelength follows the pushes and pops, and its running sum at the end of the
placement gives the base of each wavelength's section of the stack for the
fill. The occupancy sum is kept per wavelength in the same way, and
``dba_capacity`` holds ``FL`` less each one.

A head whose entry has a spill is split again in the cycle it is placed. The
re-split sums are taken every cycle both for the head and for the item behind
it, so they are ready when the item arrives. They are stale only when a spill
add to the same entry lands in between, and the head then waits one cycle.
A drop needs no re-split, because the spill ends with the same bytes either
way, and the skip of a zero-word item is known before the re-split.

The sums do not read the spill table through a select. The spill unit keeps a
copy of the head's entry and of the entry of the item behind it, and each copy
takes every write to its entry in the cycle the table does. When an item moves
up, its copy comes from the copy behind it, or from the table for the item
entering the last preparation stage. Each copy therefore equals its table entry
in every cycle, and the sums start from a flop. A quiet head keeps the copy of
the pinned item behind it, which no re-split reads. The packer checker asserts
both copies against the table.

The head register and the datapath around it stay in ``dsc_packer_pinned``,
and the parts around it are modules of their own:

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``dsc_packer_head``
     - input FIFO and the three preparation stages
   * - ``dsc_packer_engine``
     - placement state, the action for the head in each cycle, the section
       counts and the results
   * - ``dsc_packer_cache``
     - top-of-stack cache, refill reads and list RAM writes
   * - ``dsc_packer_terms``
     - collision terms of the head against the top two items, for the loop and
       for a cut
   * - ``dsc_packer_spill``
     - spill table, re-split sums and the carry walk
   * - ``dsc_packer_occupancy``
     - running sum of the words covered by spans, per wavelength
   * - ``dsc_packer_blackout``
     - blackout and busy-end tables, list choice, the blackout walk

The stack item layout is derived from the shared widths in one header, which
every packer module includes.

``placed`` is registered twice with a ``keep`` attribute. One copy starts the
fill and the other the build sequence and ``dba_capacity``, so neither drives
all the enables loaded at the fill start.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - pinned item accepted to the head register
     - 5
   * - skip, drop, push, or cut of the top and push
     - 1 per item
   * - item that pops k items
     - k + 1
   * - wait for a spill add in flight to the head's entry
     - 1
   * - stack complete in the list RAM to ``dba_start``
     - 2

The unit testbench measures the placement from the first pinned item to
``dba_start`` with 512 items. The same cases ran before the placement was
pipelined:

.. list-table::
   :header-rows: 1

   * - case
     - cycles
     - before
   * - no collision
     - 525
     - 525
   * - every item dropped on a grant of entry 0
     - 525
     - 2,416
   * - every item cuts the one before
     - 525
     - 2,416
   * - entry 0 pops 31 items at each of 16 slots
     - 1,016
     - 2,523
   * - every item pops the one before
     - 1,022
     - 2,912

An item costs one cycle, and one more for each item it pops. Every item is
popped at most once, so 512 items take at most about 1,030 cycles while the
refill keeps up with the pops. That is twice the architecture's budget of 530
cycles, which holds for frames without pops. With a two-item cache
(``CACHE_DEPTH`` = 2) the refill falls behind and the cascade of pops takes
1,496 cycles.

Blackout
--------

``dsc_packer_blackout`` keeps two flop tables of ``ONUS`` x 16 bits, the
blackout end B of each ONU in the latest build and its busy end, the end of
the last record written for it. Records of one ONU are on one wavelength and
in start order there, so the last record written ends last and no compare is
needed. A build with no moving ONU clears both tables in its start cycle and
costs no cycle.

The unit also keeps the frame and ``FL`` of the latest build and of the one
before it, and latches each list choice with its frame, its source, whether
the latest build started before it is of that frame, and ``FL(X)`` from the
build history (or ``cfg_frame_length`` when no build of X is known). The
choice is registered as it comes and compared in the next cycle, so a build
whose ``build_start`` is in the cycle of the choice counts as started before
it. The frame number X + 1 that a waiting build looks for is formed in the
same cycle.

When some ONU moves, ``pin_hold`` rises in the cycle after ``build_start`` and
keeps ``s_pin_ready`` low. The unit waits for a choice of frame
``build_frame - 1``, then walks the ONUs one per cycle through four stages,
one add each: the tables and configuration are read, END is selected by the
source, END plus ``cfg_onu_tune_need`` is formed, and ``FL(X)`` is subtracted
and clamped at 0 for the new B, which is written back in place. B is 0 for an
ONU that does not move. The busy ends are cleared as the walk ends and
``pin_hold`` falls, so a build with a move starts its placement ``ONUS + 7``
cycles after ``list_choice_valid`` at the earliest. The pinned items reach the
packer only after the predictor's drain, so the walk is mostly hidden.

The head reads B and the moving bit of the item's ONU in its first stage and
compares ``s - OH`` with B in its third. The engine drops a blacked-out item
right after the zero-word skip, before any compare with the top, and adds
its bytes to the spill.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - ``build_start`` to ``pin_hold`` high, when an ONU moves
     - 1
   * - ``list_choice_valid`` to ``pin_hold`` low, when the build waits
     - ``ONUS`` + 7
   * - blacked-out item
     - 1

Fill
----

The gap readout (``dsc_packer_readout``) streams each gap with the stack item
behind it into an eight-entry FIFO. It reads the sections of the stack in the
group order, from wavelength ``build_frame mod WAVELENGTHS`` on, and ends each
section with the gap up to the frame end. The fill finishes a group's last gap
when the list item waiting is of another wavelength or the end beat. An open
grant is then released with its words left unplaced, and any further items of
the group are returned one a cycle. The record cap is global, so after it the
later groups write their stack records only. In the list input (``dsc_packer_lookup``)
a best-effort list item reads its Alloc-ID's fragment number
in the cycle after it is accepted and waits in a five-entry FIFO with room
kept for every item in flight. The numbers are held in four banks of 128 x 7
by the top two bits of the index, each with its own 128 marks. The number
written back when a grant is released goes through a register into the RAM,
and each bank has its own copy of that register (``keep``), so no flop drives
the whole table. The marks of a bank are cleared by a registered copy of the
fill start, one cycle after it. This is safe because the first list item is
accepted a cycle after the start at the earliest and reads its mark a cycle
later, and no number is written in between. The packer checker asserts that
no mark is read in the start cycle or the clear cycle. A history of the last six writes plus the write register covers
every write that can land between an item's read and its use. The newest
matching write wins.

``dsc_packer_records`` forms the stack item and fragment records and the
grant reports (``scheduled_*``, ``placed_*``, ``unplaced_*``) from the fill's
registers. Each output leaves through one register.

Each cycle the fill places one fragment, or writes the stack item that ends a
gap, or abandons a gap. Both outcomes of the burst membership (joining the
item before or paying the overhead) are computed from registers, and the
membership only selects one, so a fragment needs one add.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - list item accepted to its first fragment record
     - 7
   * - fragment
     - 1
   * - stack item record, or an abandoned gap
     - 1

Each record's cost, its size plus the overhead of a ``FIRST`` record, is
taken in one stage and subtracted from its wavelength's idle sum in the next,
while the pinned and fill sums add the size. ``build_done`` waits for these
two stages, and the load outputs are copied from the sums in the cycle before
it and held until the next build ends.

The unit testbench fills 1,024 records in 1,036 cycles from ``dba_start`` to
``build_done`` with one wavelength, against 2,058 before. With four
wavelengths the three further group ends and the load stages bring it to
1,042 cycles.

Best-effort DBA
===============

The DBA is a set of walks over the best-effort entries at one entry per cycle.
The preparation walk (``dsc_dba_prep``) runs from ``build_start`` while the
splitter and the packer place the pinned items, and the list walks
(``dsc_dba_walk``) run from ``dba_start``. The walk pipeline keeps the deficit
share arithmetic of stages 2 to 6 in ``dsc_dba_share`` and the class weight
sums and words taken of stage 10 in ``dsc_dba_sums``. ``dsc_dba_control``
holds the build and list states, the class share divider and the pulses that
start each walk. The walks build the list in the list RAM of ``dsc_dba_list``,
which reads it out to the packer once the last walk has ended. The placement
results are counted in ``dsc_dba_placed`` and the load report is kept in
``dsc_dba_load``. ``dsc_dba`` wires these together and shares the state RAMs
among them.

Preparation walk
----------------

Besides the returns and the poll counts of the last build, the preparation
walk reads the Alloc-ID table beside the DBA state and looks up the entry's
ONU in ``cfg_onu_active``, ``cfg_onu_wavelength`` and ``cfg_onu_moving``.
Each lookup is a 256-way multiplexer (ONU values past ``ONUS`` read as
inactive), so it ends in a register. The walk writes the wavelength and the
moving bit into the entry's state word, and the list walks read them with the
rest of the state, two cycles after the issue. No list walk stage holds an
ONU lookup, and the walk pipeline keeps its nine stages.

The preparation walk also keeps two figures per wavelength for the list:

* the count of entries that take part in the walks (best-effort, ONU not
  moving), which sizes the list regions;
* the demand of every best-effort entry, moving ones included, which starts
  the load report.

The demand sum adds its low 16 bits in stage 4 and its high 16 bits with the
carry in stage 5, so the walk ends one cycle after the last entry's stage 4.

The returns of the last build are applied here, from the entry's unplaced
count ``U`` and the parts of its item in the state word. ``LISTED`` holds all
the item's words, ``TAKEN`` its words taken from demand, and ``SHARED`` and
``REST`` the parts of the first and the second class walk. The assured or
poll part is ``LISTED - SHARED - REST``. The class parts take every word
from demand, and only a poll part can take fewer, so:

* the second class walk's part gives back ``min(U, REST)``;
* the first class walk's part gives back ``min(max(U - REST, 0), SHARED)``
  to the demand and to the deficit;
* the assured or poll part gives back the rest, and to the demand at most
  ``TAKEN - SHARED - REST``.

The demand return of the three parts together is ``min(U, TAKEN)``, which
is what stage 2 computes. The checker works the parts out one by one and
asserts both returns against them. The deficit needs no saturation here.
Every grant leaves it at most the build's ``MAXIMUM``, and the first class
walk's part returns no more than that walk took from it.

Walks
-----

The walks keep one capacity per wavelength and the ONU of the last item
appended on it. The grant stage selects the entry's wavelength ahead of the
one 18-bit subtraction of its loop. A grant pays no overhead when its entry
has its item already (``LISTED`` is not 0) or when its ONU is that of the
last item. That ONU is the one of the entry one stage ahead when that entry
appended its item on the same wavelength, and otherwise the one held for the
entry's own wavelength. Stage 7 folds the listed bit into both ONU compares,
so the loop selects between two registers as before. Only an appending grant
moves the last ONU. An entry of a moving ONU is not eligible in any walk, so
it writes nothing back, adds nothing to the weight sums and lists nothing.

A walk other than the first class walk stops early once no wavelength that
has a walking entry has capacity left. Capacity offered on a wavelength with
no entry does not keep the walks running, so a frame with every ONU on one
wavelength takes as long as with one wavelength.

The assured walk sums the weights per class and wavelength (16 sums). At each
class the divider runs once for every wavelength whose sum and capacity are
not 0, lowest wavelength first, and ``r`` of the entry's wavelength enters the
deficit multipliers in stage 2. Each of the two multipliers takes one nibble
of ``WEIGHT`` (16 x 4 bits, three cycles), and stage 5 adds both parts, the
high one shifted by four bits, to the deficit. The class walks skip the entries of a
wavelength without ``r``. A class is skipped when no wavelength divides, and
the walks end when no used wavelength has capacity, as with one wavelength.

List storage
------------

Every item is held in the list RAM (``dsc_ram_1r1w``, one word per
best-effort entry, 480 x 52 in the default build), one region per
wavelength. Region w starts at the count of walking entries of the
wavelengths below w, and an entry appends at most one item per build, so no
region overflows, which the checker asserts. The bases are registered sums
of the counts and settle in the cycle after the preparation walk, before the
list starts.

* The walks keep the next free address of each region, loaded from the
  bases when the list starts. The first grant of an entry appends its item
  at that address and writes the address into the entry's state word
  (``ITEM``), with ``POLLED`` when a poll made the grant.
* A later grant of the entry finds the address in the state word it reads
  anyway, and writes the whole item again there with ``LISTED`` plus the
  grant as its words and the kept ``POLLED`` flag. The item's other fields
  come from the Alloc-ID table and the ONU, which do not change within a
  build. So the list RAM is only written during the walks, with no read,
  search or forwarding. The walk interlock already keeps an entry's state
  read behind its write.
* Item writes are registered once after stage 9 and reach the RAM one cycle
  later. The walks report empty only once the last of them has landed.
* After the walks the groups are read in the order of the frame, from
  wavelength ``build_frame mod WAVELENGTHS``, each from its base to the next
  free address the walks reached. A read goes out while the 16-entry FIFO has
  room for every read in flight, and the end beat follows the last group.
  Each group costs one cycle more to pass.

With ``WAVELENGTHS = 1`` the same path serves one region.

Load report
-----------

``load_unserved`` of a wavelength is one register, loaded with the demand of
the preparation walk when the assured walk begins. Every cycle it then adds
the words returned to demand by an unplaced result and subtracts the words a
grant took from demand, in one three-input sum, because both may come in one
cycle. The walks and the unplaced results deliver these words in one lane per
wavelength, zero in the other lanes, so the load report decodes no
wavelength. The low 16 bits of the sum carry 0, 1 or 2 into the high half,
which therefore only selects among itself less one, itself and itself plus
one.

An entry gets back ``min(U, T)`` of its demand, with ``U`` its unplaced words
and ``T`` its words taken from demand. A result of ``n`` words therefore adds
``min(U + n, T) - min(U, T)``, where ``U`` comes from the unplaced count with
its forwarding. ``T`` and the entry's wavelength come from a copy of ``TAKEN``
(a 1R1W RAM of ``ALLOCS`` x 18) that the walks write and each unplaced result
reads. The copy needs no forwarding, because results come only after the
list is read out, when the walks have ended.

The placed and unplaced counts forward the three writes still behind their
RAM read. The source of each read is decided one stage before the read data
arrives, from the index compares, and registered once per user (each history
slot, the unplaced count and the returned demand), so no compare sits in front
of the adds.

Build time
----------

The list costs the walks and then the readout, and the packer's fill runs
behind the readout. We count the longest list of the default build as:

* at most ten walks (assured, poll and two per class), each of
  ``ALLOCS - FH_ALLOCS`` entries plus about 16 cycles of start and drain,
  which is 4,960;
* one divider run of 19 cycles per class and dividing wavelength, 304 with
  four classes on four wavelengths;
* the readout, one cycle per item and at most 480 items, plus about
  ``WAVELENGTHS + 5``.

That is about 5,750 cycles from ``dba_start`` to the end beat (5,438
measured with every walk in full). The fill places one record per cycle, so
it ends about 1,050 cycles after the first item for 1,024 records, and it
no longer overlaps the walks. Before ``dba_start`` the build drains the bank
and places the pinned items. The longest builds measured at the top level
are 7,585 cycles with every ONU on one wavelength (``worst_case_build``) and
6,256 with the ONUs on four (``wavelength_build``), against the
specification's ``BUILD_BOUND`` of 16,384.

Latencies
---------

.. list-table::
   :header-rows: 1

   * - step
     - cycles
   * - ``build_start`` to the end of the preparation walk, with no wait
     - ``ALLOCS - FH_ALLOCS`` plus 8
   * - divider run, one class and wavelength
     - 18 from start to ``done``, plus 1 to the next run or walk
   * - grant in stage 9 to its item written in the list RAM
     - 1
   * - readout, read decision to FIFO
     - 3
   * - end of the walks to the end beat
     - one per item while the FIFO has room, plus about
       ``WAVELENGTHS + 5``
   * - unplaced result in cycle t to ``load_unserved``
     - final in t + 5

The unit testbench measures the list from ``dba_start`` to the end beat. The
readout of the items after the walks adds about one cycle per item to the
times of the streamed list that the walks gave before (4,950 and 1,489 with
one wavelength).

.. list-table::
   :header-rows: 1

   * - case
     - items
     - one wavelength
     - four wavelengths
   * - every walk in full over 480 entries
     - 480
     - 5,435
     - 5,438
   * - 480 backlogged entries on one wavelength, 38,000 words
     - 225
     - 1,719
     - 1,722

Emitter and ledger
==================

The emitter is split by job into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``dsc_emitter``
     - strobe arrival, ``init_done_emitter`` and the wiring of the others
   * - ``dsc_emitter_buffers``
     - state of the two build buffers and of the build being written, and
       whether a build is kept or discarded at its end
   * - ``dsc_emitter_list``
     - the waiting strobe with its deadline and port, the list decision, the
       list in progress with its read issue, and the count and ``EPOCH`` of
       the last pinned schedule
   * - ``dsc_emitter_records``
     - the two buffer RAMs and the copy RAM, the record at the RAM outputs and
       the two-stage read pipeline
   * - ``dsc_emitter_stream``
     - the prefetch queue, the two beats of each record and the sent-record
       report
   * - ``dsc_emitter_reports``
     - list ends and discards for the ledger, list choices for the packer and
       ``DEADLINE_MISS``

The list engine samples ``active_port`` with every accepted strobe into the
waiting strobe's register, beside its frame, and copies it into
``list_port_reg`` when that strobe's list begins. ``m_axis_rec_tdest`` is that
register. The first beat of a list leaves at least three cycles after the
list begins, and the next list begins only after the beat with TLAST has
moved, so TDEST holds one value from the first beat of a list to its last,
while ``active_port`` may change at any time. A strobe replaced before its
list begins takes its port with it, and a start, resync or missed-deadline
list carries the port of its own strobe like a built one.

The emitter raises ``sent_valid`` for each record sent, from the cycle after
its second beat moves, with its frame, tag, size and flags, and ``list_done``
with the ``sent_valid`` of the last record of each list, with its frame and
``list_source`` (0 build, 1 repeat, 2 empty record). It raises
``build_discard`` when a build is discarded, only after that build has ended,
with the discarded frame on ``list_frame``. ``build_frame`` may already belong
to a newer build then, so the ledger takes the frame from ``list_frame``. The
ledger turns these into exposure, backlog and flushes as the specification
says.

The three reports form one stream toward the ledger. Each is held until a
cycle with ``sent_ready`` high, and the statistics count a record in that
cycle. The emitter keeps a record's report and a discard in registers of
their own:

* A record's second beat is loaded onto the output only when its report
  register is empty or is being taken, so the report of a record never meets
  the report of the one before. While the ledger keeps ``sent_ready`` low the
  stream stops before a second beat, and the list's time grows by the wait.
* A discard is shown ahead of a list end that waits with it, because both use
  ``list_frame``, and it is not granted while a list end is shown and not
  taken. ``list_done`` and ``build_discard`` are therefore never high in one
  cycle, while a discard may go with the report of a record that does not end
  its list.
* The ledger queues ``strobe_event`` at once, so a strobe that comes while a
  discard waits in a slot or on ``build_discard`` reaches the ledger first.
  Each slot and the output register keep a mark that such a strobe sets, and
  ``discard_passed`` carries it with ``build_discard``. A strobe in the cycle
  in which the ledger takes the discard shares its queue entry and comes
  after it, so it sets no mark, and neither does a strobe in the cycle in
  which the discard is raised.
* At full speed the report is taken in the cycle after the beat moves, which
  is the cycle in which the next second beat loads, so the stream keeps one
  beat per cycle.

The emitter pulses ``list_choice_valid`` once for each accepted strobe when
it begins that strobe's list, when a later strobe passes it, or when
``running`` falls before its list begins. ``list_choice_source`` gives the
list begun with the codes of ``list_source`` (0 build, 1 repeat, 2 empty
record), or 3 when the strobe gets no list. ``list_choice_frame`` and
``list_choice_source`` are valid only with that pulse, since they load in
every cycle to keep the list decision off their enables.

The statistics readout borrows an update slot when it must: each counter RAM
sees at most one update every two cycles from the two-beat streams, so an APB
read finds a free cycle well within the 64-cycle bound.

A counter bank updates a 48-bit counter by read, add and write in four cycles
from its slot, adding the low 32 bits in one cycle and the high 16 bits in the
next. The RAM read misses the three writes ahead of it, so the newest of those
on the same index replaces the RAM word. The bank adds the addend to the low
half of all four candidates at once (the entry directly ahead, the last write,
the write before it and the RAM word) and picks one sum after the adders. The
selects are registered one cycle early and copied per lane, and no select
lies in front of an adder.

``status_valid`` comes only while the DBA is idle, between the last placement
result of one build and the next ``build_start``. The placed and unplaced pulses
of a build end before ``build_done``, come per list item in list order, and may
share a cycle.

The ledger needs ``outcome_valid`` at least 5 cycles before any
``cfg_fh_flush`` and 6 cycles before ``build_start``; the time base's hold gives
this. The ledger flushes an entry's backlog on ``cfg_fh_flush`` alone, since a
commit while stopped flushes with no ``switch_grant``. ``cfg_fh_regrant_bound``
must not change in the cycle after ``build_start``, because the ledger reads
it through a copy one cycle late in the two cycles after ``build_start``. The
buses change only with ``switch_grant``, a cycle ahead of ``build_start``, and
the bound checker asserts it. ``scheduled_bytes`` and an
entry's total scheduled bytes per frame stay below ``2**18``, because a slot
never carries more than four bytes per word of its cap.

Ledger modules
--------------

``dsc_ledger`` wires the ledger's parts and holds the input registers of the
byte pulses and the event bits. The parts are modules of their own:

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``dsc_ledger_intake``
     - the event queue (``dsc_ledger_queue``) in arrival order, the room
       kept for events that cannot wait, the build of each list choice, the
       late build starts, and the fields of the head event
   * - ``dsc_ledger_control``
     - the phases of the head event, the list state, the chosen lists and
       bindings, the owners of deferred builds, the context lookups
       (``dsc_ledger_lookup``), the stop walk and the commands to the build
       contexts and the exposure
   * - ``dsc_ledger_copy``
     - the two-cycle copy of a sent record's bytes into its exposure slot
   * - ``dsc_ledger_builds``
     - the build contexts and the store of the last list's tag bytes
   * - ``dsc_ledger_exposure``
     - the exposure slots and the outcome pipeline
   * - ``dsc_ledger_accounts``
     - the counts and the backlog of every entry, and the regrant
   * - ``dsc_ledger_timeouts``
     - the ``OUT_TIMEOUT`` pulses, one per entry closed with tags outstanding
   * - ``dsc_ledger_readout``
     - the counter readout of the ledger range

Ledger timing
-------------

The ledger registers each byte pulse as it arrives, with its entry index
decoded to a one-hot select ahead of that register. Each build context has one
adder, which reads the selected entry's total through an AND-OR tree and
writes the sum back in the same cycle, so pulses of one entry can come back to
back. ``REPORTED``, ``DELIVERED`` and the bank part of ``FLUSHED`` have one
adder each in the same way. List events wait in a queue of 16 events behind
a head register, one entry for all events of a cycle. The queue storage has a
spare row, and every push writes the row after the newest entry, so its row
write enables do not depend on the head's pop. A queued record carries
its fronthaul index also as a one-hot select, so no decoder follows the head,
and the outcome pipeline selects its exposure row by a one-hot of slot and
entry as well. A build context is released from copies of its totals and
marks registered a cycle ahead. The context to release is first registered
as a one-hot select with a copy per entry, and the copies are taken through
it in the next cycle, together with the exposure slot as a select per slot
and entry. A release therefore waits a cycle after the picked context moves,
and a cycle after the context changes. The liveness of a repeated exposure
(``live_reg``) is registered in every cycle from the target context, because
a release never acts in the cycle of its lookup.

A regrant takes two cycles after ``build_start``. The first registers the
backlog less the bound, in halves, and the second writes the backlog and
``regrant_bytes``. List steps wait in the ``build_start`` cycle and the next,
so the backlog does not move in between, and a flush that acts in either
cycle leaves nothing to regrant. A generation flush is registered before the
list steps wait for it and acts on the backlog two cycles after its pulse.

The emitter's reports wait for ``sent_ready``, which is high while at least
six entries are free. Strobes, list choices, late build starts and stops
cannot wait, and the last five entries are kept for them. Strobes are at
least ``MIN_STROBE_SPACING`` cycles apart and a stop comes once per run.
Around one strobe come at most the choice of the strobe it passes, one late
build start, and the choice of one list begun, because while ``sent_ready``
is low the emitter begins at most one list (the list after it needs the
reports of the one before). The head spends a few cycles on most events, and
a strobe's closures wait only for outcomes already in the pipeline, because
the status stream is held from the strobe. So the queue drains long before a
sixth event that cannot wait arrives. A full queue still takes an event in a
cycle where its oldest entry moves to the head, and the bound checker asserts
that no event is lost. With every slot of the default build granted and the
framer always ready, the queue holds at most one event
(``make test-ledger_queue_peak``), because a record takes the head one cycle
and records come at most every second cycle.

.. list-table::
   :header-rows: 1

   * - input in cycle t
     - effect
   * - ``ledger_report_valid``, ``ledger_flush_valid``, ``scheduled_valid``
     - in the counts and build totals from cycle t + 2
   * - ``outcome_valid``
     - credit in ``DELIVERED`` from t + 5, closure in the backlog from t + 6
   * - ``cfg_fh_flush``
     - backlog flushed from t + 3
   * - ``build_start``
     - ``regrant_bytes`` from t + 3
   * - ``readout_request``
     - ``readout_ack`` in t + 5
   * - ``sent_valid``, ``list_done`` or ``build_discard`` with ``sent_ready``,
       ``strobe_event``
     - at the queue head from t + 1 when the queue is empty
   * - ``list_choice_valid``
     - at the queue head from t + 2 when the queue is empty
   * - ``build_start`` with ``build_frame`` of the latest strobe
     - late build start at the queue head from t + 3 when the queue is empty

A build context holds the build in progress, an ended build until its list
or discard, or a discarded build that waits for its frame's list. There are
six, and a build that finds none free keeps none of its bytes, which the bound
checker reports. At the top level we need at most four:

* The emitter has two record buffers. A build that starts while both are
  taken is discarded as soon as it ends, so apart from the build in progress
  at most two builds wait for a list, one streaming and one ready.
* A discarded build is held only until the end of the list that owns it,
  and one list owns at most one. Such a list is a repeat or the empty
  record, which holds no buffer, so each held discarded build takes the
  place of a build that such a list would have streamed from. An owner can
  be a repeat of an older strobe that the framer still holds, so a held
  discarded build can outlive later strobes, but it still stands for a list
  that holds no buffer.
* The ledger frees a context when its queue reaches the list end or discard,
  which can lag the emitter. Outcomes never come during a build, so the queue
  of 16 events, a few cycles each, drains long before the build ends, because
  every build takes at least the DBA's assured walk of 480 Alloc-IDs. At a
  build start, only builds still unresolved when the previous build started
  can be held.

So a build start finds at most three earlier builds in the ledger, and six
contexts leave two spare.

A list takes the build it was chosen from, however long the framer holds
it. The emitter reports its choice for every strobe ahead of the list's
first record, and the ledger queues every choice in the cycle after the
report, the choice of a strobe that gets no list included. In that cycle the
intake looks up the newest ended build of the choice's frame. This is the
build that a list from a build was chosen from, because another build of
that frame can only start after a resync that follows the choice. A
repeated list takes the build that the strobe phase bound to its strobe, the
newest build of the strobe's frame in progress or ended (a deferred build
was discarded before the strobe). A choice belongs to the latest strobe at
least two cycles before its report, so a choice queued within two cycles
after a strobe is late and takes the binding of the strobe before, which
the control keeps as its second. The moves checker asserts this
classification for every choice.

The control keeps every chosen list whose end it has not reached, oldest
first, each marked while it answers the latest strobe. There are at most
two, the list being sent and the one chosen when it ended, because the
emitter begins a third list only after the end of the first is queued. A
list opens with the build of the oldest choice, and its end releases that
build and lets the choice go. A discard takes the oldest ended build of its
frame that no chosen list from a build holds. A release takes its build
from every choice, binding and open list that holds it, so a held context
always holds the build it was taken for, and no frame compare guards it. A
stop lets every choice go, and a choice queued behind the stop belongs to
the stopped run and is left out.

A discard of a build of the current frame is deferred while the list chosen
for the latest strobe has not ended (``pending_reg``), which only the end of
the chosen list marked as answering the latest strobe clears. Each deferred
build has an owner, the list whose end releases it:

* the chosen repeated list that takes it;
* otherwise the list chosen for the latest strobe, or that strobe itself
  while its choice is not queued yet. A strobe passes such builds to the
  strobe before it, and a choice hands the builds of its own strobe to its
  list.

A list end releases the deferred build that its list owns, and a repeated
list the deferred build of its choice. The choice of a strobe that gets no
list releases the builds of its strobe. Only one build can be deferred for
one list, and the bound checker asserts that a list end leaves none behind.

A discard with ``discard_passed`` was decided before the latest strobe, and
a list end in the strobe's cycle or a low ``sent_ready`` held it in the
emitter until after the strobe. The control judges it as it would have
before that strobe. It is deferred only if its frame is that of the strobe
before and the list chosen for that strobe has not ended
(``pending_previous_reg``), and its owner is then that list, or the strobe
before while its choice is not queued. Otherwise it is released at once.
Either way the latest strobe's binding, a repeated list chosen for that
strobe and its open list let the build go, as a release does. The frame
compare is registered at the lookup, as for other discards.

At most one strobe can pass a waiting discard. A discard waits only behind
a list end, two other discards and a low ``sent_ready``, which needs at
least 11 events in the queue. The emitter adds no report while
``sent_ready`` is low, so the queue drains at the head times of the table
above, within a few hundred cycles, and strobes are at least
``MIN_STROBE_SPACING`` (2,048) cycles apart. This is argued, not proved. The
moves checker asserts that no strobe comes while a waiting discard already
carries the mark.

A build whose ``build_start`` comes after the strobe of its own frame was
requested before that strobe, which arrived during its commit switch, so the
build belongs to that strobe. The intake compares its frame with that of the
latest strobe in the cycle after ``build_start`` and queues a late build
start behind the strobe.
The control makes it the strobe's binding, gives it to a repeated list
chosen for the strobe, and links to it the entries that this list has
tagged already, so that its bytes join their exposure when it is released.

Each chosen list also keeps its frame, which every strobe compares with its
own as it does the slot frames, and a strobe that closes the frame marks the
list. A strobe between a choice's own strobe and its queueing marks it
through the comparison it made with the strobe before. A list that opens
with the mark gets its slot marked closing, so its frame closes at the
list's end, as a frame does that a strobe closes while its list is open.

An entry of the slot whose list is being sent stays open after its last
outcome, because a later record of the list can add a tag. When a timeout
closes the slot at the list's end, an entry with every sent tag received
closes as the end-of-list check closes it, to the backlog (or flushed if its
generation changed) and with no ``OUT_TIMEOUT``. Only entries with tags
outstanding are flushed and counted. An eviction or a stop flushes every open
entry and counts nothing.

The ledger needs a list's first record and its end at least two cycles
after the report of its choice, so that the choice is queued first. The
emitter's first record comes four cycles after it at the earliest, and the
bound checker asserts a choice of the same kind and frame ahead of every
list end.

A repeated tag is capped by a store of its own, with one 18-bit word per
fronthaul entry and slot tag (a 1R1W RAM of 512 words in the default build).
Every pinned record of a list from a build reads its tag bytes from the
build's context, also when no exposure slot takes them, and the word read (or
0 without a context) is written to the store three cycles after the record.
A repeated list reads its caps from this store, so they do not depend on a
context that later builds may reuse. The list end lies between the last copy
and the first record of a repeated list, which the bound checker asserts.
A stop clears the store's valid flag, so a repeat after a restart caps at 0.

Every stage holds at most one addition of 32 bits or less. The flushed count
adds a backlog flush or a list move and an outcome closure in one stage, as
one carry-save level ahead of the adder.

Best-effort grants carry ``be_alloc_id``, ``be_onu`` and ``be_profile``, so the
packer never reads the Alloc-ID table.

Back-end latencies
==================

The latencies of the back-end units and the shared pieces are counted in
clock cycles from the input event.

.. list-table::
   :header-rows: 1

   * - unit or piece
     - event
     - latency
   * - DBA walk
     - read of an Alloc-ID entry to its demand, state and item writes
     - 9 cycles, one entry per cycle
   * - DBA list
     - readout decision to the beat on ``m_be_*``
     - 4 cycles, one item per cycle
   * - emitter
     - second beat of a record moves to ``sent_valid``
     - 1 cycle, then held until ``sent_ready``
   * - emitter
     - list begun, or strobe passed, to ``list_choice_valid``
     - 1 cycle
   * - statistics
     - ``event_pulse`` or ``ctrl_clear_counters`` to the counter
     - 2 cycles
   * - statistics
     - ``wait_valid`` to the histogram bin
     - 2 cycles
   * - ``dsc_ram_1p``, ``dsc_ram_1r1w``
     - read enable to ``read_data``
     - 2 cycles
   * - ``dsc_fifo``
     - push to ``m_valid`` (first word falls through)
     - 1 cycle, one word per cycle from two entries up, one word every second
       cycle with a single entry
   * - ``dsc_reg_slice``
     - accept to ``m_valid``
     - 1 cycle, one word per cycle
   * - ``dsc_mult``
     - operands to product, one product per cycle
     - 2 + compressor levels + one cycle per 32 product bits (3 for 16 x 8,
       6 for 32 x 24)
   * - ``dsc_divider``
     - ``start`` to ``done``, one division at a time
     - numerator width + 1 cycles

The RAM wrappers copy their read flag and row select for every 32 output bits,
the FIFO keeps its write select one-hot with a copy for every 32 data bits, and
the statistics unit has one clear flop per error counter and one adder per
histogram bin. ``dsc_mult`` registers both operand digits once for each 16 x
16 partial product, and the time base keeps one flop of ``running`` and
``build_start`` per consuming unit. These copies are equal by design and carry
a keep attribute, so that synthesis does not join them again.
