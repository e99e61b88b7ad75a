==========================
Discus-DBA interface
==========================

Discus-DBA builds the upstream schedule of one 10-gigabit-class PON with up to
four upstream wavelengths, one frame at a time, for whichever of its two
protected OLT ports is active. Fronthaul Alloc-IDs are
granted from the distributed unit's advance reports before their data exists,
in pinned sub-frame grants. Every other Alloc-ID shares the rest of the frame by
status reports. The output is a list of allocation records per frame, grouped
by wavelength and in start-word order within each wavelength, which the active port's framer
turns into one bandwidth map per wavelength.

The block runs on one clock with one synchronous reset. Software sets it up
over APB, the distributed unit and the burst receiver feed it two AXI4-Stream
inputs, and the framer's strobe paces it one frame at a time. Records depend
only on the order of the inputs and the strobes, never on cycle timing, except
at a deadline miss.

Conventions
===========

* All numbers are unsigned unless called signed.
* ``ceil(a / b)`` and ``floor(a / b)`` are exact over the integers, also for a
  negative ``a``.
* Frame numbers are 32 bits and wrap. ``a >= b`` on frame numbers means
  ``(a - b) mod 2**32 < 2**31``, and ``a - b`` means the signed 32-bit
  difference.
* A word is the upstream word of the frame (4 bytes). Word positions inside a
  frame run from 0 to ``FL - 1``.
* ``OH(p)`` is the burst overhead of burst profile ``p``: guard plus preamble
  plus delimiter words.
* Counts of bytes and words held per Alloc-ID are 32 bits. The behaviour with
  more than ``2**32 - 1`` outstanding bytes on one Alloc-ID is outside the
  specification.

Parameters
==========

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``ONUS``
     - 128
     - ONUs served (8 in the small test build)
   * - ``ALLOCS``
     - 512
     - Alloc-ID table entries
   * - ``FH_ALLOCS``
     - 32
     - fronthaul entries; Alloc-ID table entries 0 to ``FH_ALLOCS - 1`` (1 in the small build)
   * - ``MAX_SPLITS``
     - 16
     - most micro-TDM slots per fronthaul entry and frame (1 in the small build)
   * - ``LOOKAHEAD`` (L)
     - 8
     - frames open for advance reports (2 in the small build)
   * - ``MAX_RECORDS``
     - 1,024
     - most records per frame
   * - ``REPORT_DEPTH``
     - 1,024
     - most advance reports stored per frame
   * - ``OUTCOME_FRAMES``
     - 4
     - frames a fronthaul grant waits for its outcome
   * - ``QUIET_WINDOWS``
     - 4
     - quiet window table entries
   * - ``PROFILES``
     - 4
     - burst profiles
   * - ``WAVELENGTHS``
     - 4
     - upstream wavelengths, 1, 2 or 4

Three builds are tested: the default build; the small build with
``ONUS = 8``, ``FH_ALLOCS = 1``, ``MAX_SPLITS = 1``, ``LOOKAHEAD = 2`` and
``WAVELENGTHS = 1``; and the small four-wavelength build, which is the small
build with ``WAVELENGTHS = 4``.

Ports
=====

There is one clock and one synchronous, active-low reset. APB runs on the same
clock.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - scheduler clock, 533 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - byte strobes, honoured on every writable field
   * - ``s_apb_pprot``
     - in
     - 3
     - accepted and ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - access complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - access refused
   * - ``s_axis_adv_tvalid``, ``s_axis_adv_tready``, ``s_axis_adv_tlast``
     - in, out, in
     - 1
     - advance report stream
   * - ``s_axis_adv_tdata``
     - in
     - 64
     - advance report beats
   * - ``s_axis_sts_tvalid``, ``s_axis_sts_tready``, ``s_axis_sts_tlast``
     - in, out, in
     - 1
     - status report and outcome stream
   * - ``s_axis_sts_tdata``
     - in
     - 64
     - status and outcome beats
   * - ``m_axis_rec_tvalid``, ``m_axis_rec_tready``, ``m_axis_rec_tlast``
     - out, in, out
     - 1
     - record stream; TLAST on the last beat of a frame's list
   * - ``m_axis_rec_tdata``
     - out
     - 64
     - record beats
   * - ``m_axis_rec_tdest``
     - out
     - 1
     - port of the list, the same on every beat of a list (see `Protection switching`_)
   * - ``frame_start``
     - in
     - 1
     - one-cycle strobe from the framer
   * - ``frame_number``
     - in
     - 32
     - number of the frame whose records are wanted now, valid with ``frame_start``
   * - ``record_deadline``
     - in
     - 16
     - deadline in cycles after the strobe, valid with ``frame_start``
   * - ``tod``
     - in
     - 64
     - time of day in radio ticks, sampled in the strobe cycle
   * - ``port_fault``
     - in
     - 2
     - asynchronous fault level of each port, bit p for port p
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

The streams follow AXI4-Stream: a beat moves in a cycle with TVALID and TREADY
both high, and a source holds TVALID and TDATA until the beat moves. Every
message on every stream has exactly two beats, with TLAST on the second.

Message formats
===============

Advance report
--------------

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 63:0
     - ``ARRIVAL``: radio time of the burst's arrival, ticks
   * - 1
     - 63:60
     - ``TYPE``, 1
   * - 1
     - 59:56, 47:46, 31:16
     - reserved, 0
   * - 1
     - 55:48
     - ``ONU``
   * - 1
     - 45:32
     - ``ALLOC_ID``
   * - 1
     - 15:0
     - ``BYTES``, not 0

Status report and outcome
-------------------------

Beat 0 is common.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 63:60
     - ``TYPE``: 2 status report, 3 outcome
   * - 0
     - 59:49
     - reserved, 0
   * - 0
     - 48
     - ``PORT``, the port whose burst receiver sent the message
   * - 0
     - 47:32
     - ``TAG``, echoed from the grant's record
   * - 0
     - 31:0
     - ``FRAME``, echoed target frame of the grant's record
   * - 1 (status)
     - 63:24
     - reserved, 0
   * - 1 (status)
     - 23:0
     - ``OCCUPANCY``, queued words of the Alloc-ID
   * - 1 (outcome)
     - 63:33
     - reserved, 0
   * - 1 (outcome)
     - 32
     - ``RECEIVED``: 1 burst received, 0 missing
   * - 1 (outcome)
     - 31:16
     - ``GRANTED``, the record's size in words
   * - 1 (outcome)
     - 15:0
     - ``USED``, words of data received in the grant

The burst receiver sends one outcome for every record with a nonzero size that
carries neither the quiet nor the empty flag. A status report is sent by the
burst receiver for every status report that arrived inside a grant, with that
grant's tag and frame.

Record
------

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 63:32
     - ``FRAME``, target frame number
   * - 0
     - 31:16
     - ``START``, first word of the grant
   * - 0
     - 15:0
     - ``SIZE``, grant size in words
   * - 1
     - 63:56
     - ``FLAGS``
   * - 1
     - 55:48
     - ``ONU``
   * - 1
     - 47:46
     - ``PROFILE``, burst profile index
   * - 1
     - 45:32
     - ``ALLOC_ID``
   * - 1
     - 31:18
     - reserved, 0
   * - 1
     - 17:16
     - ``WAVELENGTH``
   * - 1
     - 15:0
     - ``TAG``

The grant tag holds the Alloc-ID table index in bits 15:7 and the slot number
(fronthaul) or fragment number (best effort) in bits 6:0. A quiet window record
has tag 0, ``ONU`` 255, ``PROFILE`` 0 and the window's ``WAVELENGTH``. Every
other record carries the wavelength of its ONU. The empty record has every
field 0 except ``FRAME`` and ``FLAGS``.

.. list-table::
   :header-rows: 1

   * - flag bit
     - name
     - set on
   * - 0
     - ``PINNED``
     - a fronthaul grant
   * - 1
     - ``FIRST``
     - the first grant of a burst; the burst's overhead occupies the ``OH`` words before ``START``
   * - 2
     - ``STATUS_REQUEST``
     - a poll grant; the ONU sends a status report in it
   * - 3
     - ``QUIET``
     - a quiet window
   * - 4
     - ``REPEAT``
     - a record repeated from the last pinned schedule
   * - 5
     - ``COLLISION``
     - a grant or quiet window involved in a pinned collision
   * - 6
     - ``EMPTY``
     - the empty record
   * - 7
     - ``MISS``
     - every record of a list sent because the deadline passed

Malformed messages
------------------

A message is the run of beats up to and including the next beat with TLAST. It
is malformed, dropped and counted if it has other than two beats, its ``TYPE``
is not the stream's, a reserved bit is set, or a field is out of range: an
advance report with ``BYTES`` 0 or ``ONU`` at least ``ONUS``; an outcome with
``USED`` above ``GRANTED`` or a missing outcome with ``USED`` not 0.

