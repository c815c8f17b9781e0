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
``im_``            Requantizer at both sample rates
``ring_``          Slot frame, flags, wrap, the chain from band port to ring
``meas_``          Measurement epochs, PPS, time marks
``cs_``            Code generators, memory codes, rated-mix code load, refusals, reset
``lane_``          Lane against its testbench model: every modulation, masks, commands, rate
``cluster_``       Code unit and lanes against the reference model for every signal type
``sched_``         Admission, EDF order, hold, resume from hold, busy under churn
``ctx_``           Commit race, start checks, null entries, free and reallocate, lock change
``trk_``           Records, stale drops, aligned bursts, alternate service, reset
``dma_``           Dump rings under backpressure, errors, slow memory and soft reset
``reg_``           Register map, ownership, code window, C header against the RTL package
``top_``           Sample path, registers, resets and isolation through ``sn_top``
``e2e_``           Channels from band port to memory, records bit-exact within 2.0 ms
=================  ==========================================================================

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
   * - Cold acquisition
     - 50 seeded E1 CBOC trials against the float model's detection rate.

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
