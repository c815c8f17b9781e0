# Snaefell-GNSS

Snaefell-GNSS is a multi-band GNSS measurement engine in SystemVerilog for IHP SG13G2 at one
98.208 MHz core clock. Band samples are cleaned of pulses and narrowband jammers, requantized,
written into per-band sample rings and correlated by 16-sample lanes under a deadline scheduler.
The tracking processor closes the carrier and code loops on every dump and turns it into a record,
and a DMA engine writes the records into the rings of two isolated host partitions. An FFT
acquisition engine searches code and Doppler on snapshots that the DMA engine captures.

```
 band ports      per band                      shared
 ---------+   +-------+   +-------+   +--------+      +---------+     +--------+
 L1/E1 -->|-->| sn_fe |-->| sn_im |-->| sn_ring|=====>| sn_lane |====>| sn_trk |---+
 L2    -->|   | index |   | blank |   | 5.3 ms |      |  x4     |dump | loops  |   |
 E5    -->|   | hist  |   | notch |   | rings  |      +---------+     | record |   |
 E6    -->|   | AGC   |   | 2-bit |   +--------+        ^   ^ ^       +--------+   v
 <-- gain +---+-------+   +-------+        | snapshot   |   | |                 +--------+  AXI4
                                           +------------|---|-|---------------->| sn_dma |<=> memory
                                                        |   | |                 |        |<---+
   sn_meas:  measurement epochs, PPS, time marks -------+   | |                 +--------+    |
   sn_cs:    code SRAMs, LFSR pairs, secondary codes -------+ |                      ^
   sn_sched: EDF per lane, admission; sn_ctx: channel state --+                      |
   sn_reg:   AXI4-Lite pages A, B and lock, interrupts ------------------------------+    |
   sn_acq:   resampler, FFT, Doppler bins, peaks; snapshot reads and peak records ----------+
```

## Features

The following units are built and run together in `sn_top` in both builds:

- Band ingress with a 48-bit sample index per band, a 64-bit tick counter, strobe cadence
  checking, 16-bin I and Q histograms and a closed AGC loop driving the gain word.
- Per band, a pulse blanker with guard before and after each burst and a blanked-sample count,
  two adaptive complex notch filters (sign-LMS, readable frequency word and convergence flag), and
  a 2-bit requantizer with an adaptive threshold. Blank flags reach the ring and the lane masks.
- A sample ring per band of 1,024 words of 128 samples (2,048 for E5) with blank flags, a fixed
  eight-clock slot frame for the lanes, the writer, snapshot and register reads, and overrun and
  error flags on every read.
- Measurement epochs published ahead of the ring, PPS, and time-mark stamps to one sample with a
  four-stamp queue and a lost-stamp count.
- Two code SRAMs split between the partitions, and per lane four code generators (LFSR pairs up
  to 27 stages with short cycles, or memory codes), secondary codes up to 100 chips and CM/CL
  interleave, stepping up to eight chips per clock.
- Correlator lanes taking one 16-sample block per clock, with a 32-bit carrier NCO, BPSK, BOC(1,1),
  CBOC data and pilot and 8-level AltBOC replicas summed by replica weight class without
  multipliers, seven taps, saturating accumulators, per-sample masks, code jumps, slews and
  measurement capture, and prefetched contexts.
- An earliest-deadline scheduler per lane over narrow deadline keys with a record table,
  admission control, busy bits, the hold on update entries and the resume-from-hold rank, and a
  channel state store with generations, staged commands and commit, and ownership checks.
- A tracking processor with per-channel mailboxes, alternating partition queues and a sequenced
  datapath that runs PLL or Costas discriminators with secondary-code wipe-off, FLL assist,
  second- and third-order carrier filters, first- and second-order code filters with carrier
  aiding, phase and code lock, an SNR and C/N0 estimate from the noise tap, secondary-code sync
  and the BOC ambiguity check with its hold-off, writing an update entry for every dump.
