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
  with generations, staged commands and commit, loop settings staged on a running channel,
  refusal of secondary-code switch setups that the lane cannot place, and ownership checks.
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
  per class and partition with dumps served first, snapshot capture from the ring into a sample
  buffer that acquisition reads in place, with a capture record in the snapshot ring, a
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
| Tracking processor time per dump, every loop enabled | 362 clocks | at most 400 | `make test-trk_burst` |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E1 pilot, against the NumPy model | code 0.00009 chip, carrier 0.25 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e1`) |
| Loop accuracy, 1,000 epochs at 45 dB-Hz, E5 AltBOC, against the NumPy model | code 0.00016 chip, carrier 0.23 degree rms | 0.002 chip, 2 degrees | `make loops-long` (`loops_accuracy_e5`) |
| FLL pull-in from a 250 Hz carrier error, E5 AltBOC, against the NumPy model from epoch 200 | pulled in, phase lock from epoch 266, code 0.00059 chip, carrier 1.57 degree rms | 0.002 chip, 2 degrees | `make test-loops_fll_e5` |
| Open and closed loop switched at random epochs, seeds rewritten on the running channel | code 0.00140 chip, carrier 1.51 degree rms | 0.002 chip, 2 degrees | `make test-loops_switch_e5` |
| Secondary-code sync for 4, 10, 20, 25 and 100 chips | synchronized, index checked on every record | sync | `make test-loops_sec_*` |
| Integration across primary periods after sync, E1 pilot, 25 epochs of 20 ms after the switch | code 0.00017 chip, carrier 0.32 degree rms | 0.002 chip, 2 degrees | `make test-loops_sec_switch_e1` |
| The same on L5 Q, 20 epochs of 20 ms | code 0.00136 chip, carrier 0.59 degree rms | 0.002 chip, 2 degrees | `make test-loops_sec_switch_l5q` |
| The same with the first switch entry lost to an open-loop epoch, the state initialized again and synchronized again from wiped dumps | code 0.00129 chip, carrier 1.00 degree rms over 25 epochs of 20 ms, synchronized again at epoch 58 | 0.002 chip, 2 degrees | `make test-loops_sec_switch_lost_e1` |
| The same over 100 epochs of 20 ms, E1 pilot and L5 Q | code 0.00009 and 0.00086 chip, carrier 0.18 and 0.35 degree rms | 0.002 chip, 2 degrees | `make loops-long` |
| Closed-loop records through `sn_top`, 50 epochs | E1 pilot bit-exact (small build). E5 AltBOC bit-exact (large build), rerun after the FLL, phase-lock and C/N0 changes, and 20 epochs bit-exact with the secondary-code switch in the design | bit-exact | `make loops-long` (`e2e_e1_pilot_closed_long_small`, `e2e_e5_altboc_closed_long`, `e2e_e5_altboc_closed_20`) |
| Open to closed loop and back through `sn_top` under the small build's rated mix, seeds and loop settings staged on the running channel | 1,295 records of 48 channels bit-exact (A 647, B 648), channel 0 closed from epoch 2 and open again from epoch 6, worst latency 8,688 clocks (0.088 ms) | bit-exact, 2.0 ms | `make test-e2e_loop_switch_small` |
| Cold start from the acquisition's or the handover's worst-case error to phase lock, 45 dB-Hz, records bit-exact against the model | phase lock at dump 89 (E1 pilot), 85 (E1 data), 163 (L5), 200 (E6), 155 (E5a), 98 (E5 AltBOC) | 125, 125, 300, 450, 450, 200 dumps | `make test-loops_cold_e1_pilot_45`, `make test-loops_cold_e6_45`, the other four under `make loops-long` |
| The same at 35 dB-Hz | 131 (E1 pilot), 97 (E1 data), 216 (E5 AltBOC); L5, E6 and E5a known issues | 200, 200, 250 dumps | `make loops-long` (`loops_cold_*_35`) |
| C/N0 estimate at 35 dB-Hz, mean of 100 dumps | 35.57 (E1), 34.70 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_35`, `make test-loops_cn0_e5_35` |
| C/N0 estimate at 45 dB-Hz, mean of 100 dumps | 44.51 (E1), 45.33 (E5) dB-Hz | within 1 dB | `make test-loops_cn0_e1_45`, `make test-loops_cn0_e5_45` |
| Acquisition clocks per Doppler bin and per job (16,384 points, 17 bins) | 16,385 and 426,512 | 16,388 and 426,700 | `make test-acq_e1` |
| Acquisition share at weights 3:1, worst imbalance | 48 bins (unit), 48 bins (through `sn_top`) | at most 52 | `make test-acq_share`, `make test-top_acq_share` |
| Acquisition detection rate, 50 E1 CBOC trials at 48 dB-Hz | RTL 60.0%, float model 60.0% | within 5 points | `make test-acq_rate` |
| Acquisition false alarms, 20 noise-only trials at the same threshold | RTL 0, float model 0, mean peak ratio 0.69% below the model | ratio within 1% | `make test-acq_false_alarm` |
| Notch frequency word error after settling, largest and rms | 2,772 and 780 words | 8,192 and 2,048 | `make test-im_chain`, `make test-im_chain_e5` |
| Notch prompt-to-noise with a CW jammer against the jammer-free run | 2.93 against 2.41 dB (small), 1.63 against 1.34 dB (large) | loss at most 1 dB | `make test-e2e_cw_notch_small`, `make test-e2e_cw_notch_large` |
| Rated mix, large build, 7 ms with churn and backpressure | lane loads 640 units each, 466 records bit-exact, none missing, duplicated or late, worst latency 27,569 clocks (0.281 ms) | bit-exact, 2.0 ms | `make test-rated_large` |
| Rated mix, small build, 7.5 ms with churn and backpressure | lane load 768 units, 231 records bit-exact, worst latency 9,745 clocks (0.099 ms) | bit-exact, 2.0 ms | `make test-rated_small` |
| Rated mix, large build, 45 ms with churn and backpressure | lane loads 640 units each, 4,231 records bit-exact, none missing, duplicated or late, worst latency 30,537 clocks (0.311 ms), 72 minutes | bit-exact, 2.0 ms | `make rated` (`rated_long_large`) |
| Rated mix, small build, 45 ms with churn and backpressure | lane load 768 units, 1,531 records bit-exact, worst latency 0.109 ms, 32 minutes | bit-exact, 2.0 ms | `make rated` (`rated_long_small`) |
| FREE of a channel with its job, dump and record in flight, then a START on another lane | BUSY while the dump is held, then OK, the old record dropped as stale, 646 records bit-exact | specified answers, bit-exact | `make rated` (`e2e_free_in_flight_large`) |
| B's dump ring full with every channel at its shortest interval and acquisition running | drop counts equal the model's, A's records bit-exact, worst 0.325 ms | bit-exact, 2.0 ms | `make rated` (`e2e_ring_full_large`) |
| Measurement captures on common epochs, rated mix | every capture of 84 to 117 channels per epoch against the model, including 23 after reallocation, 4 after a slew and 86 on a job boundary, with PPS and two time marks | same tick on every channel | `make test-rated_large` |
| Partition soft reset in traffic with a burst half sent | 71 and 111 clocks (large), 64 and 38 clocks (small), other partition bit-exact and on time | bound of `doc/interface/dma.rst` | `make test-e2e_soft_reset_large`, `make test-e2e_soft_reset_small` |
| Commits around the epoch-start prefetch, 8 per partition | 15 applied, 1 answered late, every raced record bit-exact | specified answers | `make test-e2e_commit_race_large` |
| Partition soft reset while 34 of B's aligned dumps wait in the tracking mailboxes | 61 clocks, every START after it answered OK, 423 records bit-exact | bound of `doc/interface/dma.rst` | `make rated` (`e2e_reset_waiting_large`) |
| A/B isolation: B churns, slews, floods acquisition and has its ring halted | A's 24 records bit-exact and on time, B's freed channel released 18 clocks after FREE | bit-exact, 2.0 ms | `make test-e2e_isolation_large` |
| A/B isolation at the rated mix, small build, 5 ms: B churns, reprograms and slews channels, is refused on A's resources, submits to a full acquisition queue and fills, then halts its ring | A's 104 records bit-exact, none missing, worst latency 10,509 clocks (0.107 ms), A's event, error, late, stale, miss, drop and acquisition counters 0. Every answer to B as specified: 66 refused channel writes, 7 LATE commits, 20 decoder refusals, 347 FULL, 1 REGION and 1 SIZE refusal, ring full at 15 records, then halted | bit-exact, 2.0 ms | `make test-rated_isolation_small` |
| A/B isolation at the rated mix, large build, 8 ms, the same scenario | lane loads 640 units each, A's 428 records bit-exact, none missing, worst latency 29,226 clocks (0.298 ms), A's counters 0. Every answer to B as specified: 100 refused channel writes, 12 LATE commits, 28 decoder refusals, 557 FULL, 1 REGION and 1 SIZE refusal, ring full at 15 records, then halted | bit-exact, 2.0 ms | `make rated` (`rated_isolation_large`) |
| Admission at the reachable boundary | 816 units accepted, 832 refused | 819 accepted, 820 refused | `make test-e2e_admission_large`, `make test-sched_admission` |
| Release of a freed channel under a halted ring, unit | 1 clock | at most 2 | `make test-dma_release` |
| Snapshot captured through `sn_top` into a buffer and acquired in place, peak record against the job model and the truth | small build: delay 335 (truth 335.295), bin -2 (truth -1.7). Large build: delay 1,361 (truth 1,360.996), bin 1 (truth 1.2), measured before the buffer format and not run since | half a sample, one bin | `make test-top_acq_small`, `make test-top_acq_large` |
| Snapshot through `sn_top` to acquisition, Doppler search and a closed-loop START at the peak, E1 at 50 dB-Hz, small build | peak delay 14,602 (truth 14,601.894), bin -3 (truth -3.48), search estimate -873.5 Hz (truth -870 Hz), code error -0.027 chip, 5 search and 3 tracking records bit-exact | half a point, one bin, 25 Hz, 0.125 chip, bit-exact | `make test-top_acq_start_small` |
| Every epoch of a channel over a slew that spans two measurement epochs | 5 of 5 captured once, the two in the slewed span flagged without phases | once each | `make test-cluster_slew_epochs` |
| Commits for the next epoch beside an epoch-start take | every commit applied by the job of its target epoch, offsets -2 to +2 from the issue | specified answers | `make test-ctx_commit_next_race` |
| Secondary-code switch | A channel is synchronized by the tracking processor only when it starts with `sec_wait` set, because the processor stops comparing once a dump reports its codes on. A state initialized again after the switch synchronizes again from wiped dumps (`loops_sec_switch_lost_e1`). The store refuses a START that breaks a host rule of the switch and a commit that stages a `sec_length` that a secondary length does not divide, but it cannot see when the switch has happened, so a longer dump interval staged before it is accepted. Gains for 20 ms dumps need a PLL noise bandwidth of about 5 Hz, because an update applies two epochs after its dump and 10 Hz rings. Through `sn_top` (`e2e_e1_sec_switch_long_small`, small build) the E1 pilot channel's codes came on from epoch 32, 5 periods per dump from epoch 33, and all 35 records were bit-exact against the model (5,961 checks, 49 minutes of simulation), measured with `make long-e2e_e1_sec_switch_long_small` |
| Scheduler flags and decisions at their stated latencies, 64 slots, busy record port | every flag, job, claim and miss checked in every cycle against the bench's model, records placed at and beside the late and stale thresholds | fixed latency | `make test-sched_flags`, `make test-sched_churn` |
| One partition's held record output with dumps of both partitions on one lane, at the tracking processor's ports | A's record after 691 clocks, no lane stall | 0.52 ms | `make test-trk_held_partition` |
| Gains of the dumps around a dump-interval command, empty queue and 96 dumps queued | the last old dump takes the old gains, the first new dump the new ones | as specified | `make test-trk_settings_queue` |
| Acquisition soft reset of one partition in every part of a job | the other partition's records bit-exact, none from the reset partition | as specified | `make test-acq_reset_replica`, `-acq_reset_flush`, `-acq_reset_turn_end`, `-acq_reset_record` |
| Dump order through the tracking mailbox, two lanes and four channels | proved by induction (depth 3) with invariants over the lane registers, both RAMs and the checker; a fetch with three dumps of the channel held covered within 16 clocks | proof | `make formal` |
| Deadline of every issued job under admitted load, one lane's scheduler, four channels | B(b) + R(b)(s + 4,096) proved by induction (depth 1) for ticks below 2^50; issue time and miss report not proved (known issue) | proof | `make formal` |
| Partition isolation at the channel state store, two lanes and four channels | proved to depth 24; START lies beyond that depth and is checked by the bound checker in simulation (`ctx_isolation_sva`) | proof | `make formal` |
| Memory windows and ring isolation in the DMA engine, two lanes and four channels | reads and ring state proved to depth 16 with all traffic; dump write windows to depth 24 with dump records only (`FORMAL_LONG=1 make formal`, 15 minutes, outside `ci`) | proof | `make formal` |
| Partition isolation at the register pages, two lanes and four channels | proved to depth 24 for each partition, a write of the other partition covered | proof | `make formal` |
| Mutants, 75 rows | The 16 faults that had left the table or were drawn again are back as m84 to m99, and the fault of m41 as m100: 14 killed, m87 and m88 proved equivalent, m94 a known survivor. m71 is killed by the cycle watchdog of `ctx_soft_reset`. The other 57 rows were last run as a whole before the previous landing (killed, m07, m17 and m30 proved equivalent, m12 and m28 waived) | every row killed or proved equivalent | `make mutants`, single rows by `dv/mutants/run.sh ID` |
| Cells and worst slack at the slow corner, per unit, stock OpenROAD flow after its floorplan step | `sn_lane` 223,110 cells (143,115 without buffers, budget 200,000) +0.650 ns; `sn_fe` 93,411 cells +0.566 ns; `sn_im` 42,839 cells +0.966 ns; `sn_ring` 9,185 cells and 9 SRAM macros +0.537 ns; `sn_meas` 23,152 cells +0.476 ns; `sn_sched` 78,838 cells (37,048 without buffers, budget 40,000), 3 SRAM macros, +1.794 ns; `sn_reg` 46,314 cells +0.308 ns (run before the capture buffer registers were added); `sn_trk` 147,654 cells and 11 SRAM macros +0.614 ns; `sn_cs` 187,242 cells (161,347 without buffers, budget 240,000) and 6 SRAM macros +0.736 ns; `sn_acq` 201,059 cells and 21 SRAM macros +0.443 ns. Misses: `sn_dma` 140,919 cells and 12 SRAM macros -1.116 ns at 2 endpoints (RTL before the capture rework), `sn_ctx` 195,137 cells and 28 SRAM macros -2.669 ns at 5,138 endpoints (RTL before its registered settings port). Runs of the current `sn_dma` and `sn_ctx` were stopped unfinished in the floorplan repair (known issues) | 0 at 10.183 ns, cell budgets | `make synth-<unit>` |
| Gate level, netlists of the stock-flow runs | `sn_sched` and `sn_im`: every named control output known from the second clock after reset, started from X in Icarus; `gate_sched_flags`, `gate_sched_churn` and `gate_im_chain` pass on the netlists in Verilator | reset from X, unit tests pass | `make gate-sched`, `make gate-im` |
| Whole large-build `sn_top`, earlier scripts, RTL of an earlier round | 2,562,163 cells, 60.626 mm², 134 SRAM macros, worst slack -71.619 ns on the reset net; -20.017 ns from any other register, in a lane's fetch stage | 0 at 10.183 ns | earlier `make synth-top` (see `doc/synthesis.rst`) |

