# Snaefell-GNSS

Snaefell-GNSS is a multi-band GNSS measurement engine in SystemVerilog for IHP SG13G2 at one
98.208 MHz core clock. Band samples are requantized, written into per-band sample rings and
correlated by 16-sample lanes under a deadline scheduler. Tracking turns each correlator dump into
a record, and a DMA engine writes the records into the rings of two isolated host partitions.

```
 band ports      per band                      shared
 ---------+   +-------+   +-------+   +--------+      +---------+     +--------+
 L1/E1 -->|-->| sn_fe |-->| sn_im |-->| sn_ring|=====>| sn_lane |====>| sn_trk |---+
 L2    -->|   | index |   | 2-bit |   | 5.3 ms |      |  x4     |dump | record |   |
 E5    -->|   | hist  |   |       |   | rings  |      +---------+     +--------+   |
 E6    -->|   | AGC   |   |       |   +--------+        ^   ^ ^                     v
 <-- gain +---+-------+   +-------+                     |   | |                 +--------+  AXI4
                                                        |   | |                 | sn_dma |<=> memory
   sn_meas:  measurement epochs, PPS, time marks -------+   | |                 +--------+
   sn_cs:    code SRAMs, LFSR pairs, secondary codes -------+ |                     ^
   sn_sched: EDF per lane, admission; sn_ctx: channel state --+                     |
   sn_reg:   AXI4-Lite pages A, B and lock, interrupts -----------------------------+
```

## Features

The following units are built and run together in `sn_top` in both builds:

- Band ingress with a 48-bit sample index per band, a 64-bit tick counter, strobe cadence
  checking, 16-bin I and Q histograms and a closed AGC loop driving the gain word.
- A 2-bit requantizer with an adaptive threshold per band.
- A sample ring per band of 1,024 words of 128 samples (2,048 for E5) with blank flags, a fixed
  eight-clock slot frame for the lanes, the writer, snapshot and register reads, and overrun and
  error flags on every read.
- Measurement epochs published ahead of the ring, PPS, and time-mark stamps to one sample.
- Two code SRAMs split between the partitions, and per lane four code generators (LFSR pairs up
  to 27 stages with short cycles, or memory codes), secondary codes up to 100 chips and CM/CL
  interleave, stepping up to eight chips per clock.
- Correlator lanes taking one 16-sample block per clock, with a 32-bit carrier NCO, BPSK, BOC(1,1),
  CBOC data and pilot and 8-level AltBOC replicas, seven taps, saturating accumulators, per-sample
  masks, code jumps, slews and measurement capture, and prefetched contexts.
- An earliest-deadline scheduler per lane with admission control, busy bits, the hold on update
  entries and the resume-from-hold rank, and a channel state store with generations, staged
  commands and commit, and ownership checks.
- A tracking processor with per-channel mailboxes, alternating partition queues, a sequenced
  datapath (multiplier, CORDIC, divider) and record formation. The loop filters are not built, so
  every update entry is null.
- A DMA engine with a dump ring per partition, 32-record queues, a token-bucket regulator, AXI
  error halt and a soft-reset fence.
- Three AXI4-Lite pages (partition A, partition B, lock) with ownership checks, interrupts, soft
  resets, a ring peek window and a code memory window, and the C header `sw/include/sn_regs.h`.

## Measured results

Each figure below names the make target that measured it.

| Quantity | Measured | Target | Make target |
|---|---|---|---|
| Lane samples per clock while a job streams | 16.00 | 16 | `make test-lane_rate` |
| Lane samples per clock over whole jobs with switches | 15.12 to 15.15 | 16 | `make test-cluster_throughput` |
| Context switch overhead per job, mean | 7.2 to 8.1 clocks | at most 16 | `make test-cluster_throughput`, `make test-lane_rate` |
| Ring read rate per lane | 16.000 samples per clock | 16 | `make test-ring_l1` |
| Tracking processor time per dump | 154 clocks | at most 400 | `make test-trk_burst` |
| Partition soft reset with a burst half sent, slow memory | 269 clocks (worst of a reset storm 463) | bound of `doc/interface/dma.rst` | `make test-dma_rings` |
| End-to-end E1 CBOC pilot and L5/E5a records, worst latency | bit-exact, 1,299 clocks (13.2 us) | bit-exact, 2.0 ms | `make test-e2e_e1_pilot_large` and the other `e2e_` tests |
| Worst slack at the slow corner, per unit | see `doc/synthesis.rst` | 0 at 10.183 ns | `make synth` |

