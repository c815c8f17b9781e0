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
  measurement capture (one capture per epoch, flagged without phases inside a slewed span), and
  prefetched contexts.
- An earliest-deadline scheduler per lane that keeps every slot's deadline key, release word and
  released, late and stale flags in flops, evaluates all 64 slots in every clock and picks the
  winner with a comparator tree registered every second level, so every flag and decision has a
  fixed latency, and reads only the winner's record from a table, with admission control, busy
  bits, the hold on update entries and the resume-from-hold rank, and a channel state store
  with generations, staged commands and commit, loop settings staged on a running channel, and
  ownership checks.
- A tracking processor with per-channel mailboxes, alternating partition queues and a sequenced
  datapath that runs PLL or Costas discriminators with secondary-code wipe-off, FLL assist,
  second- and third-order carrier filters, first- and second-order code filters with carrier
  aiding, phase and code lock, an SNR and C/N0 estimate from the noise tap, secondary-code sync
  and the BOC ambiguity check with its hold-off, writing an update entry for every dump. After
  sync the update entry switches the lane's held secondary codes on at the right index, and the
  host can then lengthen the dump to integrate across primary periods.
- An acquisition engine with a job queue per partition, weighted deficit round robin by Doppler
  bin, a carrier mixer and integrate-and-dump resampler, a radix-2^2 single-path delay feedback
  FFT in block floating point from 1,024 to 16,384 points, bin-shifted conjugate products,
  coherent and noncoherent sums, a four-entry peak list per job, and refusal of jobs whose code
  words lie outside the partition's code region.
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
| Tracking processor time per dump, every loop enabled | 386 clocks | at most 400 | `make test-trk_burst` |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E1 pilot, against the NumPy model | code 0.00009 chip, carrier 0.25 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e1`) |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E5 AltBOC, against the NumPy model | code 0.00016 chip, carrier 0.23 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e5`) |
| FLL pull-in from a 250 Hz carrier error, E5 AltBOC, against the NumPy model from epoch 200 | pulled in, phase lock from epoch 266, code 0.00059 chip, carrier 1.57 degree rms | 0.002 chip, 2 degrees | `make test-loops_fll_e5` |
| Open and closed loop switched at random epochs, seeds rewritten on the running channel | code 0.00140 chip, carrier 1.51 degree rms | 0.002 chip, 2 degrees | `make test-loops_switch_e5` |
| Secondary-code sync for 4, 10, 20, 25 and 100 chips | synchronized, index checked on every record | sync | `make test-loops_sec_*` |
| Integration across primary periods after sync, E1 pilot, 25 epochs of 20 ms after the switch | code 0.00017 chip, carrier 0.32 degree rms | 0.002 chip, 2 degrees | `make test-loops_sec_switch_e1` |
| The same on L5 Q, 20 epochs of 20 ms | code 0.00136 chip, carrier 0.59 degree rms | 0.002 chip, 2 degrees | `make test-loops_sec_switch_l5q` |
| The same with the first switch entry lost to an open-loop epoch | code 0.00115 chip, carrier 1.07 degree rms | 0.002 chip, 2 degrees | `make test-loops_sec_switch_lost_e1` |
| The same over 100 epochs of 20 ms, E1 pilot and L5 Q | code 0.00009 and 0.00086 chip, carrier 0.18 and 0.35 degree rms | 0.002 chip, 2 degrees | `make loops-long` |
| Closed-loop records through `sn_top`, 50 epochs | E1 pilot bit-exact (small build). E5 AltBOC bit-exact (large build), rerun after the FLL, phase-lock and C/N0 changes, and 20 epochs bit-exact with the secondary-code switch in the design | bit-exact | `make loops-long` (`e2e_e1_pilot_closed_long_small`, `e2e_e5_altboc_closed_long`, `e2e_e5_altboc_closed_20`) |
| C/N0 estimate at 35 dB-Hz, mean of 100 dumps | 35.57 (E1), 34.70 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_35`, `make test-loops_cn0_e5_35` |
| C/N0 estimate at 45 dB-Hz, mean of 100 dumps | 44.51 (E1), 45.33 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_45`, `make test-loops_cn0_e5_45` |
| Acquisition clocks per Doppler bin and per job (16,384 points, 17 bins) | 16,385 and 426,512 | 16,388 and 426,700 | `make test-acq_e1` |
| Acquisition share at weights 3:1, worst imbalance | 48 bins (unit), 48 bins (through `sn_top`) | at most 52 | `make test-acq_share`, `make test-top_acq_share` |
| Acquisition detection rate, 50 E1 CBOC trials at 48 dB-Hz | RTL 60.0%, float model 60.0% | within 5 points | `make test-acq_rate` |
| Acquisition false alarms, 20 noise-only trials at the same threshold | RTL 0, float model 0, mean peak ratio 0.69% below the model | ratio within 1% | `make test-acq_false_alarm` |
| Notch frequency word error after settling, largest and rms | 2,772 and 780 words | 8,192 and 2,048 | `make test-im_chain`, `make test-im_chain_e5` |
| Notch prompt-to-noise with a CW jammer against the jammer-free run | 2.93 against 2.41 dB (small), 1.63 against 1.34 dB (large) | loss at most 1 dB | `make test-e2e_cw_notch_small`, `make test-e2e_cw_notch_large` |
| Rated mix, large build, 7 ms with churn and backpressure | lane loads 640 units each, 466 records bit-exact, none missing, duplicated or late, worst latency 27,569 clocks (0.281 ms) | bit-exact, 2.0 ms | `make test-rated_large` |
| Rated mix, small build, 7.5 ms with churn and backpressure | lane load 768 units, 231 records bit-exact, worst latency 9,773 clocks (0.100 ms) | bit-exact, 2.0 ms | `make test-rated_small` |
| Rated mix, large build, 45 ms with churn and backpressure | lane loads 640 units each, 4,231 records bit-exact, none missing, duplicated or late, worst latency 30,537 clocks (0.311 ms), 72 minutes | bit-exact, 2.0 ms | `make rated` (`rated_long_large`) |
| Rated mix, small build, 45 ms with churn and backpressure | lane load 768 units, 1,531 records bit-exact, worst latency 0.109 ms, 32 minutes | bit-exact, 2.0 ms | `make rated` (`rated_long_small`) |
| FREE of a channel with its job, dump and record in flight, then a START on another lane | BUSY while the dump is held, then OK, the old record dropped as stale, 646 records bit-exact | specified answers, bit-exact | `make rated` (`e2e_free_in_flight_large`) |
| B's dump ring full with every channel at its shortest interval and acquisition running | drop counts equal the model's, A's records bit-exact, worst 0.325 ms | bit-exact, 2.0 ms | `make rated` (`e2e_ring_full_large`) |
| Measurement captures on common epochs, rated mix | every capture of 84 to 117 channels per epoch against the model, including 23 after reallocation, 4 after a slew and 86 on a job boundary, with PPS and two time marks | same tick on every channel | `make test-rated_large` |
| Partition soft reset in traffic with a burst half sent | 71 and 111 clocks (large), 53 and 77 clocks (small), other partition bit-exact and on time | bound of `doc/interface/dma.rst` | `make test-e2e_soft_reset_large`, `make test-e2e_soft_reset_small` |
| Commits around the epoch-start prefetch, 8 per partition | 15 applied, 1 answered late, every raced record bit-exact | specified answers | `make test-e2e_commit_race_large` |
| Partition soft reset while 34 of B's aligned dumps wait in the tracking mailboxes | 61 clocks, every START after it answered OK, 423 records bit-exact | bound of `doc/interface/dma.rst` | `make rated` (`e2e_reset_waiting_large`) |
| A/B isolation: B churns, slews, floods acquisition and has its ring halted | A's 24 records bit-exact and on time, B's freed channel released 18 clocks after FREE | bit-exact, 2.0 ms | `make test-e2e_isolation_large` |
| Admission at the reachable boundary | 816 units accepted, 832 refused | 819 accepted, 820 refused | `make test-e2e_admission_large`, `make test-sched_admission` |
| Release of a freed channel under a halted ring, unit | 1 clock | at most 2 | `make test-dma_release` |
| Snapshot captured through `sn_top`, acquired, peak record against the job model and the truth | delay 1,361 (truth 1,360.996), bin 1 (truth 1.2) | half a sample, one bin | `make test-top_acq_large`, `make test-top_acq_small` |
| Dump order through the tracking mailbox, two lanes and four channels | proved to depth 30 | proof | `make formal` |
| Partition isolation at the register pages, two lanes and four channels | proved to depth 24 for each partition, a write of the other partition covered | proof | `make formal` |
| Mutants, 61 rows | 55 killed, 3 proved equivalent, 2 waived, 1 known survivor | every row killed or proved equivalent | `make mutants` |
| Cells and worst slack at the slow corner, per unit | see `doc/synthesis.rst` | 0 at 10.183 ns | `make synth` |
| Whole large-build `sn_top`, RTL before the latest changes | 2,562,163 cells, 60.626 mm², 134 SRAM macros, worst slack -71.619 ns on the reset net; -20.017 ns from any other register, in a lane's fetch stage | 0 at 10.183 ns | `make synth-top` |