## Known issues

These features are not built yet, or these checks are unmet. Each line gives its reason.

| Item | Reason |
|---|---|
| Slow-corner timing and cell budgets | `make synth` runs the stock OpenROAD flow through its floorplan step from `syn/config.mk` and `syn/sn_top.sdc`. `sn_lane`, `sn_fe`, `sn_im`, `sn_ring`, `sn_meas`, `sn_sched`, `sn_reg`, `sn_trk` and `sn_acq` meet the slow corner there and their budgets (`sn_reg` in a run made before the capture buffer registers were added). The floorplan step removes the mapper's buffers and repairs only by sizing and swapping, so a register with hundreds of loads misses until placement buffers it. `sn_ctx` missed by 2.669 ns at 5,138 endpoints in its first run. After its settings port and late count were registered, two runs of `make synth-ctx` were stopped unfinished in the floorplan repair, the second after 70 minutes with the worst slack between -0.659 and -0.688 ns at 2,185 endpoints. Its netlist holds about 60 nets of more than 250 loads (restore slot registers, host operation fields, per-channel write decodes), which need kept register copies per group of readers. After two attempts this is listed as a known miss with that figure. `sn_cs` meets by 0.736 ns with 161,347 cells without buffers (budget 240,000) after its start, advance and fetch nets were split into kept copies per group. `sn_dma` missed by 1.116 ns at 2 endpoints before the capture rework. Its queue pointers and capture flags now have kept copies per group, and `make synth-dma` on that RTL was stopped in its floorplan repair after 40 minutes, with the worst slack at -2.410 ns and 1,117 failing endpoints, the worst in the capture engine's band register (`u_capture.g_engine[0].band_q`). In its netlist the enable that loads a ring word into the capture engine is formed from the ring's response input and the band owner and drives about 1,050 loads, so the response needs a register before that enable. After two attempts this is listed as a known miss with the figure of the finished run (-1.116 ns). `make synth-top` has not been run. In the stock flow the budget is compared with the cells less the buffers that remain (`syn/flow_report.py`) |
| Synthesis of the whole large-build `sn_top`, and `make pnr` | `make synth-top` now runs the stock flow with the larger modules kept and has not been run. Its only earlier figure is from the earlier scripts on older RTL: 2,562,163 cells, 60.626 mm² and 134 SRAM macros, with -71.619 ns on the single synchronized-reset net and -20.017 ns on the worst other path. `make pnr` (whole stock flow, `syn/flow_report.py pnr`) is ready. `make pnr-ring` was started and stopped in global routing, to free the machine for the check before landing, so no layout, DRC or hold result exists. Gate-level runs exist for the netlists of `sn_sched` and `sn_im` only, each in its own unit bench, because no netlist of `sn_top` exists. The check from X holds the inputs at zero, and a copy of the scheduler netlist with every reset tied off passes it too, so it does not show that every flop that needs a reset has one |
| Secondary-code switch | A channel is synchronized by the tracking processor only when it starts with `sec_wait` set, because the processor stops comparing once a dump reports its codes on. A loop state that is initialized again after the switch, for example after a switch entry lost to an open-loop epoch, has no sync and no polarity, so its PLL stays two-quadrant until the channel is restarted (`loops_sec_switch_lost_e1` shows it within the accuracy bound). The store does not check the host rules of the switch (equal primary lengths, no CM/CL interleave, secondary lengths that divide `sec_length`, one period per dump until the switch). The last dump before a dump-interval command may be processed with the new gains, depending on the tracking queue. Gains for 20 ms dumps need a PLL noise bandwidth of about 5 Hz, because an update applies two epochs after its dump and 10 Hz rings. Through `sn_top` the switch runs on one E1 pilot channel in `make loops-long` (`e2e_e1_sec_switch_long_small`), and it passes. With the switch merged, `sn_trk` misses the slow corner (first row) |
| Cold start at 35 dB-Hz | The host's cold start (`doc/interface/tracking.rst`, Cold Start) searches the Doppler on open-loop channels and starts the channel within 0.1/T. At 45 dB-Hz it locks E1 pilot and data, E5 AltBOC, E5a, L5 and E6 in the loop bench, and at 35 dB-Hz E1 pilot, E1 data and E5 AltBOC (`make loops-long`). At 35 dB-Hz the double-precision loops of L5 do not lock within 600 dumps and those of E6 only at dump 599 from the search's residual error, so their bench runs are known issues (`loops_cold_l5_35`, `loops_cold_e6_35`), and the E5a search misses its 0.1/T bound (`loops_cold_e5a_35`). An L5 or E5 period does not fit a transform, so these bands start from a fix on another band. The E5 AltBOC start from the E5a lobe is assumed within 0.03 chip and 10 Hz, not measured. One cold start runs through `sn_top` (`top_acq_start_small`), for E1 at 50 dB-Hz, with one dump per search channel instead of 25 and no fine search, because the wide fit alone meets the start bound at that level |
| C/N0 estimate | The requantizer loss is removed by the `snr_scale` setting, which the host must set for its threshold. One noise value per dump spreads a 100-dump estimate by about 0.4 dB (one sigma), so the 1 dB bound does not hold for every seed |
| BOC check tap offset | The check jumps the right way only with the very-early and very-late taps at half a chip (found by reasoning and checked numerically). The specification does not state the offset |
| Closed loop through `sn_top` | The 50-epoch E1 pilot run is through the small build's top. The 50-epoch E5 AltBOC run took 104 minutes and was made before the secondary-code switch was merged, and its 20-epoch run with the switch 61 minutes, both on a loaded machine. An open-to-closed switch and back runs through the small build's top under its rated mix (`e2e_loop_switch_small`) |
| Tracking wait at the processor's own ports | `trk_held_partition` passes: a dump whose mailbox entry is still occupied waits in one register per lane and partition, so the lane stays free. A second such dump of the same partition on the same lane still stalls the lane. In `sn_top` the scheduler's hold on the update entry prevents it (`trk_held_with_hold`), which is argued from the specification |
| Settings of a dump | A dump takes the gains copied by the restore of its epoch, and a restore while the channel has a dump in the processor copies nothing. The rule assumes that a lane delivers a job's dump before the channel's next job is issued, which is not checked at the top level |
| Top-level runs not built or not run | Use case 2 at the rated mix runs in the small build (`rated_isolation_small`). Its large-build run (`rated_isolation_large`) is under `make rated`, not in `make test`. The isolation runs do not check B's peak records, because their snapshots are not generated. Random churn in the rated runs never met a job, a dump and a record in flight at once, so that case is staged in `e2e_free_in_flight_large` only. The three staged rated-mix cases run under `make rated`, not in `make test`. A slew across two measurement epochs is run in the unit and cluster benches, not through `sn_top`. |
| Acquisition | The peak list holds the four largest cells, which can be adjacent cells of one peak, as specified. A code read error (status 3) arises only when the lock split moves under a queued job and is tested at unit level only, like a read refused by the memory window. Twenty noise trials bound the ratio bias but cannot resolve a 1% false-alarm rate, and single-trial ratios differ from the float model by up to 8%. The sharing bound at 3:1 is reached in the start-up transient. Top-level acquisition tests run with no channel tracked during the job (`top_acq_start_small` tracks channels after it) |
| Notch prompt-to-noise without the notch | `e2e_cw_open_small` is known. Five dumps spread the noise-tap estimate by several dB, so the 1 dB bound is not resolved at the top level. The notch bounds of the specification were set after the first unit runs |
| Blanker and notch limits | The guard before a burst is at most 7 samples, so pulse edges below the threshold reach the notches. The convergence flag is also set on noise alone. Blanked samples pull the requantizer threshold down in long bursts (not tested) |
| Time marks closer than 18 clocks | Queued four deep, then lost and counted in `TM_LOST`. That the DMA engine loses none at 18 clocks is argued from its staging time, not tested at the top level |
| Scheduler tick base | Late and stale follow a 16-bit key after the record write, which is exact while the band keeps its cadence. A START before the band's first ring word, or a strobe gap between a record write and its release, leaves them set from the key alone. Not tested. The scheduler bench's cycle model was written by the scheduler's designer, not independently |
| DMA engine limits | Generations count modulo 256 in the per-channel release. Only one partition's acquisition reads are on the bus at a time. A capture keeps a count of blank flags in its record, not the flags of each word |
| Admission at exactly 819 and 820 units, and the SLOTS refusal | Cannot occur, because every channel costs a multiple of 16 units. The tests check 816 accepted and 832 refused |
| Mutant m94 is a known survivor, m12 and m28 are waived | m94 lets a scheduler slot evaluate release, late and stale while it is free or waits for its record, and survives `sched_flags` and `sched_churn`. Only the stale flag in the miss check of a write-back can show it, when the write-back meets a slot allocated after its job was issued. If that slot holds the job's own key, both sides report the same miss, because the store passes a header to the scheduler fewer than 2^14 ticks after taking it. If the channel was freed and allocated again in another slot, on any lane, before its accepted write-back arrives, the miss is checked against that slot's old key, for which the specification gives no expected value, so no test was written and no proof was tried. m12 and m28 are waived by argument, not proved: each register is loaded before every use and otherwise drives only an AXI address or bank addresses that nothing reads. A proof of m12 with the address masked by its valid did not finish within 600 s, and induction cannot model the SRAM macros. m07, m17, m30, m87 and m88 are proved equivalent in every run, m88 by k-induction with the invariants in `dv/mutants/invariants/m88.sv`. The rows that came back are listed in `dv/mutants/README.rst` |
| Coverage | `make coverage` counts line, branch and cover points (Verilator 5.052) against 90% of each in every unit under `rtl/` and in total, merged over instances and benches, so a point missed in one instance only is hidden. It has not been run as a whole. On the unit benches of ten units (55 tests, `make coverage-report` with `COVERAGE_TESTS` and `COVERAGE_UNITS`, the command in `doc/test_plan.rst`) every one of them is above 90%: total 99.5% of line and 97.2% of branch points, lowest `lane` at 94.4% of branches, 33 of 34 cover points (`CaptureCutInBlock` missed). That run was made on the RTL before the DMA engine's and the code unit's fan-out copies. `cs`, `ctx`, `sched` and the `sn_top` benches have no figures, because their coverage builds did not finish within their limits on a loaded machine. `make coverage-small` has not been run as a whole, and coverage is not part of `make ci` |
| Proofs | Bounded proofs: partition isolation at the register pages (depth 24), at the channel state store (depth 24) and at the DMA engine's windows and rings (depth 16, write windows to depth 24 outside `ci`). Proofs by induction: dump order through the tracking mailbox (`trk_mailbox prove`) and the deadline that every issued job carries (`sched_deadline prove`). Dump order from the tracking processor's intake to its records and from the DMA input to the ring writes is checked by bound checkers in simulation only (`trk_dump_order_sva`, `dma_isolation_sva`), because the tracking datapath takes up to 400 clocks per dump and the DMA engine's first record write leaves 22 clocks after reset. `sched_deadline issue` is a known proof task, run only with `FORMAL_LONG=1`: the check that every job is issued early enough for the lane to finish it, and that no miss is reported, now has invariants for the bound on how long a released job waits (one turn of every other slot after its release, 1,152 ticks at most), and no counterexample is left, but neither yices (stopped at 8 minutes) nor bitwuzla (its own time-out at 19 minutes) decided the induction step on a loaded machine. When the dump order checker of the tracking mailbox and that of the whole processor were bound into one build, `trk_dump_order_sva` failed on `ChkAge` (`fv_trk_order.sv`, channel 101), so the two tests keep separate builds and the cause is not known. The deadline proof holds for ticks below 2^50 (133 days after core reset), where the 48-bit sample index wraps. By reading the specification, the new owner of a reassigned channel may read the old owner's configuration words until it allocates (not checked) |
| Test run time | `make test` prints each test's build (Verilator and C++ apart) and simulation seconds with their totals and the stage's wall time. One compiler cache serves every build of a run, and lint and elaboration of both builds run side by side. The top-level, end-to-end and acquisition benches share one `sn_top` build per block size and are selected at run time by `+bench=`. On a machine at a load average of 5 to 8, with four compile jobs, the large shared build took 1,078 s (291 s Verilator, 787 s C++) and the small one 824 s, and all 22 large-build tests of `make test` passed on it. The store's bench still builds at full size: its build at two lanes and 32 channels was not run against the current RTL and is not merged. The end-to-end bench's scenario tasks are inlined by Verilator into one process of about 100,000 lines of C++, which took about 40 minutes to compile optimized and set the critical path of the test stage, so the objects of a bench module below the top are compiled without optimization and without the precompiled header (about a minute, with about 15% more simulation time in `e2e_l5_small`). The two shared builds compile with four jobs, and the tests that wait for them are started after the other tests, so that they do not hold every job slot while the builds run. The check before landing (`.ci/run` on a clean clone) ran the suite without these three changes: all 188 tests ran (187 passed, `e2e_cw_open_small` known) in a test stage of 5,865 s, because the top-level tests held every job slot for about 45 minutes while the large build compiled. The changes were checked by building the small shared bench from a clean clone (309 s Verilator, 233 s C++, against 824 s before) and running `top_cadence_small` and `e2e_l5_small` on it, and by `make -n test`, not by a whole `.ci/run`. `.ci/run` held to two cores was not measured. The previous landing's `.ci/run` took 5,818 s in CI |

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
| `syn/` | Stock-flow configuration, constraints, power grid for the SRAM macros, flow hooks and the report script |