- An acquisition engine with a job queue per partition, weighted deficit round robin by Doppler
  bin, a carrier mixer and integrate-and-dump resampler, a radix-2^2 single-path delay feedback
  FFT in block floating point from 1,024 to 16,384 points, bin-shifted conjugate products,
  coherent and noncoherent sums and a four-entry peak list per job.
- A DMA engine with dump, peak and snapshot rings per partition, 32-record queues, token buckets
  per class and partition with dumps served first, snapshot capture from the ring, a
  window-checked read engine for acquisition, per-channel release of stale records, AXI error halt
  and a soft-reset fence.
- Three AXI4-Lite pages (partition A, partition B, lock) with ownership checks, interrupts, soft
  resets, a ring peek window and a code memory window, and the C header `sw/include/sn_regs.h`.

## Measured results

Each figure below names the make target that measured it.

| Quantity | Measured | Target | Make target |
|---|---|---|---|
| Lane samples per clock while a job streams | 16.00 | 16 | `make test-lane_rate` |
| Context switch overhead per job at the rated job length, mean | 8.13 clocks | at most 16 | `make test-lane_rate` |
| Ring read rate per lane | 16.000 samples per clock | 16 | `make test-ring_l1` |
| Tracking processor time per dump, every loop enabled | 348 clocks | at most 400 | `make test-trk_burst` |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E1 pilot, against the NumPy model | code 0.00009 chip, carrier 0.25 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e1`) |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E5 AltBOC, against the NumPy model | code 0.00016 chip, carrier 0.23 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e5`) |
| Closed-loop E5 AltBOC records through `sn_top`, 50 epochs | bit-exact | bit-exact | `make loops-long` (`e2e_e5_altboc_closed_long`) |
| C/N0 estimate at 35 dB-Hz, mean of 100 dumps | 35.02 (E1), 34.15 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_35`, `make test-loops_cn0_e5_35` |
| C/N0 estimate at 45 dB-Hz, mean of 100 dumps | 43.96 (E1), 44.78 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_45`, `make test-loops_cn0_e5_45` |
| Acquisition clocks per Doppler bin and per job (16,384 points, 17 bins) | 16,385 and 426,512 | 16,388 and 426,700 | `make test-acq_e1` |
| Acquisition share at weights 3:1, worst imbalance | 48 bins | at most 52 | `make test-acq_share` |
| Acquisition detection rate, 50 E1 CBOC trials at 48 dB-Hz | RTL 66.0%, float model 60.0% | within 5 points | `make test-acq_rate` |
| Notch frequency word error after settling, largest and rms | 2,772 and 780 words | 8,192 and 2,048 | `make test-im_chain`, `make test-im_chain_e5` |
| Notch prompt-to-noise with a CW jammer against the jammer-free run | 2.93 against 2.41 dB (small), 1.63 against 1.34 dB (large) | loss at most 1 dB | `make test-e2e_cw_notch_small`, `make test-e2e_cw_notch_large` |
| Partition soft reset with a burst half sent, slow memory | 457 clocks (worst of a reset storm 448) | bound of `doc/interface/dma.rst` | `make test-dma_rings` |
| Release of a freed channel under a halted ring | 1 clock | at most 2 | `make test-dma_release` |
| Snapshot captured through `sn_top`, acquired, peak record against the job model and the truth | delay 1,361 (truth 1,360.996), bin 1 (truth 1.2) | half a sample, one bin | `make test-top_acq_large`, `make test-top_acq_small` |
| End-to-end E1 CBOC pilot and L5/E5a records, worst latency | bit-exact, 1,363 clocks (13.9 us) | bit-exact, 2.0 ms | `make test-e2e_e1_pilot_large` and the other `e2e_` tests |
| Dump order through the tracking mailbox, two lanes and four channels | proved to depth 30 | proof | `make formal` |
| Worst slack at the slow corner, per unit | see `doc/synthesis.rst` | 0 at 10.183 ns | `make synth` |

## Known issues

These features are not built yet, or these checks are unmet. Each line gives its reason.