Frame timeline
==============

States
------

After reset the block runs its initialization walk and then is idle. Software
writes the configuration, commits it and sets ``CTRL.ENABLE``. The block is
running from the first strobe after ``ENABLE`` is set. While it is not running,
strobes are ignored, no list is begun, and every message that arrives is
accepted and dropped with the ``IDLE_DROP`` counter.

Clearing ``ENABLE`` stops strobe acceptance at once. A list already begun is
finished, and a build in progress runs to its end and is discarded. The block
then moves every fronthaul byte held in
banks, carries, scheduled, exposed and backlog accounts to the flushed counts,
and clears the best-effort demand, deficits and granted history.
``STATUS.RUNNING`` reads 1 until the banks and carries are flushed, within
``4 * FH_ALLOCS + 48`` cycles (176 in the default build), plus one per stored
report, after the later of the write that clears ``ENABLE`` and the end of the
build in progress. It can fall while a list is still being sent. The ledger
accounts are flushed within 256 cycles and the best-effort state within
``ALLOCS + 4`` cycles (516) after ``RUNNING`` falls. The inputs are held until
``RUNNING`` falls, and a message that arrives after that is accepted and
dropped with ``IDLE_DROP``.

Strobes
-------

Frame n starts at the strobe carrying ``frame_number`` n. Let p be the number of
the previous strobe while running. The strobe is:

* the start strobe, if it is the first since ``ENABLE`` was set;
* a normal strobe, if n = p + 1;
* a resync, otherwise (a skipped, repeated or earlier number).

While running, a strobe that comes fewer than ``MIN_STROBE_SPACING`` (2,048)
cycles after the previous accepted strobe is ignored and counted in
``STROBE_EARLY``. The start strobe is never early. Strobes while not running,
or after ``ENABLE`` is cleared, are ignored and not counted.

The current frame is the number of the latest accepted strobe. A message belongs
to the strobe interval in which its last beat is accepted; a beat accepted in
the strobe's own cycle belongs before that strobe.

Builds
------

A build computes the list of records of one frame. Builds run one at a time.
After each accepted strobe with current frame n, the build of frame n + 1 is
requested as soon as the builder is idle, the advance hold below has done its
switch work, and every discard and list end that came before has moved its
bytes to the backlog, so that its regrant holds them. A list still being sent
and APB traffic do not delay the request.

The build starts in the first cycle after its request that is none of these:

* a cycle of a ``COMMIT`` write, from its setup phase to the cycle in which it
  completes;
* a cycle of a ``FORCE`` write, from its setup phase to two cycles after it
  completes;
* the cycle after an accepted strobe;
* a cycle of the switch of a commit accepted while the block was not running.

Of a write that gets PSLVERR only the setup phase counts. Every rule
of this specification that speaks of a build start or of the latest started
build means this cycle. A strobe that comes between the request and the start
does not cancel the build. If another strobe comes before the build of n + 1
has been requested, that build is never started and the next build is for the
newer number plus one. At every accepted strobe n, each bank whose
frame is not in n + 1 to n + L + 1 is flushed, so the reports of a frame whose
build never started are flushed at the next strobe. A build ends within
``BUILD_BOUND`` (16,384) cycles of its start, not counting a wait for a list
choice (see `End distance`_). The bank is drained at one report per cycle and
the slots are walked at one per cycle, so a build whose bank holds R reports,
with S slots of enabled entries, takes at least R + S cycles.

At the start of a build the pending commit, if due, is switched in (see
`Configuration and commit`_), so the whole build and every conversion after the
hold use one configuration.

Holds
-----

From the cycle after an accepted strobe, both input streams are held (TREADY
low). The advance stream is released when the ingest pipeline has drained, the
next build has started (with its commit switch and the Alloc-ID table copy
done), and the exact time of the new current frame has been computed. The
status stream is released when, in addition, the next build has ended, so it
stays held through that build's wait for a list choice. With no overrunning
build, no stored report flushed at the strobe and no ``COMMIT`` or ``FORCE``
write holding the build start (see `Builds`_), the advance hold ends within
``HOLD_BOUND`` (1,024) cycles of the strobe. Each stored report flushed at the
strobe adds one cycle. Each write that holds the start of a requested build
adds at most the cycles for which it holds it, which are up to 66 for a
``COMMIT`` write and 4 for a ``FORCE`` write.

So every message accepted before strobe n is applied before the build of frame
n + 1 reads any state, and every message accepted after strobe n is applied
after that build. A message already in an ingest pipeline at the strobe is
converted and stored with the frame and configuration of its acceptance.

Emission
--------

At strobe n the emitter sends the list of frame n:

* a start strobe or a resync sends the empty record for frame n;
* otherwise, if the build of frame n has ended, its list is sent;
* otherwise the emitter waits. If that build ends within ``record_deadline``
  cycles of the strobe, its list is sent when it ends. If not, the deadline is
  missed: ``DEADLINE_MISS`` is counted and the last pinned schedule is sent
  instead (see `Deadline and repeat`_). A ``record_deadline`` of 0 decides at
  the strobe.

Every list's first beat is valid within 16 cycles of its choice: the strobe,
the end of the list it waited for, the end of its build, or the deadline.

A build is in time if it ends no more than ``record_deadline`` cycles after the
cycle of ``frame_start``; a build ending in that cycle counts as 0 cycles. The
emitter keeps one strobe waiting: if a strobe comes while an earlier one has not
begun its list, the earlier one gets no list, ``DEADLINE_MISS`` is counted for
it and its build is discarded. A build takes a free buffer when its switch
ends, as ``BUILD_BUSY`` is set. If a list from a build is being sent then
(from its choice to its last beat) and another ended build waits for its list,
the build has no buffer and is discarded when it ends. A repeated list and the empty record of a start strobe,
a resync or a missed deadline hold no buffer.

A list once begun is finished under any backpressure. A build that ends after
its frame's deadline has passed, or whose frame was passed by a resync, is
discarded (see `Ledger`_ for its bytes). A new strobe while a list is still
streaming is handled when the list ends, and its deadline counts from the
strobe.

Resync
------

At a resync to frame n:

* the empty record is sent for frame n and ``RESYNC`` is counted;
* a build in progress is discarded when it ends, and an ended build not yet
  sent is discarded at the resync;
* every bank whose frame is not in n + 1 to n + L + 1 is flushed (its reports
  count as flushed bytes and in ``FLUSHED_REPORTS``), and the others are kept;
* the exact time of frame n is computed before the advance stream is released,
  and the next build is for n + 1.

A repeated number sends one more empty record and creates no exposure.

Exact time
==========

Radio time is a 64-bit tick count and PON time is in words. The registers hold
the frame length ``FL`` (words), the ratio ``NUM / DEN`` (PON words per radio
tick, 24 bits each, neither 0) and an anchor: frame ``F0`` starts at radio tick
``A0`` exactly.

Start of a frame
----------------

The exact radio time of the start of frame n is ``Rint + Rrem / NUM`` with::

    d    = (n - F0) mod 2**32                  (unsigned, 32 bits)
    P    = d * FL * DEN                        (72 bits)
    Rint = (A0 + floor(P / NUM)) mod 2**64
    Rrem = P mod NUM

A radio slot boundary at ``A0 + k * DEN`` ticks lands exactly on word
``k * NUM`` after the anchor.

Conversion of an advance report
-------------------------------

A report accepted while frame n is current, with arrival ``T`` and ONU ``o``, is
converted with the configuration in force at its acceptance::

    D = (T - Rint) mod 2**64, as a signed 64-bit value
    out of window if D < -2**31 or D >= 2**31
    x = D * NUM - Rrem                         (signed)
    w = ceil(x / DEN)                          (first word at or after arrival)
    v = w + EQD(o)
    k = floor(v / FL)
    word = v - k * FL                          (0 <= word < FL)

The target frame is n + k:

* 2 <= k <= L + 1: stored for frame n + k at ``word``;
* -L <= k <= 1: late; stored for frame n + 2 at word 0 with the late mark, and
  counted in ``ADV_LATE``;
* otherwise: out of window, dropped and counted in ``ADV_OUT_OF_WINDOW``.

TOD monitor
-----------

At each accepted strobe the ``tod`` input is sampled. Once the new frame's exact
time is known (after the advance hold of that strobe is released),
``TOD_OFFSET`` is set to ``ceil(x / DEN)`` computed from ``tod``
as above, saturated to the signed 32-bit range. If its magnitude exceeds
``TOD_THRESHOLD`` (unsigned), ``TOD_ALARM`` is counted.

Configuration and commit
========================

Shadow and active copies
------------------------