## Make targets

The test command is `make ci`, which runs `lint`, `elab`, `test`, `formal` and `mutants`.
`.ci/run` installs what is missing and runs it.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall`, a Verilator reset-style pass with assertions compiled out, and slang `-Wextra -Werror` on both builds, waivers in `lint/` |
| `elab` | Yosys with `read_slang` on both builds; fails on a latch, initial value, combinational loop, undriven or multiply driven net |
| `test` | Every manifest in `dv/tests/` under Verilator with assertions on and random initial state |
| `formal` | SymbiYosys proofs of `dv/formal/` at two lanes and four channels, in parallel (`FORMAL_JOBS`); known proof tasks in `dv/formal/known_issues.txt`, long tasks only with `FORMAL_LONG=1` |
| `mutants` | The planted faults of `dv/mutants/table.csv`, each against its catching test |
| `gate`, `gate-<unit>` | The netlist of the last `make synth-<unit>`: reset from X in Icarus, then the unit's gate-level tests in Verilator (`dv/gate/units.txt`, not in `ci`) |
| `coverage` | The suite with line and branch coverage, merged and reported for the RTL against 90% (not in `ci`) |
| `loops-long` | The 1,000-epoch loop accuracy runs and the long closed-loop runs through `sn_top` (not in `ci`) |
| `rated` | The 45 ms rated-mix runs of both builds (not in `ci`) |
| `breakdown-<unit>` | Word-level cells per module of a unit with the hierarchy kept |
| `breakdown-gates-<unit>` | Standard cells per module of a unit, mapped for area without buffers and without timing |
| `synth` | The stock OpenROAD flow (`syn/config.mk`, `syn/sn_top.sdc`) through the floorplan step for each unit at full size, IHP SG13G2 slow corner, one run at a time under a lock, read by `syn/flow_report.py` |
| `synth-top` | The whole top of the build through the same flow with the larger modules kept (not in `synth`) |
| `pnr`, `pnr-<unit>` | The whole stock flow to routing and the final report at the slow and fast corners, failing on an unrouted net, a router DRC violation or negative setup or hold slack |
