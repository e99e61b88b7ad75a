# Discus-DBA

Discus-DBA is the upstream bandwidth scheduler of a 10-gigabit-class PON
that carries 5G fronthaul on up to four upstream wavelengths. It grants 32
fronthaul Alloc-IDs from the distributed unit's advance reports before their
data exists, in evenly spaced pinned sub-frame grants, and shares the rest of
each 125 us frame among 512 Alloc-IDs by status reports. Each frame it emits
up to 1,024 allocation records for the framer, grouped by wavelength and in
start-word order within each. The RTL is Verilog-2005 for one 533 MHz clock on
ASAP7.

The current release is 1.2. It adds protection switching to release 1.1:
the block hands its live schedule to a standby PON port (type B, two OLT
ports on one splitter) when the active port's fiber fails or software
commands it. Release 1.1 added the joint scheduling of four upstream
wavelengths with the tuning time of ONUs that move between them, and 1.0
scheduled one upstream wavelength. The known issues are listed in
[doc/known_issues.rst](doc/known_issues.rst).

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
  burst membership decided after cuts, at one cycle per item plus one per item
  it displaces; gap fill at one fragment per cycle.
- Best-effort DBA: status demand net of grants already built, assured words,
  polls, and weighted deficit sharing in four classes with a per-Alloc-ID
  maximum, filled into the gaps around the pinned grants.
- Regrant ledger per fronthaul Alloc-ID: outcomes matched by frame and tag,
  credit capped per slot, undelivered bytes regranted within a bound, never
  the same bytes twice.
- Record emitter with double buffering, deadline, repeat of the last pinned
  schedule and the empty record.
- Saturating error counters and wait histogram, and per-Alloc-ID granted,
  used and unused words.
- Joint scheduling of up to four upstream wavelengths (``WAVELENGTHS``, 4 in
  the default build): one timeline per wavelength for quiet windows, pinned
  collisions, bursts, gaps and fill, and one list per frame grouped by
  wavelength in an order that rotates with the frame number, so that the
  shared record cap falls on a different wavelength each frame.
- ONU moves set by software in the ONU table and switched at a commit. The
  block charges each moving ONU's tuning time, counted at the ONU with the
  change of its equalization delay, as a blackout at the start of its new
  wavelength's frame, and refuses a commit whose tuning time cannot fit.
- Best-effort capacity, class weight sums and shares per wavelength, with the
  Alloc-IDs of a moving ONU sitting out the frame of the move.
- A load report per wavelength (pinned, best-effort and idle words, unserved
  demand) latched at every build end for software to balance the wavelengths.
- Protection switching between two PON ports. Every list carries the port it
  is for on `m_axis_rec_tdest`. Each port's fault level (`port_fault`) is
  synchronized and sampled at every strobe, and a port faulted for more than
  `HOLD_OFF` consecutive strobes while the other is not is left at the next
  build. Software can force a switch for a chosen frame, refused as late like
  a commit. A build whose start is held past the strobe of its own frame keeps
  that strobe's port and leaves the switch to the next build. Each ONU has a delay and a ranged bit per port, and an ONU whose
  delay rises at a switch or a commit sits out a blackout at the start of the
  frame, as a moving ONU does.
- Status reports and outcomes carry the port they were received on. A message
  whose port is not the port of the frame it names is dropped and counted
  before the ledger and the DBA.
- The DBA lists each best-effort Alloc-ID at most once per build, with its
  assured or poll grant and its class grants added into one item.
- APB reads take one wait state, writes none.

The specification is [doc/interface.rst](doc/interface.rst) and the contract
between units is [doc/microarchitecture.rst](doc/microarchitecture.rst). The
test plan with its cover points is [doc/test_plan.rst](doc/test_plan.rst), the
formal proofs are described in [doc/formal.rst](doc/formal.rst), and the
design review is [doc/design_review.rst](doc/design_review.rst). The C register
header is [sw/dsc_regs.h](sw/dsc_regs.h).

