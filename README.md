# Discus-DBA

Discus-DBA is the upstream bandwidth scheduler of one 10-gigabit-class PON port
that carries 5G fronthaul. It grants 32 fronthaul Alloc-IDs from the
distributed unit's advance reports before their data exists, in evenly spaced
pinned sub-frame grants, and shares the rest of each 125 us frame among 512
Alloc-IDs by status reports. Each frame it emits up to 1,024 allocation records
in start-word order for the framer. The RTL is Verilog-2005 for one 533 MHz
clock on ASAP7.

```
                 +-----------+        +-----------+
 APB4 ---------->| registers |------->| statistics|<---- events from every unit
                 +-----------+        +-----------+
                       | active configuration
                       v
 frame_start --->+-----------+  exact time  +-----------+
 tod ----------->| time base |<------------>|  ingest   |<---- advance reports
                 +-----------+              |           |<---- status reports, outcomes
                       | builds             +-----------+
                       v                          | report store writes
                 +-----------+   slots   +-----------+   pinned   +-----------+
                 | predictor |---------->| splitter  |----------->|  packer   |
                 +-----------+           +-----------+            +-----------+
                       ^  regrant                     gaps, list |   ^
                 +-----------+                        +-----------+  |
                 |  ledger   |<--- outcomes           |    DBA    |--+
                 +-----------+                        +-----------+
                       ^ sent records                        records |
                 +-----------+ <---------------------------------------+
                 |  emitter  |------------------------------------------> records
                 +-----------+
```

## Features

- APB4 register file with shadow and active copies of every table, switched
  atomically at the start of the build of a chosen frame.
- Exact rational radio-to-PON time conversion with equalization offsets,
  lookahead window and late-report rebinning, at one report per cycle.
- Banked report store, per-slot demand accumulation, carry to the next frame.
- Micro-TDM split with per-slot cap and burst overhead, merged into start-word
  order at one grant per cycle.
- Pinned placement with quiet windows, fixed-priority collision resolution and
  burst membership decided after cuts.
- Best-effort DBA: status demand net of grants already built, assured words,
  polls, and weighted deficit sharing in four classes with a per-Alloc-ID
  maximum, filled into the gaps around the pinned grants.
- Regrant ledger per fronthaul Alloc-ID: outcomes matched by frame and tag,
  credit capped per slot, undelivered bytes regranted within a bound, never
  the same bytes twice.
- Record emitter with double buffering, deadline, repeat of the last pinned
  schedule and the empty record.
- Error counters, per-Alloc-ID granted, used and unused words and a fronthaul
  wait histogram.

The specification is [doc/interface.rst](doc/interface.rst) and the contract
between units is [doc/microarchitecture.rst](doc/microarchitecture.rst). The
design review is [doc/design_review.rst](doc/design_review.rst). What is not
built, not run or not passing yet is listed in
[doc/known_issues.rst](doc/known_issues.rst). The C register header is
[sw/dsc_regs.h](sw/dsc_regs.h).

## Measured results

Each figure names the make target that measured it. The targets are those of
the requirements.

| figure | result | target | measured by |
|---|---|---|---|
| records against the reference model | 173,293 records of 2,000 random frames word for word, 171 commits in flight | every record | `make test-random_long` |
| fronthaul wait, default build | 100.000% of 195,356 bytes | 99.9% | `make test-fronthaul_wait` |
| fronthaul wait, small build | 100.000% of 6,411 bytes | 99.9% | `make test-fronthaul_wait_small` |
| 1,024 records, output ready half the time | 4,102 cycles after the strobe | 6,000 | `make test-record_deadline_full` |
| 512 pinned records, output ready half the time | 2,054 cycles | | `make test-record_deadline` |
| longest build | 6,115 cycles | 16,384 | `make test-record_deadline_full` |
| upstream efficiency, 32 entries split eight ways | 99.06% | 97% | `make test-upstream_efficiency` |
| upstream efficiency, small build | 99.97% | 97% | `make test-upstream_efficiency_small` |
| synthesis, default build, slow corner | 1,876 ps met with +3 ps by the layout estimate (ideal clocks: -856 ps); 321,867 cells, 73,179 registers, 117,490 um2 | 533 MHz | `make synth` |

`make lint test elab` passed with 131 test runs, 0 failed, on an 8-core
machine in 3 to 6 minutes; on 2 cores expect about four times that.
The synthesis figure is the synthesis tool's pre-layout estimate; layout,
equivalence, coverage, formal proofs and mutants have not been run (see the
known issues).

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file lists `dsc.f`, `build_default.f`, `build_small.f`, lint waivers |
| `dv/` | testbench, reference model, checkers, unit tests, RAM macro models |
| `doc/` | specification, microarchitecture, design review, known issues |
| `sw/` | C register header |
| `tools/` | everything that names the simulator and synthesis tools |

## Building and testing

```
make lint test elab
```

`make test-NAME` runs one test and `make vtest-NAME` runs it under Verilator.
The tools and their versions are in [tools/README.rst](tools/README.rst).