| Item | Reason |
|---|---|
| Rated-mix runs of both builds with allocation churn, the A/B isolation run, core and partition soft reset with channels in traffic, admission, command races and lock reassignment through `sn_top` | Not built. A generalized end-to-end bench was written, but its Verilator build at the project's flags did not finish within 60 minutes, so it was not committed. Unit tests cover admission, the commit race, the fence, the generation bump and the queue purge |
| Measurement capture across the rated mix (use case 5) at the top level | Not built. By reasoning, an epoch that is published after a slew job has retired is never captured, so a slew longer than one measurement interval misses an epoch. The specification must define this case |
| Slow-corner timing and cell budgets | The lane and code unit were restructured (correlator without multipliers, staged job end, registered code words), but `make synth-lane` and `make synth-cs` have not been rerun on them. The scheduler is 74,340 cells against 40,000 and -0.727 ns (`make synth-sched`). The store is not restructured and not synthesized at full size. `sn_trk` with the loops is 140,281 cells and -70.190 ns, from the unbuffered lane select of the mailbox writer (sizing skipped). `sn_dma` was -52.189 ns from one unsized 1,024-flop enable before its last fixes, which were not timed. `sn_acq` meets by 0.013 ns before placement. See `doc/synthesis.rst` |
| Synthesis of the whole large-build `sn_top`, and `make pnr` | Not run |
| FLL pull-in from a 250 Hz carrier error | Not met (`loops_fll_e5`, known). The specified FLL discriminator folds into a half turn, so its range is 1/(4T), 250 Hz at a 1 ms dump |
| Phase lock after FLL pull-in | Not reached in `loops_fll150_e5` (known). The phase error is applied only in phase lock, so a loop whose phase sits away from the lock point can stay frequency-locked |
| Loop seeds on a running channel | Configuration writes to a running channel are refused with STATE, so the seeds cannot be rewritten before a switch to closed loop as the tracking section describes (`loops_switch_e5`, known) |
| C/N0 at 45 dB-Hz on the E1 pilot | 43.96 dB-Hz, 1.04 dB low (`loops_cn0_e1_45`, known). The NumPy model reads 44.08 dB-Hz on the same samples |
| BOC check tap offset | The check jumps the right way only with the very-early and very-late taps at half a chip (found by reasoning and checked numerically). The specification does not state the offset |
| Secondary-code sync | Tested on the 25-chip code only. After sync the lane still integrates one primary period per dump, and full AltBOC must start in step with its secondary codes |
| Closed loop through `sn_top` | A switch under traffic is not built, and the 50-epoch E1 pilot run (`e2e_e1_pilot_closed_long`) was not run because it takes hours in Verilator. The top-level and loop-bench runs agree through the fixed-point model, not sample for sample |
| Acquisition detection rate (use case 4) | 66.0% against the float model's 60.0% over 50 trials (`acq_rate`, known). The shift by 4 of the noncoherent value biases the noise sum low. No test measures the false-alarm rate |
| Acquisition peaks and errors | The four peaks have no neighbour exclusion. A job's code address is not checked against the partition's code region at submission, so a job can correlate against the other partition's code words, and a code read outside the SRAM gives a zero replica without an error in the record. Soft reset is tested in two of the engine's states |
| Acquisition through `sn_top` | Tested with one partition-A job on an idle engine (`top_acq_large`, `top_acq_small`). Sharing, soft reset and window refusal are tested at unit level only. The engine reads a contiguous sample buffer, so software copies the sample words out of the snapshot records before it submits a job |
| Notch prompt-to-noise without the notch | `e2e_cw_open_small` is known. Five dumps spread the noise-tap estimate by several dB, so the 1 dB bound is not resolved at the top level. The notch bounds of the specification were set after the first unit runs |
| Blanker and notch limits | The guard before a burst is at most 7 samples, so pulse edges below the threshold reach the notches. The convergence flag is also set on noise alone. Blanked samples pull the requantizer threshold down in long bursts (not tested) |
| Time marks closer than 18 clocks | Queued four deep, then lost and counted in `TM_LOST`. That the DMA engine loses none at 18 clocks is argued from its staging time, not tested at the top level |
| Snapshot capture and release under a halted ring at the top level | Not built. Covered at unit level by `dma_capture` and `dma_release` |
| DMA engine limits | Generations count modulo 256 in the per-channel release. Only one partition's acquisition reads are on the bus at a time. Each snapshot record holds one 64-byte ring word in 128 bytes |
| Admission at exactly 819 and 820 units, and the SLOTS refusal | Cannot occur, because every channel costs a multiple of 16 units. The tests check 816 accepted and 832 refused |
| Mutants m17, m28, m30, m32, m65 and m67 survive | m30 is shown equivalent by a Yosys equivalence check, m17, m28, m32 and m67 are unreachable or equivalent by reasoning, and m65 needs a power-up value that the suite's fixed seed does not give (`dv/mutants/table.csv`). Both waivers are taken by m07 and m12, so they stay listed as known. The scheduler rows m25 to m27 left the table because their lines are gone, and m65 to m67 were drawn in their place |
| Coverage | `make coverage` merges line and branch coverage over the suite, but it is not part of `make ci` because the instrumented builds lengthen the run, and its figure against the 90% goal has not been measured |
| Proofs | One bounded proof (dump order through the tracking mailbox). Deadline and partition isolation invariants are not proved. An unbounded proof of the mailbox did not converge in 10 minutes |
| Lane reference model | Reads `dump_periods` as 16 bits where the specification gives bits 11:0 |
| Test run time | From a clean clone on an 8-core machine, `lint` and `elab` took 3 minutes and `test` 29 minutes for 131 of the 133 tests, while the build of the two small tracking tests (one 7.7 MB C++ function at `-O1`) was still running after 20 minutes. Those two are now built at `-O0` in under a minute and started first. `mutants` took 18 minutes for 42 rows with other jobs running, and `formal` under a minute. This misses the ten-minute and half-hour aims, because the top-level benches take 3 to 15 minutes each to build |