Every configuration register and table has a shadow copy, written and read by
APB, and an active copy, used by the logic. Software writes the shadow copy and
then writes ``COMMIT`` with the first frame C that must use it. The registers
``CTRL``, ``COMMIT``, ``TOD_THRESHOLD``, ``IRQ_STATUS`` and ``IRQ_ENABLE`` have
no shadow copy.

Commit checks
-------------

A write to ``COMMIT`` while a commit is pending gets PSLVERR and changes
nothing. Otherwise the write holds PREADY low while the shadow copy is checked
(at most 64 cycles) and then completes without error. The commit is refused, and
``COMMIT_REFUSED`` counted, if any of these holds, each with its reason bit in
``COMMIT_STATUS``:

.. list-table::
   :header-rows: 1

   * - reason bit
     - refused when
   * - ``PASSED``
     - the block is running, a build has started since it began running, and C is not after the frame of that latest started build
   * - ``RATIO``
     - ``NUM`` or ``DEN`` is 0
   * - ``FRAME``
     - ``FL`` is 0
   * - ``FRONTHAUL``
     - an enabled fronthaul entry has ``SPLITS`` of 0 or above ``MAX_SPLITS``, ``ONU`` at least ``ONUS``, ``PHASE`` below ``OH`` of its profile, ``PHASE + (SPLITS - 1) * SPACING`` at least ``FL``, ``SPLITS`` above 1 with ``SPACING`` at most ``OH``, or the same ``ALLOC_ID`` as a lower enabled entry
   * - ``ONU``
     - an active ONU has ``EQD0`` or ``EQD1`` above ``FL``, or any ONU has ``WAVELENGTH`` not below ``WAVELENGTHS``
   * - ``QUIET``
     - an enabled quiet window has ``LENGTH`` 0, ends past ``FL`` or has ``WAVELENGTH`` not below ``WAVELENGTHS``, or the enabled windows of one wavelength are not in increasing ``START`` order in the table or overlap
   * - ``SCALAR``
     - ``MIN_GRANT`` or ``WAIT_BIN`` is 0
   * - ``TUNING``
     - the block is running, and an ONU whose shadow ``WAVELENGTH`` differs from its active one has ``TUNE_WORDS + max(0, Emax - Emin)`` above the smaller of the active and the shadow ``FL``, where ``Emax`` is the largest shadow ``EQDp`` of a port p with shadow ``RANGEDp`` set and ``Emin`` the smallest active ``EQDp`` of a port p with active ``RANGEDp`` set (the term is 0 if either has no such port)

A write to ``COMMIT`` merges its enabled bytes into the last C written and always
starts a commit; a refused commit still updates the value read back. A refused
commit leaves nothing pending. An accepted one sets
``COMMIT_STATUS.PENDING``.

Switch
------

While the block is not running, an accepted commit is switched in within
``ALLOCS + 64`` cycles of the access and C is ignored; ``PENDING`` reads 1 until
then. A commit still pending when the block stops running is switched in the
same way. While it is running, the pending commit is switched in at the start
of the first build whose frame Y satisfies ``Y >= C``, including a build that
follows a resync. The switch covers every table and register at once: the
conversion of reports accepted after the hold, the build of Y and every later
table reader. The flop tables switch in one cycle. Entries of the Alloc-ID table
written since the last switch are copied to the active copy while the inputs
and the build wait, in at most ``ALLOCS + 64`` cycles counted from the build's
start. ``PENDING`` is cleared, ``EPOCH`` is incremented and the
``COMMIT_DONE`` status bit is set. A port switch at the same build start
increments ``EPOCH`` no further.

Because a build start waits for a ``COMMIT`` write (see `Builds`_), the
``PASSED`` check always compares against a build that started before the write
began.

Reports already stored keep the conversion they got. Binning, fixed words,
profiles, quiet windows and everything after use the active configuration of the
frame being built, so a spacing change takes effect exactly at frame Y.

Generations
-----------

Each fronthaul entry has a 4-bit generation, incremented at a switch that changes
its ``ENABLE``, ``ALLOC_ID`` or ``ONU``, or the served bit of its ONU (a commit
switch or a port switch, see `Protection switching`_). A
stored report carries the generation of its entry at conversion. An entry whose ``ONU`` is not below
``ONUS`` takes no served-bit change into its generation. At a switch
that increments an entry's generation, its carry and backlog are flushed. A
report whose generation differs from its entry's when its bank is drained is
flushed. So bytes reported for one Alloc-ID are never granted to another, and an
ONU deactivated and reactivated gets no grant from reports made before.

An ONU that is not active gets no grant. Its advance reports are dropped and
counted, and outcomes of its earlier grants are still accounted. From here on,
an active ONU means one that is served on the active port (see
`Protection switching`_).

Wavelengths and tuning
======================

The ``WAVELENGTHS`` upstream wavelengths of the port share the frame timing:
one strobe, one frame number and one ``FL``, and word w is the same instant at
the OLT on every wavelength. Each wavelength has its own burst receiver and its
own bandwidth map. In the build of frame Y, ONU o is on the wavelength in the
``WAVELENGTH`` field of its entry in the active copy, and every Alloc-ID of the
ONU goes with it: a fronthaul entry and a best-effort entry are on the
wavelength of their ``ONU``. A quiet window is on its own ``WAVELENGTH``. With
``WAVELENGTHS = 1`` every field is 0 and the block behaves as a one-wavelength
scheduler.

Timelines
---------

Each wavelength has its own timeline ``[0, FL)``. Pinned placement, quiet
windows, collisions, burst membership, gaps and the fill of `Fronthaul path`_
and `Best-effort DBA`_ run on each wavelength alone: items of different
wavelengths never collide, never join one burst and may occupy the same words.
No two spans of one wavelength overlap.

List order
----------

The list of frame Y is grouped by wavelength. The groups follow in the order
``g0, g0 + 1, ...`` modulo ``WAVELENGTHS``, with ``g0 = Y mod WAVELENGTHS``,
and within a group the records are in start-word order as for one wavelength.
A wavelength with no record has no group. A build with no record on any
wavelength gives the empty record.

``MAX_RECORDS`` counts the records of all wavelengths together. The pinned and
quiet records of every wavelength are counted first. The fill then runs group
by group in the same order, so a record cap stops the fill in one group and the
later groups get no fill fragment, while their pinned and quiet records are
still sent. The cap falls on a different wavelength from frame to frame.

A repeated list sends the saved pinned and quiet records in their saved order.

Moves and delay rises
---------------------

ONU o moves at frame Y when the commit switched in at the start of the build
of frame Y changes its ``WAVELENGTH``, whatever its ``ACTIVE`` and ``RANGED``
bits. The block never moves an ONU by itself. ``E_Y(o)`` is the ONU's delay in
the build of Y, the ``EQD`` of the build's active port in its active copy (see
`Protection switching`_), and ``E_{Y-1}(o)`` is the delay just before that
build started, from the active copy and active port before its commit switch
and port switch. Only a build start that switches in a commit or switches the
port changes a delay, and a commit switched in while the block is not running
moves no ONU and changes no delay that a build sees as a rise.

An ONU needs ``TUNE_WORDS`` words between the end of its last burst on the old
wavelength and the first word of its first burst on the new one, overhead
included, counted at the ONU. A burst that reaches the OLT at word s leaves the
ONU at ``s - E``, so a rise of ``E`` from frame Y - 1 to Y shortens the time
between the ONU's last burst of Y - 1 and its first of Y at the ONU, whether
or not it moves, and can make them overlap there.

ONU o is blacked out at Y when it moves at Y or ``E_Y(o) > E_{Y-1}(o)``,
whatever its ``ACTIVE`` and ``RANGED`` bits. Its tuning need at Y is::

    NEED_Y(o) = min(FL(Y), max(0, T + E_Y(o) - E_{Y-1}(o)))

with ``T = TUNE_WORDS(o)`` of the new active copy when it moves and 0
otherwise. The commit checks keep ``T + E_Y(o) - E_{Y-1}(o)`` within ``FL(Y)``
for every ONU served in Y, except one that moves at Y and whose ``RANGED`` bit
for the port and copy of ``E_{Y-1}(o)`` is clear, because the ``TUNING`` check
takes ``Emin`` over ranged ports only. The bound by ``FL(Y)`` can take effect
only for such an ONU and for one that is not served in Y.

End distance
------------

For the list chosen for frame X, the end ``END_X(o)`` of each ONU is:

* for a list from the build of X (the empty record of a build with no record
  included): the largest of ``B_X(o)`` and ``START + SIZE`` of every record of
  the list with ``ONU`` o, or 0 if there is neither;
* for a repeated list: ``FL(X)``;
* for the empty record of a start strobe, a resync or a missed deadline, and
  for a strobe that gets no list because a later strobe came first:
  ``B_X(o)`` if the latest build started before that choice is a build of
  frame X, and 0 otherwise.