## Known issues

These features are not built yet, or these checks are unmet. Each line gives its reason.

| Item | Reason |
|---|---|
| Slow-corner timing and cell budgets | `sn_lane` is 277,605 cells against 200,000 and -10.596 ns with sizing skipped, most of it the unbuffered fanout of the fetch unit's fill-state flag. The best of its three latest runs was 274,834 cells and -3.971 ns after sizing, on an earlier version of the same fetch and phase stage (`make synth-lane`). `sn_cs` is 284,637 cells against 240,000 and misses by 0.197 ns on the path from the lane's start bit into a generator's wrap-distance flag, with register paths at +0.018 ns (`make synth-cs`). A rework of its window events passed every code unit and cluster test but was not merged, because its full-size run did not finish and smaller runs showed it about 4% larger. `sn_ctx` was restructured with registered one-hot channel decodes and AND-OR reads in place of indexed multiplexers, and has not been synthesized since. Its last full-size run, before that change, gave 199,759 cells and -34.308 ns with sizing skipped (`make synth-ctx`). `sn_trk` with the secondary-code switch is 147,652 cells and misses by 1.044 ns at 19 endpoints, worst on a partial product of its multiplier that ABC mapped as a ripple array, although the same multiplier met by 0.304 ns in the run before the switch was merged (`make synth-trk`). About half the cells of the lane and code unit are buffers that ABC's speed script places under the library's largest wire-load model. `sn_acq` meets by 0.009 ns before placement. See `doc/synthesis.rst` |
| Synthesis of the whole large-build `sn_top`, and `make pnr` | `make synth-top` ran once, on the RTL before the latest lane, store, tracking and secondary-code changes, and gave 2,562,163 cells, 60.626 mm² and 134 SRAM macros. Its worst slack, -71.619 ns, lies on the single synchronized-reset flop that drives every reset pin, a net that only the layout's reset tree can close, and 140,569 endpoints fail. The worst path from any other register, -20.017 ns, runs from a lane's fetch band register into its fetch buffer head, the fanout that the latest lane change registers one-hot. It has not been rerun on the current RTL. `make pnr` was not run |
| Secondary-code switch | A channel is synchronized by the tracking processor only when it starts with `sec_wait` set, because the processor stops comparing once a dump reports its codes on. A loop state that is initialized again after the switch, for example after a switch entry lost to an open-loop epoch, has no sync and no polarity, so its PLL stays two-quadrant until the channel is restarted (`loops_sec_switch_lost_e1` shows it within the accuracy bound). The store does not check the host rules of the switch (equal primary lengths, no CM/CL interleave, secondary lengths that divide `sec_length`, one period per dump until the switch). The last dump before a dump-interval command may be processed with the new gains, depending on the tracking queue. Gains for 20 ms dumps need a PLL noise bandwidth of about 5 Hz, because an update applies two epochs after its dump and 10 Hz rings. The switch is not run through `sn_top`. With the switch merged, `sn_trk` misses the slow corner (first row) |
| FLL pull-in before secondary-code sync | The FLL uses the four-quadrant error (range 1/(2T)) only when the prompt is unambiguous. Until a pilot with a secondary code is synchronized, its error is folded into a quarter cycle per dump, so such a channel pulls in from at most 1/(4T), 62.5 Hz on the 4 ms E1 pilot, and sync itself needs frequency lock first. A sync that ignores frequency error is not built. `loops_fll_e5` pulls in from 250 Hz on E5 at 1 ms |
| C/N0 estimate | The requantizer loss is removed by the `snr_scale` setting, which the host must set for its threshold. One noise value per dump spreads a 100-dump estimate by about 0.4 dB (one sigma), so the 1 dB bound does not hold for every seed |
| BOC check tap offset | The check jumps the right way only with the very-early and very-late taps at half a chip (found by reasoning and checked numerically). The specification does not state the offset |
| Closed loop through `sn_top` | The 50-epoch E1 pilot run is through the small build's top. The 50-epoch E5 AltBOC run took 104 minutes and was made before the secondary-code switch was merged, and its 20-epoch run with the switch 61 minutes, both on a loaded machine. An open-to-closed switch under traffic through `sn_top` is not built (the loop bench runs it) |
| Measurement capture after a long slew | By reasoning, an epoch that is published after a slew job has retired is never captured, so a slew longer than one measurement interval misses an epoch. The specification must define this case |
| Tracking wait at the processor's own ports | `trk_held_partition` is known. A lane that delivers a channel's dump k + 2 while dump k waits behind its partition's held record output stalls, and the other partition's dumps on that lane wait past 0.52 ms. In `sn_top` the scheduler's hold on the update entry of epoch k prevents this (`trk_held_with_hold`), which is argued from the specification and not run at the top level with a full dump queue |
| Loop bank write after busy falls | The last loop bank write of a dump can still wait in the tracking processor's registered loop port after its busy bit has fallen. After a STOP the generation is kept, so by reasoning that write could land after a new START. Not tested |
| Commit in the cycle of an epoch-start take | By reasoning, a commit for the next epoch made in the same cycle as the epoch-start take of the current one stays pending and is never applied, because it takes its target from the started epoch before the take. `ctx_commit_race` and `e2e_commit_race_large` race commits against the first epoch and the rated start only |
| Top-level runs not built or not run | The rated-mix isolation run has no churn, slews or ring halt of B (the few-channel isolation run has them). Submissions to a full acquisition queue are not made at the top level. Random churn in the rated runs never met a job, a dump and a record in flight at once, so that case is staged in `e2e_free_in_flight_large` only. The three staged rated-mix cases run under `make rated`, not in `make test` |
| Acquisition | The peak list holds the four largest cells, which can be adjacent cells of one peak, as specified. A code read error (status 3) arises only when the lock split moves under a queued job and is tested at unit level only, like a read refused by the memory window. Twenty noise trials bound the ratio bias but cannot resolve a 1% false-alarm rate, and single-trial ratios differ from the float model by up to 8%. The sharing bound at 3:1 is reached in the start-up transient. Top-level acquisition tests run with no channel tracked. Software copies the sample words out of the snapshot records before it submits a job |
| Notch prompt-to-noise without the notch | `e2e_cw_open_small` is known. Five dumps spread the noise-tap estimate by several dB, so the 1 dB bound is not resolved at the top level. The notch bounds of the specification were set after the first unit runs |
| Blanker and notch limits | The guard before a burst is at most 7 samples, so pulse edges below the threshold reach the notches. The convergence flag is also set on noise alone. Blanked samples pull the requantizer threshold down in long bursts (not tested) |
| Time marks closer than 18 clocks | Queued four deep, then lost and counted in `TM_LOST`. That the DMA engine loses none at 18 clocks is argued from its staging time, not tested at the top level |
| Scheduler detection delay | Release, late and stale are found by a scan of the record table, up to 64 clocks or more after they become true, as specified. The path where a miss read waits behind a record write is covered by an assertion only |
| DMA engine limits | Generations count modulo 256 in the per-channel release. Only one partition's acquisition reads are on the bus at a time. Each snapshot record holds one 64-byte ring word in 128 bytes |
| Admission at exactly 819 and 820 units, and the SLOTS refusal | Cannot occur, because every channel costs a multiple of 16 units. The tests check 816 accepted and 832 refused |
| Mutant m68 survives, m12 and m28 are waived | m68 moves the stale threshold by one tick and no test places a job there. m12 and m28 are waived by argument, not proved: each register is loaded before every use and otherwise drives only an AXI address or bank addresses that nothing reads. m07, m17 and m30 are proved equivalent in every mutant run (`dv/mutants/table.csv`) |
| Coverage | `make coverage` merges line and branch coverage over the suite, but it is not part of `make ci` because the instrumented builds lengthen the run, and it has not been run, so no figure against the 90% goal exists |
| Proofs | Two bounded proofs: dump order through the tracking mailbox (depth 30) and partition isolation at the register pages (depth 24). The order proof leaves out its wait bound, because no proof of that depth can reach it, and the per-dump wait bound of the tracking section is not checked anywhere. The isolation proof covers the register pages, not the channel state store's own owner check or the DMA memory windows. The deadline invariant is not proved |
| Test run time | From a clean clone on this 8-core machine, with the whole-top synthesis running beside it, `.ci/run` took 95 minutes: `lint` and `elab` about 8, `test` about 54 for 166 tests, `formal` 5 and `mutants` about 28. The store's bench alone takes up to 26 minutes to build under load, the large end-to-end build about 12, and the longest large-build simulations 10 to 15 minutes (`e2e_e1_pilot_large`, `rated_large`). This misses the ten-minute aim for `lint`, `elab` and `test` and the half-hour aim for the whole of `make ci`. Each test's build and simulation seconds are printed by the summary of `make test` |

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
| `rated` | The 45 ms rated-mix runs of both builds (not in `ci`) |
| `breakdown-<unit>` | Word-level cells per module of a unit with the hierarchy kept |
| `synth` | Yosys synthesis and OpenSTA timing per unit on the IHP SG13G2 slow corner |
| `synth-top` | The whole top of the build, each unit instance mapped in its own parallel job and the joined netlist timed as one (not in `synth`) |