## Builds

| Build | Bands | Lanes | Channels | File list |
|---|---|---|---|---|
| Large | L1/E1, L2, E5 (49.104 Msps), E6 | 4 | 128 | `rtl/sn_large.f` |
| Small | L1/E1, L5/E5a | 1 | 48 | `rtl/sn_small.f` |

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | One folder per unit with its file list, shared packages in `rtl/pkg/`, wrappers in `rtl/common/` |
| `dv/` | Testbenches (`dv/tb/`), reference models (`dv/model/`), generators (`dv/gen/`), test manifests (`dv/tests/`, long runs in `dv/tests/long/`), proofs (`dv/formal/`), coverage report (`dv/coverage/`), mutants (`dv/mutants/`) |
| `doc/` | Interface specification (`interface.rst`), design review (`design_review.rst`), test plan (`test_plan.rst`), synthesis results (`synthesis.rst`) |
| `sw/include/` | C register header `sn_regs.h` |
| `syn/` | Synthesis script and timing constraints |

## Make targets

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal` and `mutants`.
`.ci/run` installs what is missing and runs it.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall`, a Verilator reset-style pass with assertions compiled out, and slang `-Wextra -Werror` on both builds, waivers in `lint/` |
| `elab` | Yosys with `read_slang` on both builds; fails on a latch, initial value, combinational loop, undriven or multiply driven net |
| `test` | Every manifest in `dv/tests/` under Verilator with assertions on and random initial state |
| `formal` | SymbiYosys proofs of `dv/formal/` at two lanes and four channels |
| `mutants` | The planted faults of `dv/mutants/table.csv`, each against its catching test |
| `coverage` | The suite with line and branch coverage, merged and reported for the RTL against 90% (not in `ci`) |
| `loops-long` | The 1,000-epoch loop accuracy runs and the long closed-loop runs through `sn_top` (not in `ci`) |
| `breakdown-<unit>` | Word-level cells per module of a unit with the hierarchy kept |
| `synth` | Yosys synthesis and OpenSTA timing per unit on the IHP SG13G2 slow corner |
