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
``rated_``         Rated mix of each build through ``sn_top``, short version in the suite
=================  ==========================================================================

Top-Level Acceptance Runs
=========================

The ``e2e_`` and ``rated_`` tests share one bench (``dv/tb/e2e/tb_e2e.sv``) and one Verilator
build per build of the block, and the manifest selects the scenario with ``+scenario=``. The host
BFMs set up channels through the register pages as software would. Every sample accepted at a band
port is requantized by the specification's rule and passed to the reference model
(``dv/model/sn_model_e2e_dpi.cpp`` over the lane and record models), so the model sees exactly the
samples that the block saw. The strobe cadence is checked on every sample, which makes the tick
of sample n of band b equal to the tick of sample 0 plus R(b) n.

Each allocation and start of a channel is a stream of the model, keyed by partition, channel and
generation. The bench computes the expected generation from the rules of the channel section and
checks it in ``GEN`` before every start. A record that lands in a dump ring is matched to its
stream and checked as follows:

* all 16 words equal the model's record, including the measurement capture;
* it is the next epoch of its stream, so a missing, repeated or reordered record fails;
* its burst has the dump class ID of its partition and lands in the next slot of that ring;
* its B handshake comes at most 196,416 clocks (2.0 ms) after the tick of the last sample of its
  epoch;
* a record of an ended allocation (FREE, lock page change, soft reset) was issued before the end.

Every 16,384 clocks and at the end, a record whose epoch ended more than 2.0 ms ago, or more than
2.0 ms before its allocation ended, must have been checked. At the end the ring write index, the
drop counter, the halt bit and the partition's deadline miss counter are read, and the AXI4
checker (``sn_axi_checker``) and the AXI4-Lite BFM assertions must have stayed silent.

Measurement epochs are checked through the records. The bench programs ``meas_tick`` and a 1 ms
interval, and the model computes the sample of each band for every epoch tick as the first sample
whose tick is at or after it. A job whose samples contain that sample captures it, and the capture
is compared in words 1, 2, 10 and 11 of the channel's next record. PPS is compared with the
programmed schedule on every clock. The time-mark input is driven so that its stamp is the tick of
an epoch, and both the time-mark registers and the time-mark records of both partitions must name
that tick and the same samples as the epoch.

The scenarios are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Scenario
   * - ``rated_large``, ``rated_small``
     - Every channel of the build's rated mix (section 4), all channels of a band started on one
       sample so that their epochs stay aligned, the memory model at one write beat in four clocks
       with random AW and B delays. The first measurement epoch falls on the end of the first job
       of every channel at 24.552 Msps. Each partition frees a random running channel every
       0.8 ms, allocates it on another lane that admits it, configures and starts it again. Two
       slews of 30,000 samples (more than a 1 ms code period) are committed on channels at
       24.552 Msps while their previous dump is in flight. A write from each partition to a
       channel of the other is refused with SLVERR after every churn, and the victim's records
       stay exact. The lane loads are read from ``LANE_LOAD`` and compared with the plan.
   * - ``e2e_soft_reset_large``, ``e2e_soft_reset_small``
     - Eight (large) or four (small) channels of both partitions on owned and shared lanes. With
       the memory at one beat in four clocks, the soft reset of B and then of A is written while a
       burst of that partition is half sent. The other partition's records must stay exact and on
       time. A read of ``SOFT_RESET`` held through the reset must be taken in its first clock out
       of it and read ``done``, and its length must be within the fence bound of the DMA section,
       computed from the memory delays that the run saw, plus 10 clocks for the two-clock minimum
       and end detection. The partition then sets up its ring and starts its channels again.
   * - ``e2e_core_reset_large``, ``e2e_core_reset_small``
     - Core reset asserted between clock edges while a burst is half sent. A read is presented on
       each of the three pages and every front end strobes in the first clock after reset ends.
       Each read must be taken at tick 1 and every band's first sample must have tick 0. The block
       is then set up again and every record after the reset is checked.
   * - ``e2e_admission_large``
     - Admission on lane 0 up to 816 units (accepted) and 832 units (refused with LOAD), also
       with a 32-unit channel. Because every cost is a multiple of 16 units, 819 and 820 cannot be
       reached, and the boundary tested is the one the specification allows. Shares of 320 and
       160 on a shared lane, allocations on another partition's lane and on an unowned lane, a
       start with a code rate one step above nominal (INTERVAL), a start one word in the past
       (PAST), a start at exactly the write index, the null entries of epochs -2 and -1 in
       ``STATUS`` after the start and the first three records on time, which shows that no epoch
       was held.
   * - ``e2e_commit_race_large``
     - Eight commits per partition, each sent at a random offset from -250 to +150 clocks around
       the tick at which the ring releases the job that starts the target epoch. Each commit sets a
       new carrier phase. OK means the next records must carry it from that epoch, LATE means
       they must not, and ``LATE_COUNT`` must equal the LATE answers. Both answers must occur.
   * - ``e2e_reassign_large``
     - A channel of partition A is reassigned to B on the lock page as soon as ``STATUS`` shows its
       job in flight. No record of the old allocation may be issued after the change, the channel
       must read FREE on B's page, and B allocates and starts it with the expected generation.
   * - ``e2e_e1_pilot_*``, ``e2e_e5a_large``, ``e2e_l5_small``, ``e2e_two_partitions_large``
     - One or two channels started a little after the write index, three records each.

The long rated-mix runs (``make rated``) are the same scenario with 45 ms of traffic, 12 slews and
the same churn. Their manifests are in ``dv/tests/rated/``, so ``make test`` does not run them.

Rated Mixes
-----------

The rated mix of each build is generated by ``dv/tb/e2e/e2e_channel.py --mix`` and is listed in
the following table. Every E1 and E6 channel has its own memory codes, and the codes of each
partition are loaded into its half of both code SRAMs before the first allocation.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Build
     - Channels
   * - Large
     - Per lane: 8 E1 CBOC pilot, 4 GPS C/A on L1, 2 L2C (CM/CL, 20 ms epochs), 2 C/A-coded
       channels on L2 (1 ms epochs), 8 E6, 4 E5a lobes and 4 full AltBOC. 640 units per lane,
       2,560 in all. Lane 0 belongs to A, lane 1 to B, lanes 2 and 3 are shared with shares of 400.
   * - Small
     - 16 E1 CBOC pilot, 16 GPS C/A and 16 L5 on the one shared lane, 768 units.

The L2 channels with C/A codes give the short run records on the L2 port, because a 20 ms L2C
epoch does not end within it.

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
