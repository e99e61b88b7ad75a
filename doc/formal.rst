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
SymbiYosys preparation turns them into free initial values. Every assumption is a
rule of the microarchitecture note or of the specification, except where it is
listed below as a size reduction.

Results
=======

The times were measured with two proofs running at a time, on the 8-core
machine shared with other jobs at a load average of about 30. With the packer
bounded to depth 21 the whole target took 2 minutes 37 seconds. At depth 23 the
packer proof alone took 682 seconds at a load average of about 50, and the
whole target was not timed again. ``packer.wavelengths`` runs outside the
target with ``make formal-packer.wavelengths`` and took 348 seconds at a load
average of about 43.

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
     - 3 s
   * - ``fifo.depth4``
     - the same
     - ``WIDTH`` 4, ``DEPTH`` 4
     - abc pdr
     - proved
     - 4 s
   * - ``reg_slice``
     - ``dsc_reg_slice``: the same, with at most two words held
     - ``WIDTH`` 4
     - abc pdr
     - proved
     - 2 s
   * - ``ledger.conservation``
     - ``dsc_ledger``: ``REPORTED = DELIVERED + FLUSHED + OUTSTANDING`` for
       every entry at every cycle
     - ``FH_ALLOCS`` 2, ``MAX_SPLITS`` 2, ``OUTCOME_FRAMES`` 1, ``CONTEXTS``
       4, ``QUEUE_DEPTH`` 4
     - smtbmc yices
     - bounded to depth 5
     - 10 s
   * - ``ledger.credit``
     - ``dsc_ledger``: an outcome for a tag that an earlier outcome matched
       credits nothing until the tag is sent again
     - ``FH_ALLOCS`` 1, ``MAX_SPLITS`` 1, ``OUTCOME_FRAMES`` 1, ``CONTEXTS``
       2, ``QUEUE_DEPTH`` 2
     - smtbmc yices
     - bounded to depth 22
     - 148 s
   * - ``emitter.bmc``
     - ``dsc_emitter``: the records of a list leave in increasing start word;
       a begun list never waits 8 cycles for its next beat, and with
       ``TREADY`` low for at most 2 cycles in a row it ends within 40 cycles
     - ``MAX_RECORDS`` 4, ``COPY_RECORDS`` 2
     - smtbmc yices
     - bounded to depth 20
     - 74 s
   * - ``packer.bmc``
     - ``dsc_packer``: every record has a size and lies with its overhead in
       ``[0, FL)``; on each wavelength, each record's span starts at or after
       the end of the one before, so no two spans overlap and the records are
       in start order; a grant without ``FIRST`` continues the burst before
       it; a pinned record starts on the word of the item with its tag
     - ``FH_ALLOCS`` 2, ``MAX_SPLITS`` 2, ``MAX_RECORDS`` 8, ``CACHE_DEPTH``
       2, ``FL`` at most 32, one wavelength, no moving ONU
     - smtbmc yices
     - bounded to depth 23
     - 682 s
   * - ``packer.wavelengths``
     - as ``packer.bmc``, outside ``make formal``
     - as ``packer.bmc``, with two wavelengths, ``ONUS`` 2 and free moving
       bits, tuning needs and list choices
     - smtbmc yices
     - bounded to depth 23
     - 348 s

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
     - ``assert_start_order``, ``assert_list_progress``; the list bound
       rests on the fairness assumption and is checked in the proof only
   * - ``packer.bmc``, ``packer.wavelengths``
     - ``assert_record_in_frame``, ``assert_record_apart``,
       ``assert_burst_continues``, ``assert_pinned_start``

A bounded proof of depth N checks every input sequence of N cycles from reset.
The depths are short against the units' latencies, so the bounded results are
weak:

* In the packer harness the first record can be written 19 cycles after reset
  at the earliest, the first pinned record 21 cycles after reset and a record
  of the second wavelength after one of the first 23 cycles after reset
  (covers of the same harness with two wavelengths, ``packer.reach``), so
  depth 23 checks only the first records of the first build. A blackout drop
  is reachable at cycle 17.
* In the ledger harness a matched outcome is reachable at cycle 14 and the
  credit of a second outcome for the same tag is checked from cycle 17 on
  (``ledger.reach``), so depth 22 covers the earliest such traces.
* In the emitter harness the first list can end at cycle 9 and a second
  record of a list can start at cycle 8 (``emitter.reach``), so depth
  20 covers the first short lists only.
* The conservation check is bounded to 5 cycles, which reaches reports,
  flushes and regrants but no sent list or outcome. At the sixth cycle yices
  ran for ten minutes without an answer. bitwuzla, boolector and abc bmc3 were
  stopped after two to three minutes at the same cycle, and neither a build
  with one entry, a comparison of the low 8 bits only, nor memories mapped to
  flops got further.

k-induction (smtbmc, up to 4 steps) fails on the packer and the ledger harness
without further invariants on the units' internal state. In the ledger, for
example, it needs that the build context being filled holds no more than the
bytes scheduled in the build. Such invariants would tie the proofs to the
build contexts and the placement stack, so they were not written. abc pdr on
the packer harness had not converged after 12 minutes. The emitter was not
tried unbounded.