``FL(X)`` is the ``FL`` of the active copy of the latest build of frame X, or of
the copy active at the choice if there is no such build. ``B_X(o)`` is the
blackout end of o in the build of X (below, 0 if o was not blacked out at X). The end
distance is ``D_X(o) = FL(X) - END_X(o)``.

A list is chosen for strobe X when the emitter decides what to send for it:
the list of the build, a repeat or the empty record (see `Emission`_). The
build of frame Y uses ``D_{Y-1}``. If an ONU is blacked out at Y and no list has been
chosen yet for strobe Y - 1 when the build of Y starts, the build waits until
one is, before its pinned placement. Such a wait happens while the list of an
earlier strobe is still being sent or while strobe Y - 1 waits for its
deadline. The choice comes at the latest at the deadline of strobe Y - 1 or,
if a list is still being sent then, when that list ends, and the build ends
within ``BUILD_BOUND`` cycles of the choice. The records never depend on when
the choice was made.

Blackout
--------

An ONU o blacked out at Y has no burst in frame Y, on its wavelength of
frame Y, in the words ``[0, B_Y(o))`` with::

    B_Y(o) = max(0, NEED_Y(o) - D_{Y-1}(o))

so ``B_Y(o)`` never exceeds ``FL(Y)``. Only bursts of frame Y - 1, and the
blackout of frame Y - 1, can be closer than the need. A blacked-out ONU
follows every rule below, whether it moves, its delay rises or both.

* A pinned item of an entry whose ONU is blacked out at Y, with ``s - OH`` of its
  profile below ``B_Y(o)``, is not placed. The test is made after the spill
  re-split and the zero-word skip, and before burst membership and collisions:
  all its bytes go to ``spill_i`` as for a dropped item, ``BLACKOUT_DROP`` is
  counted once for the item, it cuts nothing and is flagged nowhere.
* A best-effort Alloc-ID of a blacked-out ONU gets no assured, poll or class grant
  in frame Y and is left out of the weight sums. Its demand, deficit and poll
  count go on unchanged.

The fronthaul wait of a byte of a blacked-out ONU whose arrival word is below
``B_Y(o)`` counts from ``B_Y(o)`` instead of from its arrival. The 99.9% wait
target is measured with no ONU blacked out.

Outcomes of an ONU's grants on its old wavelength arrive on the one status
stream and are matched by frame and tag as before. A missed deadline after a
switch sends the empty record, so a repeat never places an ONU on its old
wavelength.

Load report
-----------

At the end of every build, discarded ones included, the statistics latch for
each wavelength w, from the build's list:

* ``PINNED_WORDS``: the ``SIZE`` of every pinned record of w;
* ``BE_WORDS``: the ``SIZE`` of every fill record of w;
* ``IDLE_WORDS``: ``FL`` less the ``SIZE`` of every record of w and less
  ``OH`` of the profile of every ``FIRST`` record of w;
* ``UNSERVED_WORDS``: the demand left after the fill (returned words included)
  of every best-effort Alloc-ID whose ONU is on w;

and ``LOAD_FRAME``, the frame of that build. The sums are 32 bits and wrap.
Software reads them to balance the wavelengths.

Protection switching
====================

The block serves one PON that is wired to two OLT ports, port 0 and port 1,
each with its own feeder fiber, framers and burst receivers on the same
splitter (type B protection). Both ports' framers run from one frame sync, so
the strobe, the frame number, the records deadline and ``FL`` are shared, and
word w of a frame is the same instant at both ports. One port is active at a
time. A switch hands the live schedule to the other port from a frame S.
Nothing else is rebuilt: stored reports, carries, ledger accounts and
exposures, DBA demand and deficits, wavelengths and statistics carry on, and
the fronthaul Alloc-IDs are granted in every frame across the switch. A block
that never switches sends every list to port 0.

Active port and the port of a frame
-----------------------------------

The active port is the port of the latest build started. It is 0 after reset
and changes only at a switch, which happens at the start of a build. The port
of frame n, ``port(n)``, is the active port at the accepted strobe of frame n.
Every beat of every list chosen for strobe n, whether from a build, repeated
or empty, carries ``m_axis_rec_tdest = port(n)``. The build of n + 1 starts
after strobe n. If it starts after strobe n + 1 and before the next strobe, it
does not switch (see `The switch`_). So a list built for a port is always sent
to that port, and a list once begun is finished on its port.

Served ONUs and delays
----------------------

Each ONU has a delay and a ranged bit per port (``EQD0``, ``EQD1``,
``RANGED0``, ``RANGED1``). In a build whose active port is p, ONU o is served
when ``ACTIVE`` and ``RANGEDp`` are both set in the active copy, and its delay
``E(o)`` is ``EQDp``. Every rule of this specification that speaks of an
active ONU or of its ``EQD`` means the served bit and this delay, from the
start of the build on: the validation and conversion of advance reports, the
enabled fronthaul entries, generations, the best-effort Alloc-IDs, moves and
blackouts. So an advance report is checked and converted with the served bits
and delays of the active port when it is converted, and reports already stored
keep the conversion they got.

An ONU that stops being served at a switch is handled exactly as one
deactivated by a commit at that build, and one that becomes served again as
one reactivated. A switch and a commit that apply to the same build both take
effect there, and the served bit and delay are those of the new port in the
new active copy.

Fault inputs
------------

``port_fault[p]`` is an asynchronous level from the MAC, set while port p's
upstream path has failed. Both levels pass through a two-stage synchronizer.
At each accepted strobe the block samples the synchronized levels. The sample
of a strobe whose ``frame_start`` is high in cycle t is the level that the
input had in cycle ``t - SYNC_DEPTH`` (3). A level that changes within
``SYNC_DEPTH + 2`` cycles of a strobe may be sampled either way.

For each port the block keeps ``FAULT_COUNT[p]``, the number of consecutive
accepted strobes at which port p's fault was sampled set. Each accepted strobe,
whatever its kind (start, normal, resync or a repeated number), adds one to
the count of a port whose sample is set (saturating at 511) and clears the
count of a port whose sample is clear. The counts are kept whether automatic
switching is enabled or not and whichever port is active. They are cleared by
reset and when the block stops running.

Automatic switch
----------------

At each accepted strobe n, with ``AUTO_ENABLE`` set, let a be the active port
at that strobe. If ``FAULT_COUNT[a]``, counted with strobe n, is at least
``HOLD_OFF + 1`` and the sample of port ``1 - a`` at strobe n is clear, the
strobe makes an automatic request. Otherwise it makes none. The request of a
strobe replaces that of the strobe before, and the first build that starts
after the strobe and can take it (see `The switch`_) takes it and clears it,
so the switch normally happens at S = n + 1. A stop of the block clears a
request that no build has taken.

With both faults set nothing switches. A port that recovers does not bring the
block back by itself, but a later fault of the new active port does if the
old port's fault is clear by then. ``AUTO_ENABLE`` and ``HOLD_OFF`` are read at
each strobe, so a write takes effect at the next strobe.

Forced switch
-------------

A write to ``FORCE`` issues a command to switch to port ``FORCE.PORT`` from
frame ``S = FORCE_FRAME``. The command is refused when the block is running, a
build has started since it began running, and S is not after the frame of
that latest started build, which is the ``PASSED`` rule of a commit. A refused
command counts ``COMMIT_REFUSED``, sets ``PROTECT_STATUS.FORCE_REFUSED`` and
leaves a pending command as it was. An accepted command replaces a pending
one, sets ``FORCE_PENDING`` and clears ``FORCE_REFUSED``. Commands are
accepted while a commit is pending.

A pending command is taken at the start of the first build whose frame Y
satisfies ``Y >= S`` (the signed 32-bit difference, as for a commit) and that
can take it (see `The switch`_), including a build that follows a resync, and
is then cleared. It asks for a switch if its port is not the active port at
that start, and does nothing otherwise. A command stays pending while the
block is not running.

Because a build start waits for a ``FORCE`` write (see `Builds`_), the late
check always compares against a build that started before the write began.

The switch
----------

A build switches when its start takes an automatic request, a forced command
that asks for a switch, or both. A build whose frame is already the current
frame when it starts, because the strobe of that frame was accepted while its
start was held (see `Builds`_), takes neither an automatic request nor a
forced command, and both stay for the next build. That strobe has already
sampled the active port as the port of the frame. A commit due at such a
build is still switched in.

A build switches once, to the port that is not active. At that start:

* the active port changes, so the build and every later one use the new port,
  its served bits and its delays;
* ``EPOCH`` is incremented (once, also when a commit is switched in at the same
  start), so a deadline miss before a list has been built on the new port sends
  the empty record and never repeats the old port's pinned schedule;
