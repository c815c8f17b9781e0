#########
Test Plan
#########

.. sectnum::

Structure
=========

Every test is a manifest in ``dv/tests/`` run by ``dv/run_test.sh`` under Verilator with
assertions on, flops outside reset starting from random values and a cycle watchdog. Expected
values come from models written from the interface specification: the sample-path model
(``dv/model/sn_sample_model_pkg.sv``), the fixed-point code, lane and record model
(``dv/model/*.cpp``), and the models inside the unit testbenches. ``make test`` runs them all.

Built Tests
===========

The tests in the suite are grouped as listed in the following table.

=================  ==========================================================================
Prefix             Scope
=================  ==========================================================================
``common_``        RAM wrapper, behavioural and on the SRAM macro models
``fe_``            Index, cadence, histograms, AGC loop closed through a front-end model
``im_``            Blanker, both notches and requantizer bit-exact at both sample rates, CW
                   jammers at several frequencies, a frequency step, two jammers at once
``ring_``          Slot frame, flags, wrap, the chain from band port to ring
``meas_``          Measurement epochs, PPS, time marks, stamp queue at its spacing and overflow
``cs_``            Code generators, memory codes, rated-mix code load, refusals, reset
``lane_``          Lane against its testbench model: every modulation, masks, commands, rate
``cluster_``       Code unit and lanes against the reference model for every signal type
``sched_``         Admission, EDF order, hold, resume from hold, busy under churn
``ctx_``           Commit race, start checks, null entries, free and reallocate, lock change
``trk_``           Records, stale drops, aligned bursts, alternate service, reset
``acq_``           FFT bit-exact at every size, E1 CBOC acquisition, weighted sharing
``dma_``           Dump, peak and snapshot rings, dumps first, token buckets per class and
                   partition, window-checked reads, snapshot capture with overrun, channel
                   release by generation under a halted ring, soft reset fencing writes and reads
``reg_``           Register map, ownership, code window, C header against the RTL package
``top_``           Sample path, registers, resets and isolation through ``sn_top``
``e2e_``           Channels from band port to memory, records bit-exact within 2.0 ms, pulse
                   pairs with the blanker, a CW jammer with the notch on and off
=================  ==========================================================================

Acquisition Tests
=================

The acquisition tests take their expected values from two Python models written from the
acquisition specification: the FFT model (``dv/model/acq/acq_fft_model.py``), a radix-2^2
recursion with the specified rounding and frame scaling, and the job model
(``dv/model/acq/acq_model.py``), which predicts the peak list and noise sum of a job. Stimulus is
generated at test time into the test's build folder. The tests are listed in the following
table.

========================  ==========================================================================
Test                      Case and check
========================  ==========================================================================
``acq_fft_model``         The FFT model against the double-precision DFT at every size and three
                          scales, both directions, within a stated rounding bound.
``acq_fft``               85 frames, 17 at each size from 1,024 to 16,384 points, in random
                          direction: full scale, zero, tiny, impulse, tone and one random frame at
                          every scale from 2 to 13, so every stage is seen scaled and unscaled. Input
                          stalls and flush gaps are random. Every output point, index, exponent and
                          frame tag is compared with the model.
``acq_e1``                One E1 CBOC pilot snapshot at 48 dB-Hz, 16,384 points, 17 bins. The record
                          is compared word for word with the job model, the largest peak must lie
                          within half a point of the generated delay and within one bin of the
                          generated Doppler, and the clocks per bin and per job must meet the limits
                          of the specification. The memory model applies random backpressure and gaps.
``acq_share``             Partitions A and B with weights 3 and 1 and two queued jobs each. Every
                          record is compared with the job model, and the bins served while both have
                          work must meet the sharing bound of the specification.
``acq_reset``             B is soft reset while its first job is in its Doppler bins and a second
                          waits, then gets a new job. A has a job running, a job whose reads are
                          answered with errors and a job whose snapshot is too short. The abandoned
                          jobs must write nothing, the others must match the job model, and the error
                          records must carry status 1 and 2 with no peaks.
``acq_reset_prologue``    The same with the soft reset of B in the signal part of its first
                          prologue, while snapshot bursts are outstanding.
``top_acq_large``,        Through ``sn_top``: a GPS L1 C/A signal at 48 or 50 dB-Hz is played into
``top_acq_small``         the L1/E1 port, 193 ring words are captured into partition A's snapshot
                          ring and every record header is checked against the request. The sample
                          words are copied into a buffer, a job of 2,048 points and 7 bins is
                          submitted through the ``ACQ_*`` registers after a refused job of 512
                          points, and the peak record is compared word for word with the job model
                          run on the captured samples. The largest peak must lie within half a point
                          of the generated delay and within one bin of the generated Doppler.
                          Counters, ``ACQ_STATUS``, the ``acq_done`` and ``snapshot_done`` interrupts
                          and the absence of any record or interrupt on partition B are checked.
========================  ==========================================================================

Planned Tests
=============

The following tests wait for features that are not built or for runs that are not yet set up.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - Rated mix, large and small builds
     - Every channel of the rated mix with allocation churn and memory backpressure at one write
       beat in four clocks. Every dump lands once, in order, bit-exact and within 2.0 ms of the
       sample that ends its epoch, with measurement epochs at 1 ms checked on every channel.
   * - Partition isolation
     - Partition B reprograms channels, floods acquisition and halts its DMA ring, and resumes
       after 2 ms. Partition A's records stay bit-exact and on time.
   * - Soft reset with dumps waiting
     - A partition is soft reset while 64 aligned dumps of its channels wait in their mailboxes.
       No record of the old run reaches the new ring, and the reset ends within its bound.
   * - Core reset with channels running
     - Core reset in the middle of channel traffic, then an access on every port in the first
       clock after reset ends.
   * - Closed loop switch
     - Open to closed loop and back under traffic, with the update entries of the loops applied
       two epochs later, on an idle lane and on a lane at 80% load.
   * - BOC ambiguity check
     - A channel started half a chip off the main peak of an E1 pilot. The first failed check
       issues one half-chip jump, the next dump is not checked, and the channel stays on the main
       peak.
   * - Loop accuracy
     - 1,000 epochs at 45 dB-Hz on the E1 pilot and on E5 AltBOC against a double-precision model
       of the same loops: code within 0.002 chip and carrier within 2 degrees rms.
   * - Free and reallocation under a halted ring
     - Partition B runs two channels on a shared lane while partition A runs one. An error
       response halts B's dump ring, and B's other channel keeps its records flowing into the
       halted ring. B frees one channel. ``STATUS.busy`` of that channel must read 0 within the
       bound of the channel section once its job and dump have left the lane and the tracking
       processor, although B's DMA queue never drains. The lock page then moves the channel to
       partition A before locking, A allocates and starts it, and A's records of the channel
       are bit-exact and in order in A's ring, while none of the old run appears there.
   * - Snapshot capture through ``sn_top``
     - Partition A captures 64 words of the L1/E1 ring from a start sample 2 ms back, and B
       captures 16 words of the same band from the next word at the same time. Every snapshot
       record is compared with the sample-path model's ring words, flags and sample indices. A
       second capture with the memory model stalled for longer than the ring's 5.3 ms must end
       with a truncated record, ``CAPTURE_STATUS.truncated`` and one ``snapshot_done`` interrupt.
   * - Cold acquisition
     - 50 seeded E1 CBOC trials against the float model's detection rate.
   * - Acquisition soft reset in the remaining states
     - A partition soft reset in the replica part of the prologue, in a flush and while a
       record waits, beyond the two cases of ``acq_reset`` and ``acq_reset_prologue``.
   * - Acquisition under load through ``sn_top``
     - Jobs of both partitions with unequal weights while channels are tracked, a soft reset of
       one partition in mid-job through ``SOFT_RESET``, and a read refused by the memory window.
       ``top_acq_large`` and ``top_acq_small`` cover one job of partition A on an idle engine.

Proofs
======

``make formal`` runs every SymbiYosys task in ``dv/formal/`` through ``dv/formal/run.sh``, with the
build package ``dv/formal/sn_build_pkg.sv`` of two lanes and four channels. A task passes only when
SymbiYosys reports PASS. A failure, an error or a time-out fails the target. Each property is also
written as a concurrent assertion, and the checker is bound into simulation benches so that the
same rule is checked there at full size.

The proofs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Proof
     - Depth
     - Property
   * - ``trk_mailbox``
     - bounded, 30 clocks
     - The tracking mailbox and arrival queues deliver every accepted dump of a channel exactly
       once and in the order of acceptance, hold at most two of a channel at once, deliver none of
       a run before its first is accepted, and deliver each within 32 clocks while the fetcher
       alternates the partitions. The lanes are free except that a channel stays on one lane with
       one generation and owner during a run and two lanes never offer the same mailbox entry.
       Checker ``dv/formal/fv_trk_order.sv``.

An unbounded proof of ``trk_mailbox`` by ``abc pdr`` did not converge within 10 minutes, so the
proof is bounded. A copy of the mailbox whose queue head advances by two fails the proof.

Interference Results
====================

The notch bounds of the specification are measured by the tests listed in the following table.
Each test is run by ``make test-NAME``.

=========================  =============================================================  =======
Test                       Quantity                                                       Bound
=========================  =============================================================  =======
``im_chain``               Largest and rms frequency word error after settling            8,192,
                                                                                          2,048
``im_chain_e5``            The same at R = 2                                              8,192,
                                                                                          2,048
``e2e_cw_notch_small``     Notch 0 distance from the jammer, prompt to noise loss         8,192,
                                                                                          1 dB
``e2e_cw_notch_large``     The same on the E5 port                                        8,192,
                                                                                          1 dB
``e2e_cw_open_small``      Prompt to noise loss with the notches off, must exceed 1 dB    1 dB
=========================  =============================================================  =======