Harnesses
=========

FIFO and register slice
-----------------------

``dsc_formal_token`` counts the words held from the handshakes and follows one
word, picked by a free input at its push, with the number of words ahead of
it. When that word leaves, the output must equal it. Nothing is assumed about
the inputs, not even the stream rules, and every cycle after the first reset
is checked. A reset may come at any cycle.

Ledger
------

The harness keeps the bytes outside the ledger (banks, carries and spills) per
entry from the report, flush, scheduled and regrant pulses, a cycle late as
the ledger takes them. The assumptions are:

* builds run one at a time, and ``scheduled_valid`` comes only inside a build,
  not in the ``build_start`` or ``build_done`` cycle;
* ``scheduled_bytes`` and an entry's total scheduled bytes in one build stay
  below ``2**18``;
* report, flush and scheduled indices name fronthaul entries;
* strobes come at least the minimum strobe spacing apart, so at most one falls
  inside the depth of the proof, and the one list that follows it carries the
  strobe's frame in ``sent_frame`` and ``list_frame``;
* outcomes and sent records are at least two cycles apart (two-beat
  messages), ``list_done`` comes with a ``sent_valid`` and never with
  ``build_discard``;
* no outcome during a build, and none within 6 cycles before ``build_start``
  or 5 cycles before a ``cfg_fh_flush`` pulse;
* size reduction: frame numbers below 8, ``ledger_flush_bytes`` below
  ``2**16``, and the counter readout unused.

The credit check watches one tag (frame, entry, slot) held in a register with
no reset, so the solver chooses it. Outcomes for the tag are judged 4 cycles
after ``outcome_valid``, when the ledger pulses ``OUT_DUPLICATE``,
``OUT_STALE`` or ``OUT_UNKNOWN`` for a dropped one, and a credit reaches
``DELIVERED`` one cycle later. Each sending of the tag opens a new exposure,
so an outcome counts as a repeat only if no sending of the tag came between
the arrival of the matched outcome and its own.

Packer
------

The assumptions are:

* the configuration holds while a build runs and passes the commit checks: a
  frame length that is not 0, ``MIN_GRANT`` not 0, enabled quiet windows on
  a wavelength below ``WAVELENGTHS``, in increasing start order and apart
  within each wavelength, not empty and inside the frame, and tuning needs of
  at most ``FL``;
* builds run one at a time; both input streams hold a beat until it is taken;
* pinned items come only inside a build and before their end beat, in
  (wavelength, start word) order with ties by index, with an ONU below
  ``ONUS`` that keeps one wavelength through the build, each with a
  fronthaul index and the next slot
  number of its entry, starting at least one overhead into the frame and
  ending its cap inside it, with words and bytes as the split rule gives them
  for its cap and fixed words;
* an entry's next item starts at least its cap plus its overhead after the
  previous one, with the same ONU and profile;
* the best-effort list comes only after ``dba_start`` and before its end beat,
  with wavelengths below ``WAVELENGTHS`` in any order;
* list choices are free; in ``packer.bmc`` no ONU moves;
* size reduction: ``FL`` at most 32, overheads at most 3 words, pinned items
  of fewer than 256 bytes and list grants of fewer than 64 words.

The pinned-start check watches one (entry, slot), chosen by the solver, and
remembers the start word of its item in the build.

Emitter
-------

The assumptions are:

* builds run one at a time and write at most ``MAX_RECORDS`` records, only
  inside the build and in increasing start word, with ``record_write_pinned``
  set for pinned and quiet records;
* strobes come at least the minimum strobe spacing apart, so at most one falls
  inside the depth of the proof, and ``strobe_kind`` is start, normal or
  resync;
* fairness: while ``TVALID`` is high, ``TREADY`` is low for at most 2 cycles in
  a row. The list bound of 40 cycles follows from it for 4 records.

Internal signals
================

Only the ledger harness reads inside its unit. These references sit in the
block ``LEDGER INTERNALS`` of ``dsc_formal_ledger.sv``, and the conservation
assertion of ``dsc_ledger_checker`` takes the same signals through its bind:

* the accounts ``reported_flat``, ``delivered_flat``, ``flushed_bank_flat``,
  ``flushed_own_flat`` and ``backlog_flat``;
* the places ``scheduled_totals`` (build contexts) and ``exposure_remaining``;
* the bytes on their way between places: ``delivered_valid``,
  ``delivered_index``, ``delivered_bytes``, ``closed_valid``, ``closed_index``,
  ``closed_bytes``, ``moving_flat`` and ``closing_flat``.

The credit check also depends on the outcome pipeline's latency of 4 cycles to
the drop events and 5 to ``DELIVERED`` (``MATCH_LATENCY`` in the harness and in
the checker).

Not covered
===========

Every unit proof other than the FIFO and the register slice is bounded, as
above. The block as a whole has no proof.