* ``SWITCH`` is counted, ``SWITCH_FRAME`` is set to the build's frame and
  ``PROTECT_STATUS.LAST_CAUSE`` to 1 (automatic), 2 (forced) or 3 (both).

A forced command naming the active port does nothing, also when the automatic
rule switches at the same start. A build of S that ends after its deadline is
discarded, and its bytes follow the rule for a discarded build (see
`Ledger`_).

Messages of the two ports
-------------------------

Status reports and outcomes carry the ``PORT`` whose burst receiver produced
them. The block keeps ``port(f)`` of the frames f of the last
``OUTCOME_FRAMES + 1`` accepted strobes, and forgets them when it stops
running. A status report or outcome naming frame f is dropped and counted as
``STS_WRONG_PORT`` when one of those strobes was of frame f and ``port(f)`` of
the latest such strobe differs from the message's ``PORT``. The check comes
after the malformed check and before every check of the ledger and the DBA, so
a message naming the wrong port never reaches them. A message naming a frame
that is not among those strobes is not checked for its port. A message is
checked against the strobes accepted before its last beat.

Outcomes of frames sent on the old port keep coming from its receivers and are
matched as before. A missing burst credits nothing, so its bytes reach the
backlog and are regranted on the new port within the regrant bound. If the old
port's receivers stop reporting, the frames close after ``OUTCOME_FRAMES`` and
their exposure is flushed and counted.

Reports stored before a switch for frames S to S + L - 1 may have been
converted with the old port's delays. Records stay exact throughout, and the
fronthaul wait after a switch is measured from frame S + L on.

Latency
-------

An automatic switch decided at strobe n sends its first list on the new port
at strobe n + 1. That strobe comes at worst ``HOLD_OFF + 2`` frames plus
``SYNC_DEPTH + 2`` cycles after the fault level is set, when the first strobe
after the change misses it (see `Fault inputs`_). A forced command written in
frame n has S at least n + 1 while the build of n + 1 has not started, and at
least n + 2 after that (see `Forced switch`_). It sends its first list on the
new port at strobe S. If the build of S overruns its deadline, the first list
on the new port is the empty record. Both latencies assume that the build that
switches starts before the strobe of its own frame (see `The switch`_).

Fronthaul path
==============

Validation
----------

An advance report is checked in this order, and the first failing check drops
it with its counter:

#. the block is running (``IDLE_DROP``);
#. well formed (``ADV_MALFORMED``);
#. an enabled fronthaul entry has its ``ALLOC_ID`` (``ADV_UNKNOWN``);
#. that entry's ``ONU`` equals the report's (``ADV_ONU_MISMATCH``);
#. that ONU is active (``ADV_ONU_INACTIVE``);
#. the conversion puts it in window or late (``ADV_OUT_OF_WINDOW``);
#. the bank of its target frame holds fewer than ``REPORT_DEPTH`` reports
   (``ADV_BANK_FULL``).

A late report counts in ``ADV_LATE`` also when the bank then drops it.

A stored report holds the entry index i, the word, the bytes, the late mark and
the generation. Its bytes are added to the entry's ``REPORTED`` count.

Binning
-------

In the build, an enabled entry is one with ``ENABLE`` set whose ONU is active.
Other entries get no slot and no fixed words.

The build of frame Y reads the bank of Y in the order the reports were stored.
For each report of entry i with a matching generation and an enabled entry, the
slot is the smallest j in ``0 .. SPLITS_i - 1`` with
``PHASE_i + j * SPACING_i >= word``. The bytes are added to the demand of slot
(i, j). If there is no such slot, the bytes go to the carry of entry i for the
next build. Reports that fail the generation check are flushed.

Slot additions
--------------

After the drain, slot 0 of each enabled entry i gets the carry left by the
previous build and the regrant ``min(BACKLOG_i, REGRANT_BOUND_i)`` from the
ledger.

Split and cap
-------------

For each enabled entry i the slots are taken in order j = 0 to ``SPLITS_i - 1``,
with ``s_j = PHASE_i + j * SPACING_i``, ``F = FIXED_WORDS_i``,
``O = OH(PROFILE_i)`` and ``B`` the slot's demand in bytes plus the excess of
slot j - 1 (0 for slot 0)::

    cap_j = SPACING_i - O           for j < SPLITS_i - 1
    cap_j = FL - s_j                for the last slot
    if F >= cap_j:  words = cap_j; bytes = 0
    else:           bytes = min(B, 4 * (cap_j - F)); words = ceil(bytes / 4) + F
    excess = B - bytes

The excess of the last slot goes to the carry of entry i for the next build.
Every slot gives one pinned item (i, j, ``s_j``, words, bytes, ``cap_j``, ONU,
profile, wavelength), also with 0 words. Items are ordered by the wavelength of
their ONU, then by start word, and by entry index at equal start words.

Pinned placement
----------------

The packer takes the enabled quiet windows and the pinned items in one sequence
ordered by wavelength and then by start word. At an equal wavelength and start
word a quiet window comes first, then pinned items by index. A quiet window has
a higher priority than every grant, and a grant of lower index has a higher
priority. The placed items form a stack in that order; each has a span, the
words it occupies with its overhead. The steps below compare an item only with
placed items of its own wavelength: at the first item of a wavelength the stack
holds none, so its top is taken as absent. ``spill_i`` holds bytes of entry i
waiting for a later slot, 0 at the start.

For a quiet window q: while the top of the stack ends after ``START_q``, the top
is cut to end at ``START_q`` (dropped if that leaves no word), both are flagged
``COLLISION`` and one collision is counted. A grant cut by a quiet window keeps
``min(bytes, 4 * max(words - F, 0))`` of its bytes and the rest goes to its
entry's spill; a grant left with no word is popped and all its bytes go to the
spill. Then q is pushed with the span
``[START_q, START_q + LENGTH_q)``.

For a pinned item g of entry i at start s:

#. If ``spill_i`` is not 0 it is added to the item's bytes and the split rule
   is applied again with the item's ``cap_j``; what does not fit stays in
   ``spill_i``.
#. An item with 0 words is skipped.
#. Blackout: an item whose ONU is blacked out at this frame, with ``s - OH`` of its
   profile below the ONU's blackout end, is not placed (see `Blackout`_).
#. Membership: if the top of the stack is a grant of the same ONU that ends
   exactly at s, g joins its burst: its span starts at s and it is not
   ``FIRST``. Otherwise its span starts at ``a = s - OH`` of its profile and it
   is ``FIRST``.
#. While the top of the stack ends after a:

   * if the top has the higher priority, g is dropped, its bytes are added to
     ``spill_i``, the top is flagged ``COLLISION`` and one collision is counted;
   * otherwise the top is cut to end at a, both are flagged ``COLLISION`` and
     one collision is counted. A cut item keeps
     ``min(bytes, 4 * max(words - F, 0))`` of its bytes for its new size, and
     the rest goes to its entry's spill. An item left with no word is popped
     and dropped, and the loop goes on with the new top.

#. If g was not dropped it is pushed with the span ``[a, s + words)``.

At the end of the placement each ``spill_i`` goes to the carry of entry i for
the next build. The bytes each placed pinned record carries are its entry's
scheduled bytes for the frame. Every pinned record keeps its start word.

Because of the cap and the commit checks, no pinned span crosses ``FL`` and no
first span starts before word 0.

Gaps and fill
-------------

The gaps of a wavelength are the maximal runs of words in ``[0, FL)`` covered
by no placed span of that wavelength, in increasing order. The items of the
best-effort list (below) on that wavelength are placed into them in list order,
wavelength by wavelength in the group order of `List order`_. For each list grant of ``W`` words, with the position ``p`` in the
current gap ``[p, e)``:

#. If the item of the wavelength ending exactly at p is a grant of the same ONU, the fragment
   joins its burst and needs no overhead; otherwise it needs ``OH`` of the
   grant's profile.
#. If ``e - p`` is less than the overhead plus ``MIN_GRANT``, the gap is
   abandoned and the next gap is taken.
#. Otherwise a fragment of ``n = min(W, e - p - overhead)`` words is placed at
   ``p + overhead``, p moves to its end and W decreases by n. A full gap moves
   to the next one.

A grant's fragments are numbered from 0 in its Alloc-ID's order of placement in
the frame (saturating at 127). A fill record has the list item's ``ALLOC_ID``,
ONU and profile, the tag of its entry and fragment, ``FIRST`` when it pays the
overhead, and ``STATUS_REQUEST`` when the list item has it. A pinned record has
its fronthaul entry's ``ALLOC_ID``, ONU and profile, the tag of its entry and
slot, ``PINNED``, and ``FIRST`` and ``COLLISION`` as placed. A quiet window
record has the window's ``ALLOC_ID``, ``START`` and ``LENGTH``, and ``QUIET``. When the gaps run out, the rest of the list is
not placed. A list grant of 0 words is skipped. Pinned and quiet records are counted first; a fragment that would
exceed ``MAX_RECORDS`` records is not placed, the rest of the list is not placed
and ``RECORD_CAP`` is counted once for the frame. Words not placed are returned
to the entry part by part, as `Walks`_ gives.