## Releases

| release | content |
|---|---|
| 1.0 | One upstream wavelength: the ten units, the register header, the reference model and the testbench, with the targets of the requirements measured on the default build. |
| 1.1 | Four upstream wavelengths with ONU tuning time (the four features above the protection ones). The RTL is reworked so that synthesis keeps 10% of the period free on every path, and the registers that drove the most loads are copied per group of loads. |
| 1.2 | Protection switching to a standby port, with the port on every list and message (the first two features below the wavelength ones). The fixes of the release 1.1 code review: one DBA list item per Alloc-ID, which brings the four-wavelength efficiency to its target, a registered APB read, the largest files split by job, and cuts to the work of CI. |

## Measured results

Each figure names the make target that measured it. The targets are those of
the requirements.

| figure | result | target | measured by |
|---|---|---|---|
| records against the reference model, four-wavelength default build | 200,068 records of 2,000 random frames word for word, 237 commits in flight, 1,925 ONU moves, 378 tuning gaps checked at the ONU | every record | `make test-wavelength_random_moves_long SIM_TIMEOUT=6900` |
| records against the reference model, default build with protection switching | 174,971 records of 2,006 lists over 2,000 random frames word for word, with 174 switches, 115 fiber cuts, 88 fault pulses, 289 forced commands (27 refused as late), 237 commits in flight and 1,048 ONU moves | every record | `make test-protect_random_long SIM_TIMEOUT=8400` |
| radio slot boundary after one full period of the ratio | on the model's word | exact | `make test-radio_slot_boundary` |
| fronthaul wait, ONUs spread over four wavelengths, none moving | 100.000% of 195,819 bytes | 99.9% | `make test-wavelength_wait` |
| fronthaul wait, every ONU on one wavelength | 100.000% of 197,243 bytes | 99.9% | `make test-fronthaul_wait` |
| fronthaul wait, small four-wavelength build | 100.000% of 5,888 bytes | 99.9% | `make test-wavelength_wait_small4` |
| fronthaul wait, small build (one wavelength) | 100.000% of 6,632 bytes | 99.9% | `make test-fronthaul_wait_small` |
| switch latency, automatic | first list on the new port for the strobe after the one that decides, 1 frame after the decision and 4 after the fault began with `HOLD_OFF` 2 | the build of frame n + 1 after a decision at strobe n | `make test-protect_traffic_automatic` |
| switch latency, forced | command written in frame n for S = n + 2, first list on the new port for the strobe of S, 2 frames after the command | the build of S, for a command written by frame S - 2 | `make test-protect_traffic_forced` |
| fronthaul wait from S + L after a forced switch to larger delays, small build, data in the last 2,000 words of each frame, every delay 2,000 to 3,000 words higher | 96.064% to 100.000% of about 1.1 M bytes on seeds 1 to 6 (98.885% on seed 1); missed, see the known issues | 99.9% | `make test-protect_wait_load_small SEED=n` |
| the same, small four-wavelength build | the figures of the small build, seed by seed; missed | 99.9% | `make test-protect_wait_load_small4 SEED=n` |
| fronthaul wait from S + L after a forced switch to larger delays, default build | 91.818% to 93.599% of about 39,000 bytes with the data anywhere in the frame on seeds 1 to 4, and 94.790% to 99.135% of about 96,000 bytes with the data in the last 2,000 words on seeds 1 to 6; missed, see the known issues | 99.9% | `make test-protect_traffic_forced SEED=n`, `make test-protect_wait_load SEED=n` |
| fronthaul wait from S + L after an automatic switch to larger delays, default build | 88.333% to 91.973% with the data anywhere in the frame and 93.267% to 96.708% with the data in the last 2,000 words, each on seeds 1 to 4; missed, see the known issues | 99.9% | `make test-protect_traffic_automatic SEED=n`, `make test-protect_wait_load_automatic` |
| fronthaul wait from S + L after a forced switch, no delay rising | 100.000% on seeds 1 to 4 of each run: both loads on the default build, and the load with the data in the last 2,000 words on the small build | 99.9% | `make test-protect_traffic_no_rise SEED=n`, `make test-protect_wait_load_no_rise test-protect_wait_load_no_rise_small` |
| fronthaul wait from S + L after a switch, small build, light load of about 1,300 bytes | 100.000% on seeds 1 to 4 after the automatic switch; 100.000% on seeds 1, 2 and 4 and 94.956% on seed 3 after the forced one, so missed on seed 3 | 99.9% | `make test-protect_traffic_automatic_small SEED=n`, `make test-protect_traffic_forced_small SEED=n` |
| switch to a port with larger delays, last burst of S - 1 at word 38,870 of 38,880 | blackout to word 3,990 of S, no two bursts of the ONU overlapping at the ONU | no overlap | `make test-protect_larger_delays` |
| 1,024 records on four wavelengths, output ready half the time | 4,102 cycles after the strobe | 6,000 | `make test-wavelength_deadline` |
| longest build, four wavelengths, every pinned item colliding, 1,024 records | 6,256 cycles | 16,384 (`BUILD_BOUND`) | `make test-wavelength_build` |
| longest build, every ONU on one wavelength, every pinned item colliding, 1,024 records | 7,585 cycles | 16,384 (`BUILD_BOUND`) | `make test-worst_case_build` |
| 1,024 records on one wavelength, output ready half the time | 4,102 cycles after the strobe | 6,000 | `make test-record_deadline_full` |
| upstream efficiency, 32 entries split eight ways, ONUs spread over four wavelengths, 8 assured words per best-effort Alloc-ID | 99.95% in the worst frame (99.90% on its worst wavelength), no frame at `MAX_RECORDS` | 97% | `make test-wavelength_efficiency` |
| upstream efficiency, as above with no assured words | 99.94% (99.89% on its worst wavelength), no frame at `MAX_RECORDS` | 97% | `make test-wavelength_efficiency_unassured` |
| upstream efficiency, every ONU on one wavelength | 99.37% | 97% | `make test-upstream_efficiency` |
| upstream efficiency, small build, output ready 70% and 50% of the time | 99.93% and 99.93% | 97% | `make test-upstream_efficiency_small test-upstream_efficiency_small_half` |
| ledger event queue, 512 pinned records per list, framer always ready | peak 2 of 17 entries (queue and head) | no event lost | `make test-ledger_queue_peak` |
| synthesis, default build (four wavelengths, protection switching), slow corner | met with 200 ps free by the layout estimate, against the 187 ps (10% of the period) that synthesis keeps free on every path; about 528 ps for a build for speed; -123.4 ps with ideal clocks, before layout buffers the nets, in the partial products of the time base's wide multipliers; 458,914 cells, 108,430 registers, 141,225 um2 | 1,876 ps, no path within 10% of it | `make synth` |
| synthesis of every unit alone, default parameters, slow corner | slack by the layout estimate (187 ps kept free), slack with ideal clocks and cells: registers 201 ps (+149.7 ps from the port `switch_frame`), 141,868; time base 188 ps (+72.5 ps), 28,899; ingest 344 ps (+244.1 ps), 4,356; predictor 206 ps (+98.0 ps), 31,583 (release 1.1, unchanged); ledger 190 ps (-62.8 ps from the port `build_start`), 133,863; splitter 194 ps (+148.9 ps), 18,331 (release 1.1, unchanged); packer 252 ps (+78.4 ps), 63,157; DBA 205 ps (+46.1 ps), 20,624; emitter 480 ps (+370.2 ps), 6,374; statistics 197 ps (+135.4 ps), 16,001 | 1,876 ps, no path within 10% of it | `make synth-dsc_regs` and the like |
| layout, small four-wavelength build whole | WC setup +143.5 ps, hold +36.8 ps; BC setup +469.1 ps, hold +15.0 ps; 188,708 cells and 82 RAM macros, 62,522 um2 with the macros, die 452.5 um square, 199,526 nets, 0 unrouted, 0 DRC; routed netlist equivalent to the RTL | no negative slack, every net routed, no DRC, equivalent | `make pnr-small4` |
| layout, `dsc_predictor` alone, default parameters | WC setup +96.4 ps, hold +47.0 ps; BC setup +509.7 ps, hold +16.6 ps; 47,474 cells and 46 RAM macros, 33,038 um2 with the macros, die 328.9 um square, 52,653 nets, 0 unrouted, 0 DRC; routed netlist equivalent to the RTL (release 1.1, unit unchanged since) | the same | `make pnr-dsc_predictor` |
| layout, `dsc_ledger` alone, default parameters | WC setup +206.1 ps, hold +45.7 ps; BC setup +800.7 ps, hold +13.8 ps; 171,828 cells and 48 RAM macros, 36,481 um2 with the macros, die 335.8 um square, 180,481 nets, 0 unrouted, 0 DRC; routed netlist equivalent to the RTL | the same | `make pnr-dsc_ledger` |
| layout, `dsc_splitter` alone, default parameters | WC setup +370.5 ps, hold +33.5 ps; BC setup +879.9 ps, hold +15.6 ps; 23,564 cells and 4 RAM macros, 4,179 um2 with the macros, die 115.9 um square, 26,533 nets, 0 unrouted, 0 DRC; routed netlist equivalent to the RTL (release 1.1, unit unchanged since) | the same | `make pnr-dsc_splitter` |
| layout, `dsc_packer` alone, default parameters | WC setup +104.7 ps, hold +57.1 ps; BC setup +769.8 ps, hold +14.1 ps; 77,126 cells and 10 RAM macros, 13,261 um2 with the macros, die 204.5 um square, 82,208 nets, 0 unrouted, 0 DRC; routed netlist equivalent to the RTL | the same | `make pnr-dsc_packer` |
| gate level, synthesized small four-wavelength build | `protect_random_small4` passes on seed 1, 60 frames with 3 fiber cuts and 7 switches, 66 lists matched against the model; every control output known after reset from X | pass | `make gls` |
| gate level, synthesized small build | `fronthaul_path_small` passes, 12 lists matched against the model; every control output known after reset from X | pass | `make gls-small` |
| line and branch coverage of the unit tests and the small builds under Verilator (some random and wait tests shorter, see the test plan); cover points counted from the simulator runs of `make test` on every build | 99.7% of lines (6,455 of 6,474), 99.3% of branches (2,586 of 2,605); 108 of 108 cover points hit in 355 runs | 90%, every cover point | `make test coverage` (in `.ci/run`) |
| formal proofs | 11 of 11 pass: FIFO, register slice, emitter TDEST (the port of each list's strobe, held to its last beat) and ingest port check proved; packer, emitter order and progress, and ledger bounded (depths 8 to 23); every cover of the two port proofs reached | proved or bounded with depth | `make formal` |
| mutants m01 to m30 | 26 killed, 2 proved equivalent, 2 waived | every survivor killed, proved or waived (at most 2) | `make mutants mutant-proofs` |
| mutants m31 to m42, lines changed for the wavelengths | 9 of 12 killed, 3 proved equivalent | every survivor killed or proved | `make mutants mutant-proofs` |
| mutants m43 to m54, lines written for protection switching | 12 of 12 killed | every survivor killed or proved | `make mutants` |
| mutants m55 to m62, lines of the review fixes beside protection switching | 6 of 8 killed, 2 proved equivalent | every survivor killed or proved | `make mutants mutant-proofs` |

The timing weaknesses of synthesis are listed in the known issues. A layout
of the whole default build takes too long here, so layout, equivalence and
gate-level simulation run on the small four-wavelength build whole (8 ONUs,
1 fronthaul Alloc-ID, 1 split, lookahead 2, 4 wavelengths), and the
predictor, ledger, splitter and packer, which that build shrinks most, are
laid out alone at default parameters. All layouts take the same config and
constraints.

`.ci/run` runs `make lint test elab` and then `coverage`, and beside them
`formal` and then `mutants mutant-proofs`, and prints each one's result,
minutes and CPU-minutes (user and system time of its make and every process
it waited for), with the lines that name a failure ahead of the logs. Line
and branch coverage is measured under Verilator on the unit tests and the
small builds, and the cover points are counted from the simulator runs of
`make test` on every build (the test plan's "Coverage runs" says which run
measures what). The figures below were taken with `.ci/run` from a clean
clone with an empty HOME, on an otherwise idle 8-core machine, one run at a
time.

| run | lint, test and elab | coverage | formal | mutants and proofs | total | aim |
|---|---|---|---|---|---|---|
| 8 cores | 21 min, 131 CPU-min; 349 passed, 6 known failures | 21 min, 143 CPU-min; 99.7% of lines (6,455 of 6,474), 99.3% of branches (2,586 of 2,605), 108 of 108 cover points in 355 runs | 6 min, 4 CPU-min | 6 min, 20 CPU-min; 53 of 62 killed, 7 proved, 2 waived | 41 min, 298 CPU-min | about 20 min |
| 2 cores (`taskset -c 0,1`, `nproc` 2) | 72 min, 127 CPU-min; the same results | 69 min, 137 CPU-min; the same results | 6 min, 4 CPU-min | 12 min, 13 CPU-min; the same results | 141 min, 281 CPU-min; over CI's cut-off of 120 min | under 90 min |

A full disk makes the Verilator builds and the simulator runs fail without
saying why, so `.ci/run` prints the free space of the build folder's file
system at its start and end, and stops at once with a FAIL line when less
than 12 GB is free. Each mutant row removes its copy's model cache and trims
its long test logs once its verdict is known, a passed mutant proof removes
its source copies and solver folders, and each coverage model keeps only its
linked binary. We measured the peaks below in a build folder of its own on
four jobs of a shared 8-core machine, sampling `du -s` of the folder every
30 s for coverage, 10 s for the proofs and 2 s for the mutants.

| target | peak | left at the end |
|---|---|---|
| `make mutants MUTANT_JOBS=4` | 2.7 GB, while three killed tests write logs of 0.5 to 1.6 GB | 0.24 GB |
| `make mutant-proofs MUTANT_JOBS=4` | 0.1 GB | 1 MB |
| `make -j4 coverage` | 1.4 GB, while the models compile | 0.7 GB, of which 0.23 GB models and 0.43 GB compiler cache |

A whole `.ci/run` of an earlier tree from a clean clone on 8 cores peaked at
5.1 GB in its build folder (`du -s` every 20 s), and left 3.9 GB at its end.
The run of the present tree left about 4 GB; its peak was not sampled.

## Layout

| folder | content |
|---|---|
| `rtl/` | RTL, file lists `dsc.f`, `build_default.f`, `build_small.f`, `build_small4.f`, lint waivers |
| `dv/` | testbench, reference model, checkers, unit tests, formal harnesses, mutant table, coverage exclusions, RAM macro models |
| `doc/` | specification, microarchitecture, test plan, formal proofs, design review, known issues |
| `syn/` | constraints, layout config, layout hooks and the layout check |
| `sw/` | C register header |
| `tools/` | everything that names the simulator, synthesis, layout and equivalence tools |

## Building and testing

```
make lint test elab coverage formal mutants mutant-proofs
```

This is what CI runs (`.ci/run`). `make test-NAME` runs one test in the
simulator and `make vtest-NAME` runs it under Verilator. `make synth`, `make
pnr` and `make gls` form the release flow outside CI. The tools, their
versions and which one runs each step are in
[tools/README.rst](tools/README.rst).