## Known issues

These features are not built yet, or these checks are unmet. Each line gives its reason.

| Item | Reason |
|---|---|
| Tracking loops (PLL, Costas, FLL assist, loop filters, lock and C/N0 estimators, secondary-code sync, BOC ambiguity check) | Not built. Every update entry is null, also in closed loop. The loop accuracy runs of use case 3 are not built |
| Acquisition engine | Not built. The acquisition read port of the code unit is idle |
| Pulse blanker and notch filters | Not built. The requantizer stage passes samples with the blank flag clear |
| Snapshot capture, peak and snapshot rings | Not built. The ring's snapshot slot is idle |
| Rated-mix runs of both builds with allocation churn and the latency check | Not built. End-to-end tests run one or two channels |
| A/B isolation run, partition soft reset and core reset with channels in traffic at the top level | Not built at the top level. Unit tests cover the fence, the generation bump and the queue purge |
| `coverage` and `formal` targets | Not built yet |
| Slow-corner timing | Not met in fe, meas, dma, trk, sched, lane, cs and ctx (`make synth`, `doc/synthesis.rst`). The scheduler (about -46.6 ns) and the lane (about -25.7 ns) need pipelining of their slot-indexed and job-end paths |
| `make pnr` | Not run |
| Stop and free of a channel wait for its partition's whole DMA queue to drain | The DMA engine reports occupancy per partition, not per channel, so busy can last longer than needed |
| Admission at exactly 819 and 820 units | Cannot occur, because every channel costs a multiple of 16 units. The tests check 816 accepted and 832 refused |
| CM/CL interleave with generator 1 as epoch generator | Not refused by the start checks, although the lane only supports generator 0 |
| Deadline flag of a slew job | The specification does not yet say whether a late slew job flags the next dump |
| A time mark that arrives while the previous stamp waits for its record | Lost and counted as a drop |
| Mutants m17, m26, m28, m30 and m32 survive | No test catches them yet. Each row of `dv/mutants/table.csv` gives the reason, and `make mutants` reports them as known |
| Test run time | From a clean clone, `lint`, `elab` and `test` took 26 minutes and `mutants` 18 minutes on an 8-core machine that was running other jobs, against the ten-minute aim of the first three |

## Builds

| Build | Bands | Lanes | Channels | File list |
|---|---|---|---|---|
| Large | L1/E1, L2, E5 (49.104 Msps), E6 | 4 | 128 | `rtl/sn_large.f` |
| Small | L1/E1, L5/E5a | 1 | 48 | `rtl/sn_small.f` |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its file list, shared packages in `rtl/pkg/`, wrappers in `rtl/common/` |
| `dv/` | Testbenches (`dv/tb/`), reference models (`dv/model/`), generators (`dv/gen/`), test manifests (`dv/tests/`), mutants (`dv/mutants/`) |
| `doc/` | Interface specification (`interface.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`), synthesis results (`synthesis.rst`) |
| `sw/include/` | C register header `sn_regs.h` |
| `syn/` | Synthesis script and timing constraints |

## Make targets

The test command is `make ci`, which runs `lint`, `elab`, `test` and `mutants`. `.ci/run` installs
what is missing and runs it.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall`, a Verilator reset-style pass with assertions compiled out, and slang `-Wextra -Werror` on both builds, waivers in `lint/` |
| `elab` | Yosys with `read_slang` on both builds; fails on a latch, initial value, combinational loop, undriven or multiply driven net |
| `test` | Every manifest in `dv/tests/` under Verilator with assertions on and random initial state |
| `mutants` | The planted faults of `dv/mutants/table.csv`, each against its catching test |
| `synth` | Yosys synthesis and OpenSTA timing per unit on the IHP SG13G2 slow corner |