Best-effort DBA
===============

The best-effort Alloc-IDs are the enabled Alloc-ID table entries from
``FH_ALLOCS`` to ``ALLOCS - 1`` whose ONU is active.

Status demand
-------------

The DBA keeps, for each best-effort entry, the words placed for it in each of
the last ``OUTCOME_FRAMES + 1`` built frames. A status report for entry a with
frame f and occupancy Q:

* is dropped as ``STS_UNKNOWN`` if a is below ``FH_ALLOCS``, not below
  ``ALLOCS``, or not a best-effort Alloc-ID, if no build has run since reset or
  the last disable, or if f is after the frame of the latest build;
* is dropped as ``STS_STALE`` if f is before the frame of the oldest of the last
  ``OUTCOME_FRAMES + 1`` builds (discarded builds included);
* otherwise sets the demand of a to Q less the words placed for a in the built
  frames after f, or 0 if that is negative.

A later report replaces an earlier one.

Walks
-----

Each wavelength w has its own capacity ``C_w``, the total length of its gaps.
An entry's wavelength ``w(a)`` is that of its ONU. The list is built in passes
over the best-effort entries and holds at most one item per entry. The first
grant of an entry in a build appends the entry's item to the list. A later
grant of the same entry adds its words to that item, which keeps its place in
the list. The first grant costs its words plus ``OH`` of its profile when its
ONU differs from the ONU of the item before it in the list on the same
wavelength (the first item of each wavelength always pays it), and a later
grant costs its words only. ``C_w(a)`` falls by the cost. A grant is limited to
``C_w(a)`` less the overhead it would pay, and to ``MAXIMUM_a`` less the words
already listed for entry a in this build. A grant of 0 words appends no item and
adds nothing. Every grant is subtracted from the demand when it is made. An entry of an
ONU that is blacked out at this frame takes part in no walk (see `Blackout`_).

#. Assured: in index order, each entry with demand gets
   ``min(demand, ASSURED_a)`` within the limits. The walk then sums, per class
   and wavelength, the ``WEIGHT`` of the entries that still have demand.
#. Polls: in index order, each entry that has no grant in the list and is due
   gets ``POLL_WORDS`` (limited as above) with ``STATUS_REQUEST``. An entry is
   due when ``POLL_INTERVAL`` or more builds have passed since the last build
   that placed a grant for it or, if none has, since reset or the last disable
   (the build being made not counted, so an entry granted in the build of Y is
   next due in the build of Y + ``POLL_INTERVAL`` + 1). Discarded builds count.
   ``POLL_INTERVAL`` 0 turns polls off.
#. Classes 0 to 3 in turn. For each wavelength w whose class weight sum
   ``S_w`` and ``C_w`` are not 0, ``r_w = ceil(C_w / S_w)``, with ``C_w``
   taken at the start of the class. The first walk visits the class's entries
   with demand whose wavelength has an ``r_w``, starting at the rotating start
   index and wrapping. It adds ``r_w(a) * WEIGHT_a`` to the deficit, saturating
   at ``MAXIMUM_a``, grants ``min(deficit, demand)`` within the limits, and
   subtracts the grant from the deficit. The second walk, in the same order and
   over the same entries, grants each entry with demand left ``demand`` within
   the limits and leaves the deficit alone.

The rotating start index is ``FH_ALLOCS`` after reset and moves on by one entry
every build, wrapping from ``ALLOCS - 1`` to ``FH_ALLOCS``. The list items carry
the entry index, ``ALLOC_ID``, ONU, profile, wavelength, words and the
status-request flag.
An item that a poll appended carries ``STATUS_REQUEST``, also when class
grants add to it, and every fragment of it carries the flag. The list is
complete when the last class walk ends, so the items may be streamed to the
packer after the walks.

An item is made of parts, one per grant that built it (at most an assured or
poll part, a part of the first class walk and a part of the second). The
packer places an item's words in order, so the words it does not place are the
last words of the item. They return part by part, from the latest part back to
the first, each part taking back at most its own words: to the demand, up to
the words that part took from the demand, and for a part of the first class
walk to the deficit as well. At each list item's return the deficit saturates
at ``MAXIMUM_a``, also when no word returns. Returned words are not part of the
entry's placed words for the frame. An
Alloc-ID table entry whose ``ONU`` is not below ``ONUS`` is not a best-effort
Alloc-ID. A disable does not move the rotating start index.

Deadline and repeat
===================

The emitter keeps a copy of the pinned and quiet records of the last list sent
from a build, with the ``EPOCH`` it was built under. When the deadline is
missed:

* if the copy exists, holds at least one record and was built under the
  ``EPOCH`` current when the list is chosen, its records are sent with
  ``FRAME`` set to the current frame and ``REPEAT`` and ``MISS`` set;
* otherwise the empty record is sent with ``EMPTY`` and ``MISS``.

A port switch changes ``EPOCH`` as a commit does, so a copy built on the old
port is never repeated on the new one.

A build with no record gives the empty record with ``EMPTY``, and replaces the
copy with an empty one, so a later miss sends the empty record with ``EMPTY``
and ``MISS``. After reset and after ``ENABLE`` is set there is no copy.

Ledger
======

Every fronthaul byte is in exactly one place: a bank, a carry, a spill, scheduled
for a built frame, exposed in a sent frame, the backlog, delivered or flushed.
For each entry, ``REPORTED = DELIVERED + FLUSHED + OUTSTANDING`` (mod
``2**32``) at every cycle, where ``OUTSTANDING`` counts every place but the last
two.

* The bytes of a build's placed pinned records are scheduled for its frame,
  with the bytes of each slot tag.
* When the frame's list is sent from the build, the scheduled bytes of each
  entry become its exposure for that frame, with the set of its slot tags sent
  and the bytes of each.
* A build that is discarded, or an entry with scheduled bytes but no tag in the
  list actually sent, moves those bytes to the backlog at once, because they
  were never granted. A build of the current frame n discarded before the
  list chosen for strobe n has ended keeps them until that list ends (a
  repeat takes them for its entries with tags and the rest move to the
  backlog), or until the next strobe if strobe n gets no list.
* When a repeated list is sent, each entry with tags in it takes the scheduled
  bytes of the discarded build as the exposure of the repeated frame, with the
  repeated records' tags, each capped at the bytes its record carried when it
  was built; an entry with no tag in it moves them to the backlog.
* An outcome with frame f and tag (i, j) is matched against the exposure of
  entry i for frame f. A received burst credits
  ``min(4 * USED, bytes of tag j, remaining exposure)`` as delivered. A missing
  burst credits nothing. Either marks the tag received. When every tag of the
  exposure is received, the remaining exposure moves to the backlog.
* An outcome for a tag already received is dropped as ``OUT_DUPLICATE``, also
  after its exposure closed because every tag arrived, while
  ``n - f <= OUTCOME_FRAMES`` (n the current frame). After that it is
  ``OUT_STALE``. A frame closed by the timeout keeps no exposure, so an outcome
  for it is ``OUT_STALE`` unless a resync to an earlier number has brought
  ``n - f`` back within ``OUTCOME_FRAMES`` (see the corner cases below). An
  outcome for a frame not sent to that entry, or a tag not in it, is dropped as
  ``OUT_UNKNOWN``.
* An exposure of an older generation flushes its remaining bytes when it
  closes. An exposure for a frame number sent again (after a resync to an
  earlier number) replaces the older one, whose remaining bytes are flushed.
* At strobe n, every exposure of frame f with ``n - f > OUTCOME_FRAMES`` that
  still has tags outstanding is closed: its remaining bytes are flushed, since
  they may have been delivered, and ``OUT_TIMEOUT`` is counted.
* Each build takes the regrant from the backlog as above. Backlog of an entry
  whose generation changed is flushed instead.

Outcomes of best-effort entries are not matched; they update the statistics
only.

The ledger follows every record sent, every list end, every discarded build,
every strobe and every stop of the block in the order they happen, and loses
none of them under any backpressure on the record stream or any outcome
traffic. Where it falls behind, the record stream waits before the second
beat of a record, and the wait is part of the list's time.

Corner cases of the ledger:

* An outcome with no exposure is ``OUT_STALE`` if ``n - f > OUTCOME_FRAMES``
  (signed, n the current frame) and ``OUT_UNKNOWN`` otherwise.
* An entry's exposure is created at the entry's first pinned record in a sent
  list, replacing an older exposure of that frame, and each later pinned
  record of the entry adds its tag as it is sent. An outcome for a tag whose
  record has not been sent yet is ``OUT_UNKNOWN``. A strobe that closes a
  frame whose list is still being sent closes it at the list's end.
* An exposure whose every tag is received while its list is still being sent
  moves its remaining bytes to the backlog when that list ends, because later
  records of the list can still add tags. This also holds when a timeout
  closes its frame at that list's end, since only an exposure with tags
  outstanding is timed out.
* A repeated list of frame n takes the build of frame n that existed at strobe
  n and had not been discarded before it. A build requested before the
  strobe existed then, also when it starts after the strobe (see `Builds`_).
  Bytes that the build schedules after an entry's first repeated tag join that
  exposure while it is open; after it closes they follow the closure.
* A strobe n replaced before its list began by a resync to n itself leaves
  its build to the current frame n of the resync. The build is discarded at
  the resync, or when it ends if it is still in progress, and keeps its
  bytes until the resync's empty record ends.
* After a resync to an earlier number two ended builds can share a frame number.
  A list takes the build it was chosen from (at its strobe, at the end of the
  list before it, at its build's end or at its deadline), however long the
  framer holds it, and a discard concerns a build that was not chosen.
* The ledger holds exposures of at most ``OUTCOME_FRAMES + 1`` frames. Only
  after a resync back by more than ``OUTCOME_FRAMES`` can a list find no room;
  it then flushes, without ``OUT_TIMEOUT``, every exposure of a frame after the
  current one, and if there is still no room its scheduled bytes go to the
  backlog at the list's end.
* When the block stops running, open exposures (without ``OUT_TIMEOUT``), held
  builds and the backlog are flushed. While it is not running, bytes bound for
  the backlog are flushed and sent records are ignored.

The burst receiver sends the outcomes and status reports of a list no sooner
than 64 cycles after the list's last beat. The ONUs transmit in the frame the
list describes, so a real receiver is far slower than that.

Statistics
==========

Per Alloc-ID table index, 48-bit counters wrap: ``GRANTED`` adds the size of
every record sent for it (repeats included); ``USED`` adds ``USED`` of every
well-formed outcome with that index that is not dropped for its port or while
the block is not running; ``UNUSED`` adds ``GRANTED - USED`` of every such
outcome. An outcome's ledger matching does not affect them.

The wait histogram has 16 bins of bytes. Each report binned into a slot adds
its bytes to bin ``min(floor((s_j - word) / WAIT_BIN), 15)``. Report bytes
that find no slot, and so go to the carry, are added to bin 15.

``BLACKOUT_DROP`` counts pinned items not placed because of a blackout.
``GRANTED`` does not count quiet window or empty records. Error counters and
histogram bins are 32 bits, saturate, and are cleared together by
``CTRL.CLEAR_COUNTERS``.

Registers
=========

All registers are 32 bits at word-aligned byte addresses. Reads of shadowed
configuration return the shadow copy. A field not listed reads 0 and ignores
writes.

Control and status
------------------

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x44534331
   * - 0x0004
     - ``PARAM0``
     - RO
     - [15:0] ``ONUS``, [31:16] ``ALLOCS``
   * - 0x0008
     - ``PARAM1``
     - RO
     - [7:0] ``FH_ALLOCS``, [15:8] ``MAX_SPLITS``, [23:16] ``LOOKAHEAD``, [31:24] ``OUTCOME_FRAMES``
   * - 0x000C
     - ``PARAM2``
     - RO
     - [15:0] ``MAX_RECORDS``, [31:16] ``REPORT_DEPTH``
   * - 0x0010
     - ``CTRL``
     - RW
     - [0] ``ENABLE``; [1] ``CLEAR_COUNTERS``, write 1 to clear every error counter and histogram bin, reads 0
   * - 0x0014
     - ``STATUS``
     - RO
     - [0] ``INIT_DONE``, [1] ``RUNNING``, [2] ``BUILD_BUSY``, set from the end of a build's switch (Alloc-ID copy included) to the end of the build, a wait for a list choice included
   * - 0x0018
     - ``COMMIT``
     - RW
     - [31:0] first frame C; a write starts a commit, a read returns the last C written
   * - 0x001C
     - ``COMMIT_STATUS``
     - RO
     - [0] ``PENDING``, [1] ``REFUSED`` (last commit), [8] ``PASSED``, [9] ``RATIO``, [10] ``FRAME``, [11] ``FRONTHAUL``, [12] ``ONU``, [13] ``QUIET``, [14] ``SCALAR``, [15] ``TUNING``, [31:16] ``EPOCH``
   * - 0x0020
     - ``CURRENT_FRAME``
     - RO
     - current frame number
   * - 0x0024
     - ``TOD_OFFSET``
     - RO
     - signed words
   * - 0x0028
     - ``TOD_THRESHOLD``
     - RW
     - words
   * - 0x002C
     - ``BUILD_CYCLES``
     - RO
     - [15:0] length of the last build that ended, one less than the cycles for which ``BUILD_BUSY`` was set in it, [31:16] most of any build since reset; both saturate at 65,535
   * - 0x0030
     - ``IRQ_STATUS``
     - RW1C
     - sticky status bits, below
   * - 0x0034
     - ``IRQ_ENABLE``
     - RW
     - one enable per status bit
   * - 0x0038
     - ``PARAM3``
     - RO
     - [7:0] ``WAVELENGTHS``
   * - 0x0070
     - ``PROTECT_CTRL``
     - RW
     - [0] ``AUTO_ENABLE``, [15:8] ``HOLD_OFF`` frames
   * - 0x0074
     - ``FORCE_FRAME``
     - RW
     - [31:0] first frame S of the next forced command
   * - 0x0078
     - ``FORCE``
     - RW
     - [0] ``PORT``; a write issues a forced command, a read returns the last ``PORT`` written
   * - 0x007C
     - ``PROTECT_STATUS``
     - RO
     - [0] ``ACTIVE_PORT``, [1] ``FORCE_PENDING``, [2] ``FORCE_PORT`` (of the pending command, or of the last accepted one when none is pending; 0 after reset), [3] ``FORCE_REFUSED`` (last command), [5:4] ``FAULT`` (synchronized levels, bit 4 for port 0), [9:8] ``LAST_CAUSE`` (0 none since reset, 1 automatic, 2 forced, 3 both)
   * - 0x0080
     - ``SWITCH_FRAME``
     - RO
     - frame of the build at which the last switch happened, 0 after reset

``IRQ_STATUS`` bits: [0] ``ADV_DROP`` (any advance drop counter), [1]
``ADV_LATE``, [2] ``STS_DROP`` (any status or outcome drop counter), [3]
``COLLISION``, [4] ``DEADLINE_MISS``, [5] ``RECORD_CAP``, [6]
``COMMIT_REFUSED``, [7] ``RESYNC``, [8] ``TOD_ALARM``, [9] ``COMMIT_DONE``,
[10] ``STROBE_EARLY``, [11] ``IDLE_DROP``, [12] ``BLACKOUT_DROP``, [13]
``SWITCH``. ``ADV_DROP`` is set by counters 0 to 4 and 6, ``STS_DROP`` by
counters 7 to 13 and 24, and every other bit by the counter of its name;
``FLUSHED_REPORTS`` sets no bit.

``PROTECT_CTRL``, ``FORCE_FRAME`` and ``FORCE`` have no shadow copy and are
written while a commit is pending. They are 0 after reset.

Scalars
-------

All shadowed.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - fields
   * - 0x0040
     - ``FRAME_LENGTH``
     - [15:0] ``FL``, words
   * - 0x0044
     - ``RATIO_NUM``
     - [23:0] ``NUM``
   * - 0x0048
     - ``RATIO_DEN``
     - [23:0] ``DEN``
   * - 0x004C
     - ``ANCHOR_TICK_LO``
     - ``A0`` [31:0]
   * - 0x0050
     - ``ANCHOR_TICK_HI``
     - ``A0`` [63:32]
   * - 0x0054
     - ``ANCHOR_FRAME``
     - ``F0``
   * - 0x0058
     - ``MIN_GRANT``
     - [15:0] words
   * - 0x005C
     - ``POLL``
     - [15:0] ``POLL_WORDS``, [31:16] ``POLL_INTERVAL`` frames
   * - 0x0060
     - ``WAIT_BIN``
     - [15:0] words per histogram bin

Error counters
--------------

Read only, at ``0x0100 + 4 * k``.

.. list-table::
   :header-rows: 1

   * - k
     - name
     - k
     - name
   * - 0
     - ``ADV_MALFORMED``
     - 12
     - ``OUT_UNKNOWN``
   * - 1
     - ``ADV_UNKNOWN``
     - 13
     - ``OUT_TIMEOUT``
   * - 2
     - ``ADV_ONU_MISMATCH``
     - 14
     - ``COLLISION``
   * - 3
     - ``ADV_ONU_INACTIVE``
     - 15
     - ``DEADLINE_MISS``
   * - 4
     - ``ADV_OUT_OF_WINDOW``
     - 16
     - ``RECORD_CAP``
   * - 5
     - ``ADV_LATE``
     - 17
     - ``COMMIT_REFUSED``
   * - 6
     - ``ADV_BANK_FULL``
     - 18
     - ``RESYNC``
   * - 7
     - ``STS_MALFORMED``
     - 19
     - ``TOD_ALARM``
   * - 8
     - ``STS_UNKNOWN``
     - 20
     - ``IDLE_DROP``
   * - 9
     - ``STS_STALE``
     - 21
     - ``STROBE_EARLY``
   * - 10
     - ``OUT_DUPLICATE``
     - 22
     - ``FLUSHED_REPORTS``
   * - 11
     - ``OUT_STALE``
     - 23
     - ``BLACKOUT_DROP``
   * - 24
     - ``STS_WRONG_PORT``
     - 25
     - ``SWITCH``

``FLUSHED_REPORTS`` counts every stored report that is flushed: at a strobe,
by the generation check when its bank is drained, or when ``ENABLE`` is
cleared. ``STS_MALFORMED`` counts malformed messages of both types on the status stream.
``STS_WRONG_PORT`` counts status reports and outcomes together, and ``SWITCH``
counts switches of the active port.

Tables
------

.. list-table::
   :header-rows: 1

   * - table
     - address
     - entry stride
     - words
   * - fronthaul
     - 0x0400 + 16 * i, i < ``FH_ALLOCS``
     - 16
     - +0 [13:0] ``ALLOC_ID``, [23:16] ``ONU``, [31] ``ENABLE``; +4 [15:0] ``PHASE``, [31:16] ``SPACING``; +8 [4:0] ``SPLITS``, [9:8] ``PROFILE``, [31:16] ``FIXED_WORDS``; +12 [23:0] ``REGRANT_BOUND`` bytes
   * - ONU
     - 0x0800 + 4 * o, o < ``ONUS``
     - 4
     - [15:0] ``EQD0`` words, [17:16] ``WAVELENGTH``, [29] ``RANGED0``, [30] ``RANGED1``, [31] ``ACTIVE``
   * - burst profile
     - 0x0A00 + 4 * p, p < 4
     - 4
     - [7:0] ``GUARD``, [15:8] ``PREAMBLE``, [23:16] ``DELIMITER``, words
   * - quiet window
     - 0x0A40 + 8 * q, q < 4
     - 8
     - +0 [15:0] ``START``, [31:16] ``LENGTH``; +4 [13:0] ``ALLOC_ID``, [17:16] ``WAVELENGTH``, [31] ``ENABLE``
   * - ledger
     - 0x0C00 + 16 * i, i < ``FH_ALLOCS``
     - 16
     - RO: +0 ``REPORTED``, +4 ``DELIVERED``, +8 ``FLUSHED``, +12 ``OUTSTANDING`` bytes
   * - wait histogram
     - 0x0E00 + 4 * b, b < 16
     - 4
     - RO: bytes
   * - ONU tuning
     - 0x1000 + 4 * o, o < ``ONUS``
     - 4
     - [15:0] ``TUNE_WORDS``
   * - ONU port 1
     - 0x1400 + 4 * o, o < ``ONUS``
     - 4
     - [15:0] ``EQD1`` words
   * - load report
     - 0x1200 + 16 * w, w < ``WAVELENGTHS``
     - 16
     - RO: +0 ``PINNED_WORDS``, +4 ``BE_WORDS``, +8 ``IDLE_WORDS``, +12 ``UNSERVED_WORDS``
   * - load frame
     - 0x1240
     - 4
     - RO: ``LOAD_FRAME``
   * - Alloc-ID
     - 0x2000 + 16 * a, a < ``ALLOCS``
     - 16
     - +0 [13:0] ``ALLOC_ID``, [23:16] ``ONU``, [25:24] ``CLASS``, [27:26] ``PROFILE``, [31] ``ENABLE``; +4 [15:0] ``ASSURED``, [31:16] ``MAXIMUM`` words per frame; +8 [7:0] ``WEIGHT``; +12 unmapped
   * - statistics
     - 0x8000 + 32 * a, a < ``ALLOCS``
     - 32
     - RO: +0 ``GRANTED`` [31:0], +4 [15:0] ``GRANTED`` [47:32], +8 and +12 ``USED``, +16 and +20 ``UNUSED``; +24 and +28 unmapped

Fronthaul, ONU, ONU tuning, ONU port 1, profile, quiet window, scalar and
Alloc-ID fields are shadowed. The load report and ``LOAD_FRAME`` are 0 after reset and are not
cleared by ``CTRL.CLEAR_COUNTERS``.
Alloc-ID entries below ``FH_ALLOCS`` are stored but not used. There is one latch for the
high words of the 48-bit statistics counters. A read of a low word replaces it
with that counter's high word. The next read of the high word of the same
counter returns the latched value and empties the latch. A high-word read of
another counter returns the live value and leaves the latch alone.

APB
---

A write to a register or a flop table completes with no wait state, and so
does a refused write. A read of a register or a flop table, or of an unmapped
address, completes after exactly one wait state. It returns the value held in
the first access cycle, which includes every update made at or before the
clock edge that ends the setup cycle. Accesses to the Alloc-ID table, the
counter ranges (error counters, ledger, wait histogram, load report and
statistics) and writes to ``COMMIT`` add wait states, at most 64. A write takes
effect at the clock edge that completes the access, and "the same cycle" below
means that edge. An access still held by the master when a reset ends is served
from its start once the initialization walk ends. PSLVERR is returned,
and nothing changes, for:

* an address that is not mapped, in either direction;
* a write to a read-only register or table;
* a write to shadowed configuration while a commit is pending;
* a write to ``COMMIT`` while a commit is pending.

Where APB meets the logic:

* Configuration writes reach only the shadow copy, so they never meet a reader.
* A statistics read (error counters, wait histogram bins and the words of
  each Alloc-ID) or a ledger read returns a value from one cycle of the
  access. Which updates of that cycle it includes is free.
* ``CTRL.CLEAR_COUNTERS`` in the same cycle as a counter event or a histogram
  addition clears the counter or bin and loses that event.
* ``IRQ_STATUS`` write-one-to-clear in the same cycle as a new event of that bit
  leaves the bit set.

Where other requests meet
=========================

* An outcome and the regrant of the same entry: outcomes are applied between
  builds only (the status hold), so the regrant of build Y sees every outcome
  accepted before strobe Y - 1 and none after.
* A status report and a DBA walk: the same holds; a report accepted before
  strobe Y - 1 is in the demand of build Y.
* Two advance reports for the same slot: both are added; the order in a bank is
  the order of acceptance.
* A strobe during a list: handled when the list ends.
* A fault edge and a strobe: a level that changes within ``SYNC_DEPTH + 2``
  cycles of a strobe may be sampled either way.
* An automatic request and a forced command at the same build start: the
  build switches once.
* A ``COMMIT`` or ``FORCE`` write and a build start: the build start waits for
  the write (see `Builds`_).

Reset
=====

There is one clock domain and one reset. While ``rst_n`` is low and until the
initialization walk ends, no port accepts a transfer: both TREADY outputs and
``m_axis_rec_tvalid`` are low, and PREADY is low. A reset of one cycle is a
full reset. The walk clears every piece of
state held in RAM and ends within ``INIT_BOUND`` (2,048) cycles of the reset's
release, with ``STATUS.INIT_DONE`` set. An APB access that starts in the first
cycle after reset waits for the walk and then completes. Every register, table,
counter and the ``EPOCH`` are 0 after reset, and the block is not running. The
active port is 0, no forced command or automatic request is pending, and the
fault counts are 0. The fault synchronizer is reset with the block, so a fault
level is sampled correctly only from ``SYNC_DEPTH`` cycles after the reset ends.

Figures
=======

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - ``BUILD_BOUND``, longest build, a wait for a list choice not counted
     - 16,384 cycles
   * - ``HOLD_BOUND``, advance hold (see `Holds`_)
     - 1,024 cycles
   * - ``MIN_STROBE_SPACING``
     - 2,048 cycles
   * - first record beat after the list's choice
     - 16 cycles
   * - commit switch, Alloc-ID copy included
     - ``ALLOCS + 64`` cycles
   * - commit check wait states
     - 64 cycles
   * - ``INIT_BOUND``
     - 2,048 cycles
   * - ``SYNC_DEPTH``, fault sample before the strobe
     - 3 cycles
   * - 1,024 records, output ready half the time
     - within 6,000 cycles of the strobe
