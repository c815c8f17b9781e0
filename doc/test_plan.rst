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
``fe_``            Index, cadence, histograms, AGC loop closed through a front-end model and
                   driven to both limits of the gain word
``im_``            Blanker, both notches and requantizer bit-exact at both sample rates, CW
                   jammers at several frequencies, a frequency step, two jammers at once, the
                   adaptive threshold held in its settled range through a long train of
                   blanked bursts (``im_burst_train``), the convergence flag over the first
                   window after reset and after a window that ends with the notch off
                   (``im_notch_windows``)
``ring_``          Slot frame, flags, wrap, the chain from band port to ring
``meas_``          Measurement epochs, PPS, time marks, stamp queue at its spacing and overflow
``cs_``            Code generators, memory codes, rated-mix code load, refusals, reset
``lane_``          Lane against its testbench model: every modulation, masks, commands, rate
``cluster_``       Code unit and lanes against the reference model for every signal type
``sched_``         Admission, EDF order, deadline key wrap and late ranks, hold, resume, churn,
                   control register forced to an ALLOC in reset, and the scheduler alone
                   against a cycle model of its flags and jobs
``ctx_``           Commit race, start checks, null entries, free and reallocate, lock change,
                   loop words staged on a running channel and applied by a command, a staged
                   dump interval refused with INTERVAL at the commit, deadline misses counted
                   by partition, commits for the next epoch beside an epoch-start take,
                   secondary-code switch setups refused at START and commit, configuration
                   and staging words reading 0 after core reset until the first ALLOC, and
                   every configuration, staging and state word of a channel moved to the
                   other partition reading 0 for its new owner until its ALLOC
                   (``ctx_reassign_words``)
``trk_``           Records and loop state against the testbench model, stale drops, aligned
                   bursts with every loop enabled, alternate service, reset, directed loop
                   cases (secondary sync, BOC hold-off, loss of lock, reopened loop, switch
                   entries of the secondary code), settings copy from restore beats, one
                   partition's held record output beside the other partition on one lane, with
                   and without the scheduler's hold, channel busy bits against the dumps held,
                   the busy bit over a loop bank write held by the store (``trk_loop_busy``),
                   settings restored while a dump waits behind an empty and a 96-dump queue
                   (``trk_settings_queue``)
``acq_``           FFT bit-exact at every size, E1 CBOC acquisition, weighted sharing,
                   detection and false-alarm rates, code regions and code read errors, soft
                   reset in every part of a job, jobs of fewer groups than the job before
``dma_``           Dump, peak and snapshot rings, dumps first, token buckets per class and
                   partition, window-checked reads, snapshot capture into a buffer with odd
                   lengths, window refusals, a block error and overrun, channel
                   release by generation under a halted ring, soft reset fencing writes and
                   reads, channel busy from the clock after its record is taken, rings of
                   every class started again by their enable and by their window with a read
                   index left over (``dma_restart``)
``reg_``           Register map, ownership, code window, ring peeks of both pages at once and
                   with the word index rewritten while busy, acquisition job registers against
                   an engine model, ring restarts against a ring model with a read index write
                   around the start, C header against the RTL package
``top_``           Sample path, registers, resets and isolation through ``sn_top``
``e2e_``           Channels from band port to memory, records bit-exact within 2.0 ms, pulse
                   pairs with the blanker, a CW jammer with the notch on and off
``loops_``         Tracking processor and store with the lane model: loops, records, C/N0
``rated_``         Rated mix of each build through ``sn_top``, short version in the suite
=================  ==========================================================================

Top-Level Acceptance Runs
=========================

The ``e2e_`` and ``rated_`` tests share one bench (``dv/tb/e2e/tb_e2e.sv``). It is placed with
the ``top_`` benches in ``dv/tb/top/tb_top.sv``, one Verilator build per build of the block, and
the manifest selects the bench with ``+bench=`` and the scenario with ``+scenario=``. The host
BFMs set up channels through the register pages as software would. Every sample accepted at a band
port passes through the blanker and notch models of ``sn_im_model_pkg`` and the requantizer rule
of the specification to the reference model (``dv/model/sn_model_e2e_dpi.cpp`` over the lane,
record and loop models), so the model sees exactly the samples that the block saw. The strobe
cadence is checked on every sample, which makes the tick of sample n of band b equal to the tick
of sample 0 plus R(b) n. Only the bands that the channel plan uses are played.

All tests of one build use identical sources and options, so ``dv/run_test.sh`` builds the bench
once per build (section `Build and Run Times`_). The build uses ``--output-groups 0``, because the
default grouping of the generated C++ into two large files made one compile take most of an hour.
One server thread per host port calls the AXI4-Lite BFM, so its tasks are expanded once and not
at every call site.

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
that tick and the same samples as the epoch. The rated runs count the captures that matched the
model per epoch and check that there were captures in the first record of a channel, after a
reallocation, after a slew and on the first sample of a job.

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
       0.8 ms, allocates it on another lane that admits it, configures and starts it again.
       Before the FREE the bench reads ``STATUS`` up to 200 times for a moment with the job, dump
       and record bits all set, and it counts the churns that met one. Two (large, 3.5 ms) or
       four (small, 7.5 ms) slews of 30,000 samples (more than a 1 ms code period) are committed
       on channels at 24.552 Msps while their previous dump is in flight. A write from each
       partition to a channel of the other is refused with SLVERR after every churn, and the
       victim's records stay exact. The lane loads are read from ``LANE_LOAD`` and compared with
       the plan. The run must end with captures of at least two epochs, captures in a first
       record, after a reallocation, after a slew and on a job boundary, two PPS pulses and the
       time-mark records of both edges.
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
     - Eight commits per partition. Every channel races at each of its epoch starts until its
       partition has had eight, so the four channels of a partition race at once, on the epochs
       of the rated start. Each commit sets a new carrier phase and is sent at a random offset
       from -250 to +150 clocks around the tick at which the ring releases the job that starts
       the target epoch. OK means the next records must carry it from that epoch, LATE means
       they must not, and a commit answered before that tick must be OK. ``LATE_COUNT`` must
       equal the LATE answers, both answers must occur, and the record of every raced epoch must
       be checked. A run whose races take more than 3 ms per commit of a partition, or whose raced
       records are not all checked 3 ms later, fails.
   * - ``e2e_reassign_large``
     - A channel of partition A is reassigned to B on the lock page as soon as ``STATUS`` shows its
       job in flight. No record of the old allocation may be issued after the change, the channel
       must read FREE on B's page, and B allocates and starts it with the expected generation.
   * - ``e2e_reassign_words_small``
     - Partition A runs a channel for two records, stages a carrier rate, commits a command for
       epoch 1000 and stops it. After the lock page moves it to B, B reads every configuration,
       staging and state word of it as 0 and A's read answers SLVERR. A's other channels keep
       their records checked and A's stale, late and miss counters stay as they were. After
       B's ALLOC, ``GEN`` and ``STATUS`` show B's allocation and the other words still read 0.
   * - ``e2e_isolation_large``
     - Partition B frees and reallocates a channel every 0.6 ms, slews three channels, writes to
       A's channels (refused with SLVERR) and keeps its acquisition queue full with jobs of 1,024
       points and four bins over its own window, while its dump ring of 32 records is not read for
       the first half of the run. Then B reads its ring again, and an error response on its ring
       address range halts it. B frees a running channel: the DMA bit of ``STATUS`` must read 0
       in the first read after the FREE and busy must clear, and the channel is allocated on
       another lane and started. Partition A's records are checked in full, and B's records that
       land are checked word for word with missing ones allowed.
   * - ``rated_isolation_small``, ``rated_isolation_large``
     - Rated mix with every channel of a band started on one sample. Partition A only reads its
       ring, while B takes one step every 0.2 ms (small, 5 ms) or 0.25 ms (large, 8 ms) in the
       order churn, command, probe and slew, and keeps its acquisition queue full. Its dump ring
       of 16 records is not read for the first half of the run, and it must then read active and
       not halted with ``DUMP_WIDX`` at 15, drops counted and ``dma_ring_full`` set. B then
       reads its ring again, and an error response on the ring's address range halts it. B frees
       and reallocates a random running channel. Before the FREE, ALLOC, START, a code word
       write and a write to ``STATUS`` must answer STATE, STATE, STATE and ADDRESS. After it,
       FREE, START and a commit must answer STATE, an ALLOC on A's lane or past the last lane
       LANE, and in the small build an ALLOC on band 2 BAND. Each command is preceded by a
       commit for the started epoch (``EPOCH``), which must answer LATE, and sets new carrier
       and code rates, a carrier phase and in half the cases a code jump for the epoch after
       next, or slews by 30,000 samples. An accepted command must make a second commit and a
       staging word write answer PENDING. Each probe writes word 3 and ``FREE`` of one of A's
       channels, reads its ``STATUS`` and writes A's first code word, and all four must return
       SLVERR while A's word 3 and ``RESULT`` keep their values. Acquisition jobs of 1,024
       points and four bins are submitted in bursts until three are refused, and every answer is
       read from ``ACQ_STATUS``. A refusal must have code FULL with at least three jobs queued,
       because the specification does not say whether the job in service counts as held. A job
       must be accepted with at most two queued and refused with four, and when no job ended
       around the submission the queue count must not move on a refusal and rise by one on an
       acceptance. While the queue has room, a job over A's code words must be refused with
       REGION and one of 512 points with SIZE. After the halt, B frees a running channel, whose
       DMA bit must read 0 in the first read after the FREE, and starts it again. At the end
       every record of A must be bit-exact and within 2.0 ms, none missing, and A's
       ``IRQ_STATUS``, ``ACCESS_ERRORS``, ``LATE_COUNT``, ``STALE_COUNT``, ``MISS_COUNT``,
       ``DUMP_DROPS`` and acquisition counters must read 0 with its ring active and not halted.
       B's ``ACCESS_ERRORS`` must equal the decoder refusals, its ``LATE_COUNT`` the LATE
       answers and its acquisition counters the answers read. Its ring must read halted with
       ``DUMP_WIDX`` at the value read at the halt and ``DUMP_DROPS`` above it, and
       ``access_error``, ``command_late``, ``dma_ring_full``, ``dma_error`` and ``acq_done``
       must be set in its ``IRQ_STATUS``. B's records that land are checked word for word with
       missing ones allowed.
   * - ``e2e_free_in_flight_large``
     - Rated mix. After the records of an aligned epoch have landed, the lock page stops B's
       dump class (``REGULATOR_B_DUMP`` set to 0). B's records of the next epoch then fill its
       DMA queue, and the tracking processor keeps B's dumps of the epoch after in their
       mailboxes. The bench reads ``STATUS`` of B's channels in turn until one shows its job, dump
       and record bits together, frees that channel at once and restores the regulator. After the
       FREE, ``STATUS`` must read FREE with the record bit clear and busy equal to job or dump.
       The channel is allocated on another lane of B at once. A START must answer BUSY when the
       job or dump bit is still set after it and OK when all three were clear before it.
       ``DMA_STALE`` of B must rise by exactly one, and B's ``STALE_COUNT`` by one when the job
       bit was still set after the FREE (at most one otherwise). ``stale_drop`` must be raised for
       B and not for A. Every record of both partitions, B's held records included, stays
       bit-exact and within 2.0 ms, and the reallocated channel must deliver its records.
       Up to three epochs are tried.
   * - ``e2e_band_stall_small``
     - Two L1 channels and two L5 channels of both partitions. siggen leaves 3 ms of L1/E1
       samples out of the file after 1.5 ms, and the front-end model stops the L1/E1 strobe for
       those 294,624 clocks before the first sample after the gap, while L5 runs. Every record of
       both bands must be bit-exact and land within 2.0 ms of the arrival of its last sample,
       each L1 channel must deliver two records after the gap, ``FLAGS`` of every channel and
       ``LATE_COUNT``, ``STALE_COUNT`` and ``MISS_COUNT`` of both partitions must read 0, and
       ``FE_STATUS`` must show the cadence error on L1/E1 only.
   * - ``e2e_wb_race_small``
     - Eight channels on the one lane. The bench measures from one job the time from the issue
       of a job to the store's take of its write-back header, and then for each channel issues
       FREE and ALLOC back to back, the FREE from 12 clocks before the expected take onwards in
       steps of 3. At least one write-back must meet its channel allocated again (seen inside the
       scheduler), ``FLAGS`` must show no miss, every channel must start again once
       ``STATUS`` reads idle, and every record before and after stays bit-exact and on time.
   * - ``e2e_ring_full_large``
     - Rated mix, every channel dumping once per primary code period, the shortest interval its
       signal allows, with the epochs aligned. B's dump ring has 16 slots and is not read, and B
       keeps its acquisition queue full with jobs of 1,024 points. When an epoch has settled
       (0.7 ms after its end), ``DUMP_DROPS`` of B must equal B's records in the model less those
       that landed. When full, exactly 15 records must have landed, ``DUMP_WIDX`` must read 15, the
       ring must be active and not halted and ``dma_ring_full`` must be set for B. B then reads
       its ring once, and the count is checked again after the next epoch and at the end. A's
       records stay bit-exact and on time, A's ``DUMP_DROPS`` stays 0 and its ``dma_ring_full``
       stays clear.
   * - ``e2e_reset_waiting_large``
     - Rated mix. B is soft reset 5,000 clocks after the model releases the jobs that end an
       aligned epoch, and at least 16 of B's channels must show a dump held by the tracking
       processor just before. The reset must end within the fence bound, and B then sets up its
       ring and starts its channels again. No record of the old run may be issued after the reset
       starts. ``DMA_STALE`` of B must read 0 after the reset and at the end, A's ``STALE_COUNT``,
       ``DMA_STALE`` and ``stale_drop`` must stay clear, A's records stay exact and on time, and
       every B channel whose new run has ended two epochs must have delivered a record.
   * - ``e2e_e1_pilot_*``, ``e2e_e5a_large``, ``e2e_l5_small``, ``e2e_two_partitions_large``
     - One or two channels started a little after the write index, five records each, except
       three in ``e2e_e1_pilot_large`` and ``e2e_e1_pilot_small``. Their five-record runs are
       ``e2e_e1_pilot_records_large`` and ``e2e_e1_pilot_records_small`` under ``make rated``.
   * - ``e2e_pulses_*``, ``e2e_cw_*``
     - One channel with pulse pairs and the blanker, or a CW jammer with notch 0 on or off. The
       blank count and the notch frequency word are read back, and the prompt-to-noise power is
       three in ``e2e_e1_pilot_large``. Its five-record run is ``e2e_e1_pilot_records_large``
       under ``make rated``.
   * - ``e2e_pulses_*``, ``e2e_cw_notch_*``
     - One channel with pulse pairs and the blanker, or a CW jammer with notch 0 on. The blank
       count and the notch frequency word are read back, and the prompt-to-noise power is
       compared with a shadow stream of the model on the jammer-free samples.
   * - ``e2e_cw_open_small``, ``e2e_cw_notch_pooled_small``
     - 48 L5 channels on 48 signals (PRN 1 to 48 at 45 dB-Hz and 700 Hz) with a CW jammer 10 dB
       above the noise at 300 kHz, with the notches off or notch 0 on, on the same samples. Every
       channel starts at sample 49,152 with its signal's code on the channel's first prompt
       chip, and gives 12 records. The prompt and noise tap powers are pooled over the channels
       and compared with the shadow streams of the model on the jammer-free samples. The
       standard error of the loss is taken from the spread of the pooled loss of the 12 records,
       and the loss must lie at least three standard errors from the 1 dB bound.
   * - ``e2e_e5_altboc_closed_large``
     - One E5 AltBOC channel started in closed loop at a fixed sample, six records bit-exact
       against the loop model.
   * - ``top_acq_start_small``
     - The cold start of one E1 signal (PRN 11, 50 dB-Hz, -870 Hz) through ``sn_top``. 770 ring
       words are captured into partition A's window, and a job of 2^14 points and 9 bins of
       250 Hz on the E1-C code reads them in place. Its largest peak must lie within half a
       point and one bin of the delay and Doppler computed from the signal parameters. From the
       peak the host script (``dv/tb/e2e/acq_start_host.py``) starts the wide search, five
       open-loop channels at the peak's code phase with offsets of -1 to 1 times 1/T, and fits
       the frequency from their records. Each search channel delivers one dump instead of 25,
       and the fine search is left out, because at 50 dB-Hz the wide fit alone must meet the
       start bound. The tracking channel is then started in closed loop with the E1 pilot
       settings of the cold-start procedure and ``sec_wait`` set. Its frequency must lie within
       25 Hz and its code phase within 0.125 chip of the signal. Every search record and the
       first tracking record are compared bit-exact with the model, which is started from the
       same words. The run with the first three tracking records is
       ``top_acq_start_records_small`` under ``make rated``.
   * - ``top_acq_sweep_a_small``, ``top_acq_sweep_b_small``
     - The memory gives every AR its first R beat 4 clocks later and then one beat per clock, and
       takes every write at once. The partition under test submits two jobs of 2^10 points,
       C = 1, M = 1 and 6 bins with resample and code rates of 2^31 and a carrier rate of
       0x01000000, and the other partition submits one job of 1 bin on its own page just after
       the first. A first run resets the partition 3,000 clocks after its last snapshot burst and
       records the AR clock of every burst. The start of the soft reset is then placed on every
       clock of four ranges, counted from the AR of a burst as it came, or before that AR from the
       burst ahead and the first run's gap. The ranges are the first two bursts, which come 15 and
       17 clocks after the submission, from the earliest start that the page allows to 16 clocks
       after the second, the first burst after the replica transform from 4 clocks before to 12
       after, one whole burst period from the middle burst to the next, which holds the clock in
       which the reader presents its next request, and the last burst from 4 clocks before to 20
       after. The burst period is 128 clocks. The rest of the reads is not swept, to keep the run
       short. Placements at the first two bursts run without the second job, whose submission
       would still be under way, and they come last, because a soft reset in the replica
       transform can stop the run on an assertion. For each placement the whole soft reset must
       last at most T + D clocks (DMA engine section, Soft reset), with T computed from the memory
       delays of the run and D = M x 2^n + 2^(n+1) + 64 = 3,136 clocks, the drain bound of the
       acquisition section. A read of ``SOFT_RESET`` held at the page must be taken in its first
       clock out of the reset and read ``done``, ``soft_reset_done`` must be set, the partition
       must write no peak record, and the other partition's record must arrive and match the job
       model. After the sweep the partition under test runs one job, whose record must match the
       job model.
   * - ``top_acq_sweep_random_small``
     - The same with A under test and the memory model's random backpressure and delays (ready in
       70% of clocks, first R beat 2 to 40 clocks after the AR, B response 1 to 40 clocks after
       the last W beat), with 16 placements at a random delay of up to 160 clocks after the AR of
       a random burst.
   * - ``top_ring_enable_small``, ``top_ring_window_small``
     - Time-mark records in the dump rings of both partitions, 14 slots for A and 11 for B inside
       their memory windows, with ``TM_CTRL`` set on both pages and edges 300 to 400 clocks apart.
       After nine records each page writes its ``DUMP_WIDX`` (9) to ``DUMP_RIDX``. Each ring is
       then made inactive and active again, by clearing and setting ``DUMP_CTRL``
       (``top_ring_enable_small``) or by the lock page shrinking the window below the ring and
       restoring it (``top_ring_window_small``, which also checks the window error bit), and
       ``DUMP_STATUS.active`` is read until it follows. ``DUMP_WIDX`` and ``DUMP_RIDX`` must then
       read 0. Of 13 more edges A's ring must take all 13 in slots 0 to 12 with ``DUMP_DROPS`` at 0
       and ``dma_ring_full`` clear, and B's ring the first 10 in slots 0 to 9, with the last 3
       dropped and counted. Every record must equal the one built from the time-mark and
       sample-path models (edge, sequence, tick and the sample index of each band), in order and
       within 2.0 ms.
   * - ``top_peek_hold_small``
     - Both bands run. 32 peeks, one for each of the 8 frame positions of the ``PEEK_CTRL`` write
       with 0 to 3 extra clocks before the index write. A page writes ``PEEK_WORD_LO`` = w0,
       ``PEEK_WORD_HI`` = 0 and ``PEEK_CTRL``, and then ``PEEK_WORD_LO`` = w1 after the
       ``PEEK_CTRL`` response, where w0 and w1 are two different completed words of the band.
       ``PEEK_STATUS`` must read valid only, ``PEEK_DATA`` must equal the sample-path model's word
       w0 and ``PEEK_BLANK`` 0, ``PEEK_WORD_LO`` must read w1, and no assertion may fire. A read
       of ``PEEK_STATUS`` right after the index write must show busy in at least one peek, which
       shows that the index moved while the peek was under way. The index writes go straight to
       the host BFM, and the run prints the clocks from each ``PEEK_CTRL`` response to the take of
       the index write.

The long rated-mix runs (``rated_long_large``, ``rated_long_small``) are the same scenario with
45 ms of traffic, 12 slews and the same churn. Their manifests are in ``dv/tests/rated/`` with those
of ``e2e_free_in_flight_large``, ``e2e_ring_full_large``, ``e2e_reset_waiting_large`` and
``rated_isolation_large`` (8 ms), which configure all 128 channels and take over ten minutes
each, and of the longer runs of three tests of ``make test`` (``e2e_e1_pilot_records_large``,
``e2e_e1_pilot_records_small`` and ``top_acq_start_records_small``).
``make test`` does not run them, and
``make rated`` runs them two at a time and prints the run time of each.

The results of ``make rated`` are listed in the following table. Each run was started by its own
``make rated-NAME`` rule on an 8-core machine with a load average above 20 from other jobs, so
the CPU time is the steadier figure. Latencies are the worst of partitions A and B.

.. list-table::
   :header-rows: 1
   :widths: 24 10 36 30

   * - Test
     - Result
     - Records and checks
     - Simulated, wall and CPU time
   * - ``rated_long_large``
     - pass
     - 4,231 records bit-exact, worst latency 0.311 ms (A) and 0.308 ms (B), lane loads 640
       units each, 103 churns (none met the job, dump and record bits together), 12 slews,
       4,231 captures, 45 PPS pulses
     - 47 ms, 3,401 s, 1,719 s (build 925 s)
   * - ``rated_long_small``
     - pass
     - 1,531 records bit-exact, worst latency 0.104 ms (A) and 0.109 ms (B), lane load 768
       units, 103 churns (none met the job, dump and record bits together), 12 slews,
       1,531 captures, 45 PPS pulses
     - 46 ms, 964 s, 606 s (build 957 s)
   * - ``e2e_free_in_flight_large``
     - pass
     - Channel 73 freed in the first epoch tried, after 292 reads of ``STATUS``, START answered
       BUSY with the dump bit still set and OK after the drain, ``DMA_STALE`` of B up by one,
       646 records bit-exact, worst latency 0.256 ms (A) and 1.176 ms (B's held records)
     - 735 s wall
   * - ``e2e_ring_full_large``
     - pass
     - ``DUMP_DROPS`` of B 117, 162 and 205 at the three settled epochs, equal to the model's
       count, 15 and then 30 records in B's ring, 63 acquisition jobs of B, 355 records
       bit-exact, worst latency 0.325 ms (A) and 0.233 ms (B)
     - 738 s wall
   * - ``e2e_reset_waiting_large``
     - pass
     - Soft reset of B with 34 of its 64 channels showing a dump held, 61 clocks against a
       fence bound of 3,217. Every START after the reset answers OK. ``DMA_STALE`` of B is 0
       after the reset and at the end, A's counters and ``stale_drop`` stay clear, and 423
       records are bit-exact, worst latency 0.240 ms (A) and 0.243 ms (B)
     - 542 s build, 299 s simulation

   * - ``rated_isolation_large``
     - pass
     - 444 records bit-exact (A 428, B 16), worst latency 0.298 ms (A) and 0.074 ms (B), lane
       loads 640 units each, 8 churns, 6 commands, 6 slews, 12 LATE commits, 100 refused
       channel writes, 28 decoder refusals, 87 acquisition jobs accepted and 559 refused
       (557 FULL, all with four queued), B's ring full with 114 drops, then halted
     - 11 ms, 1,132 s, 804 s (build 3,061 s at a load average of about 25)

After a later merge that changed the tracking processor, ``e2e_free_in_flight_large`` and
``e2e_ring_full_large`` passed again with the same figures, in 355 s and 313 s of simulation at a
lower load. ``e2e_reset_waiting_large`` first answered BUSY to two STARTs after the reset, the
fault of ``e2e_soft_reset_large``, and passed once the tracking processor stopped showing every
channel busy during a dump fetch. The two long rated runs were not run again after these merges.

Build and Run Times
-------------------

Every ``top_``, ``e2e_``, ``rated_`` and top-level acquisition manifest of one build of the block
names the same sources and options, so the first test of a build compiles ``tb_top`` with all three
benches and the others reuse it. Only the bench that ``+bench=`` names gets a clock, so the
processes of the others stay at their first wait. A bench module below ``tb_top`` is compiled
without optimization and without the precompiled header (``dv/run_test.sh``), because Verilator
inlines the end-to-end bench's scenario tasks into one process of about 100,000 lines of C++,
which took about 40 minutes to compile optimized. Any other generated file of 10 MB or more that
holds a bench process is compiled the same way (``PLAIN_BYTES`` in ``dv/run_test.sh``), which is
the channel bench's root file with its scenario process (17 MB at either size). The root file of
``tb_top`` (7.7 MB, with the acquisition bench's process inlined) stays optimized, because the root
file also samples the assertions' values at every time step, and ``e2e_e1_pilot_small`` took 168 s
of processor on a build with that file plain against 122 s with it optimized. The two shared builds
compile with four jobs (``BUILD_JOBS`` in their manifests).

``make test`` schedules the suite as follows:

* Every distinct bench is built by a target of its own (``bench-NAME``, ``dv/run_test.sh`` with
  ``BUILD_ONLY=1``), the two shared ``tb_top`` builds first, and each test waits in make for the
  build of its bench, so that no job slot is held by a test that waits for a build.
* The tests start in the order of their time limits (``TIMEOUT``), the longest first.
* Every build and run outside ``tb_top`` is started at ``nice -n 10``, because the shared builds
  and the longest top-level runs set the critical path of the stage.

``make ci`` runs the proofs at ``nice -n 10`` beside the suite, so that they use the cores that
the suite's last top-level runs leave idle, and runs the mutants after the suite, whose builds
then find most objects in the compiler cache. A mutant's copy is removed once its test log is
kept. ``dv/summary.sh`` prints for every test its build and simulation seconds, the Verilator
and C++ seconds of the test that built, the seconds of stimulus generation and the processor
seconds of the build and of the simulation, with their totals and the stage's wall time. The
processor seconds are the figure from which a run on fewer cores is planned.

The channel bench (``tb_sn_chan``) of ``sched_resume`` and of the ``ctx_`` tests except
``ctx_commit_race`` and ``ctx_isolation_sva`` is built at two lanes and 64 channels with the four
bands of the large build (``dv/tb/ctx/bench.f``). The resume and miss count scenarios allocate 25
channels per partition, and the store splits its loop bank into parts of 256 words, so 64 is the
smallest channel count that holds both. The other ``sched_`` tests keep the full size, because
the admission and EDF scenarios take their four-lane branch there, and so do
``ctx_isolation_sva`` and ``sched_deadline_sva``, which share a build with the checkers bound in.
``ctx_commit_race`` also keeps the full size, because at two lanes none of its 34 trials landed a
commit two cycles before the take, which the test requires. The full-size store also runs in
every test of the large ``tb_top`` build.

Four top-level runs of ``make test`` were shortened, and each one's run at its earlier length, or
a longer run of the same scenario, is kept under ``make rated`` or ``make loops-long``, as listed
in the following table. The short runs check every record bit-exact against the model, as the
long ones do, and meet the same minimum counts of their scenario.

=============================  ==============================  ==================================
Test in ``make test``          Length                          Earlier length, target
=============================  ==============================  ==================================
``e2e_loop_switch_small``      closed from epoch 2, open from  ``e2e_loop_switch_long_small``,
                               epoch 4, to epoch 4 (26 ms)     open from epoch 6, to epoch 7
                                                               (38 ms), ``make loops-long``
``top_acq_start_small``        one tracking record             ``top_acq_start_records_small``,
                                                               three records, ``make rated``
``e2e_e1_pilot_small``         three records (14 ms)           ``e2e_e1_pilot_records_small``,
                                                               five records (22 ms), ``make rated``
``rated_large``                3.5 ms of traffic, two slews    ``rated_long_large``, 45 ms and 12
                                                               slews, ``make rated`` (the earlier
                                                               5.5 ms run is not kept)
=============================  ==============================  ==================================

These changes were measured one or two runs at a time with ``dv/run_test.sh`` on the shared
8-core machine at a load average of 15 to 23 from other jobs, as listed in the following table.
The earlier figures are those of the tables below, at a load average of 23 to 28, so the
processor seconds are the figure to compare. The channel bench was built with two jobs and
without the compiler cache.

=====================================  ===========================  ===========================
Build or test                          Before                       After
=====================================  ===========================  ===========================
Channel bench build                    full size, root file         two lanes and 64 channels,
                                       optimized: Verilator about   root file plain: 134 s
                                       7 min, C++ stopped after     Verilator, 157 s C++, 268 s
                                       14 min on the 17 MB root     of processor
                                       file
``ctx_commit_next_race``               not run at full size         365 s, 216 s of processor
                                       (limit 2,400 s)
``sched_resume``                       not run at full size         397 s, 137 s of processor
                                       (limit 1,500 s)
``e2e_loop_switch_small``              37 ms, 2,123 s, 635 s of     25 ms, 525 s, 264 s of
                                       processor                    processor, 863 records
``e2e_e1_pilot_small``                 20 ms, 574 s, 183 s of       12 ms, 155 s, 122 s of
                                       processor                    processor, 3 records
``top_acq_start_small``                28 ms, 885 s, 427 s of       20 ms, 241 s, 200 s of
                                       processor                    processor, 6 records
``rated_large``                        7 ms, 861 s, 309 s of        5 ms, 283 s, 172 s of
                                       processor                    processor, 262 records (root
                                                                    file plain)
=====================================  ===========================  ===========================

The other ten tests on the channel bench at two lanes passed in 0 to 149 s each, 330 s of
processor in all. The row marked root file plain was run on a ``tb_top`` build with its root file
compiled plain, which this change does not keep, so it overstates the processor time by about a
third (``top_acq_start_small`` took 270 s of processor on the small build of that kind). Those builds took 316 s Verilator and 331 s C++ (small) and 232 s and 654 s
(large, 783 s of processor), with four jobs and without the compiler cache, against 155 s and
528 s for the small build with its root file optimized and the shared compiler cache empty at
the start. The mutant rows whose catching test now runs on the channel bench at two lanes (m29,
m70, m71, m72, m82 and m89) were each run with ``dv/mutants/run.sh ID`` and killed, in 353 s to
about 840 s per row. The scheduling of ``make test`` was run on three unit tests only
(``reg_header``, ``meas_epochs``, ``meas_small``). The whole suite, ``make ci`` and ``.ci/run``
were not run with these changes, and ``.ci/run`` held to two cores was not measured.

The shared builds were measured as listed in the following table.

=====================================  ==========  ==========  =================================
Build                                  Verilator   C++         Conditions
=====================================  ==========  ==========  =================================
Small ``tb_top``, bench objects plain  309 s       233 s       four jobs, clean clone, beside a
                                                               ``.ci/run``
Small ``tb_top``, all optimized        704 s       2,548 s     two jobs, in a ``.ci/run``
Large ``tb_top``, all optimized        972 s       2,642 s     two jobs, in a ``.ci/run``
Large ``tb_top``, all optimized        291 s       787 s       four jobs, bench objects from an
                                                               earlier partial build's cache
=====================================  ==========  ==========  =================================

All 22 large-build tests of ``make test`` passed on the large shared build, and all 188 tests of
``make test`` passed or were known in the ``.ci/run`` before landing, whose test stage took
5,865 s with the optimized bench objects and the earlier test order. The large shared build with
plain bench objects was measured only with its root file plain as well (above). The earlier figures at a load average of 23 to 27
follow.

The small-build tests were run on the second small ``tb_top`` build at the same load, four at a
time, with the results listed in the following table. The simulation seconds are wall time.

=====================================  ==========  ===========
Test                                   Simulation  Result
=====================================  ==========  ===========
``e2e_core_reset_small``               157 s       pass
``e2e_cw_notch_small``                 130 s       pass
``e2e_cw_open_small``                  86 s        known issue
``e2e_e1_pilot_small``                 674 s       pass
``e2e_l5_small``                       148 s       pass
``e2e_pulses_small``                   100 s       pass
``e2e_soft_reset_small``               96 s        pass
``rated_small``                        488 s       pass
``top_acq_share``                      43 s        pass
``top_acq_small``                      41 s        pass
``top_cadence_small``                  1 s         pass
``top_hist_agc_small``                 29 s        pass
``top_isolation_small``                0 s         pass
``top_reset_small``                    3 s         pass
``top_ring_overrun_small``             141 s       pass
``top_ring_small``                     8 s         pass
``top_soft_reset_small``               2 s         pass
``top_time_small``                     20 s        pass
=====================================  ==========  ===========

The large build of the separate end-to-end bench was measured both ways on the same generated C++, compiled at the same time on one machine.

=====================================  ================  ================
Measurement                            ``-O1``           ``-O0``
=====================================  ================  ================
Compile of the large build, 2 jobs     860 s             413 s
150,000 clocks of the soft-reset run   77 s of CPU       over 227 s of CPU
=====================================  ================  ================

The large-build tests simulate more than 60 ms of signal in all, so the slower simulation at
``-O0`` costs far more than its faster compile saves, and the build stays at the default ``-O1``. With
the default grouping of the generated C++ into two files, the ``-O1`` compile had built 11 of 106
objects after 7 minutes and was stopped.

The measured times are listed in the following table. They were taken on an 8-core machine with
a load average of 23 to 28 from other jobs, so the CPU time of a simulation is the steadier
figure. A build row gives Verilator's wall time for elaboration, conversion and C++ compile with
two jobs, and a test row gives the simulated time and the wall and CPU time of the simulation
alone.

=====================================  ==========  =========  ==========  ==========
Build or test                          Simulated   Wall time  CPU time    Result
=====================================  ==========  =========  ==========  ==========
Large build (12 + 124 + 1,243 s)       --          1,390 s    --          built
Small build (7 + 202 + 706 s)          --          922 s      --          built
``e2e_e5a_large``                      5 ms        461 s      169 s       pass
``e2e_two_partitions_large``           5 ms        481 s      179 s       pass
``e2e_soft_reset_large``               4 ms        264 s      159 s       pass
``e2e_commit_race_large``              2 ms        193 s      92 s        pass
``e2e_isolation_large``                6 ms        428 s      215 s       pass
``e2e_l5_small``                       5 ms        81 s       41 s        pass
``e2e_e1_pilot_small``                 20 ms       574 s      183 s       pass
``e2e_pulses_small``                   5 ms        118 s      46 s        pass
``e2e_cw_notch_small``                 5 ms        125 s      46 s        pass
``e2e_soft_reset_small``               4 ms        67 s       39 s        pass
``rated_small``                        8 ms        304 s      85 s        pass
``rated_large``                        7 ms        861 s      309 s       pass
``rated_isolation_small``              7 ms        174 s      113 s       pass
``e2e_admission_large``                3 ms        132 s      94 s        pass
``e2e_core_reset_small``               6 ms        108 s      50 s        pass
``e2e_core_reset_large``               6 ms        247 s      170 s       pass
``top_acq_start_small``                28 ms       885 s      427 s       pass
``e2e_cw_open_small``                  5 ms        --         --          known issue
``e2e_loop_switch_small``              37 ms       2,123 s    635 s       pass
=====================================  ==========  =========  ==========  ==========

The large build simulates at about 27 us of signal per second of CPU and the small build at about
100 us. After a later merge of the RTL, the two builds took 792 s and 673 s at a lower load, and
the small-build tests above except ``e2e_e1_pilot_small`` were run on it with the results
shown, and ``e2e_admission_large`` and ``e2e_core_reset_large`` were run only on it. After the
last merge, ``rated_small``, ``e2e_core_reset_small`` and ``e2e_soft_reset_small`` passed again.
``e2e_loop_switch_small`` was run once, on its own build of 1,990 s (213 s Verilator and 1,777 s
C++) at a load average of about 25.
The rows of ``e2e_soft_reset_large`` and ``e2e_commit_race_large`` were measured later, on a build
that took 979 s, after the change of the tracking processor's busy bits. The row of
``rated_isolation_small`` was measured on a small build that took 1,990 s at a load average of
about 25, and no other test was run on that build. The tests that were not run are listed in the
README's known issues.

The rows of ``e2e_cw_open_small`` above are of its earlier form with one channel. In its present
form of 48 channels it simulates 14 ms in 266 s of wall time and 159 s of CPU time, and it
passed. ``e2e_cw_notch_pooled_small`` (``make rated``) runs the same samples with notch 0 on in
267 s of wall time and is a known issue. Both were run two at a time on a small build of 594 s
(217 s Verilator and 377 s C++) at a load average of about 14.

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

Secondary-Code Switch
=====================

The unit tests of the switch that lets a pilot integrate across primary periods are listed in
the following table. The loop bench runs that close the switch around the lane model are given
in section `Loop Tests`_.

========================  ==========================================================================
Test                      Case and check
========================  ==========================================================================
``cluster_sec_switch``    Five channels with held secondary codes (E1 twice, an open-loop E1, L5,
                          and E5a with its codes on from the start) switched or placed again by
                          update entries, together with a forward jump, a backward jump, a slew
                          at the same epoch start, an index above 100 and an entry whose epoch
                          starts in open loop. Every dump, including ``sec_on``, is bit-exact
                          against the C++ lane model.
``ctx_sec_interval``      Word 6 refused at START for 0.6 ms, then accepted with two periods.
                          On the running channel a staged word 6 of one period is refused at the
                          commit with INTERVAL and leaves no command, three periods pass and reach
                          the restores from the command's epoch on, and a commit without a staged
                          word 6 is not checked.
``trk_sec``               E1-like pilot with a 5-chip code on two channels. From the sync dump,
                          which the bench derives from the signs of its plan, every entry and
                          record has ``sec_set`` and the index of epoch k + 2 until the first
                          dump with ``sec_on``. Wiped dumps keep the index, use the polarity for
                          the phase and four quadrants for the FLL. On the second channel the
                          entry's epoch is open loop, so the new state has no sync and ``pure``
                          stays 0. All records and entries are also bit-exact against the
                          testbench model.
``ctx_switch_setup``      Switch setups refused at START with CODE and code check status SWITCH:
                          a secondary code on a generator of another primary length, CM/CL
                          interleave, a 25-chip code under a sync length of 20 or 0, and two
                          periods per dump. The same channel is accepted with each rule kept,
                          without ``sec_wait``, with four codes of 20, 100, 4 and 100 chips under
                          100, and with a code on a generator that is off. On the running
                          channel a staged sync length of 20 is refused at the commit, 50 is
                          accepted and reaches word 8, and a staged word 6 of three periods is
                          accepted. Expected results come from the model's rules.
========================  ==========================================================================

The testbench model of ``trk_sec`` (``dv/tb/trk/sn_trk_model_pkg.sv``) was extended for
``sec_on`` and ``sec_set`` together with the RTL, so for these fields the independent checks are
the ones derived from the plan.

Measurement Capture in a Slew
=============================

The tests of captures in a slewed span are listed in the following table. Both compare every
dump with the C++ lane model.

========================  ==========================================================================
Test                      Case and check
========================  ==========================================================================
``cluster_slew``          A slew of 30,011 samples over one epoch while the previous dump waits,
                          and a slew of 103,208 samples with a rate change. The epoch in the span
                          is captured without phases.
``cluster_slew_epochs``   A C/A channel slews 60,000 samples at epoch 2 among five epochs spaced
                          25,000 to 50,000 samples, two of them in the span. The bench counts the
                          epochs of every dump of the channel (one for a capture with phases, the
                          code epoch field for one without) and requires that every epoch whose
                          sample lies between the channel start and its last dump is counted
                          exactly once, with at least one capture without phases.
========================  ==========================================================================

Acquisition Tests
=================

The acquisition tests take their expected values from Python models written from the
acquisition specification: the FFT model (``dv/model/acq/acq_fft_model.py``), a radix-2^2
recursion with the specified rounding and frame scaling, and the job model
(``dv/model/acq/acq_model.py``), which predicts the peak list and noise sum of a job. The
detection rate is judged against a third model (``dv/model/acq/acq_float_model.py``), which runs
the same search in double precision with exact mixing, an unquantized replica and a
floating-point FFT. Stimulus is generated at test time into the test's build folder. The
bench's memory model decides each burst in the clock after it is taken and, as the DMA read
engine does, answers a burst decided while its partition is in soft reset with error beats. In
every soft-reset test the bench checks that the engine reports the partition idle within the
drain bound of the specification and never while a burst of the partition is open. The bench's
code SRAM model accepts a read as ``sn_cs`` does, in the first acquisition slot after the
request has been present for one clock, with the slot counter at 0 in the first clock after
reset and the frame of the build (``+code_frame`` lengthens it), and it checks the region
against the split of the clock before that slot. The tests are listed in the following table.

==============================  ==========================================================================
Test                            Case and check
==============================  ==========================================================================
``acq_fft_model``               The FFT model against the double-precision DFT at every size and three
                                scales, both directions, within a stated rounding bound.
``acq_fft``                     85 frames, 17 at each size from 1,024 to 16,384 points, in random
                                direction: full scale, zero, tiny, impulse, tone and one random frame at
                                every scale from 2 to 13, so every stage is seen scaled and unscaled. Input
                                stalls and flush gaps are random. Every output point, index, exponent and
                                frame tag is compared with the model.
``acq_e1``                      One E1 CBOC pilot snapshot at 48 dB-Hz, 16,384 points, 17 bins. The record
                                is compared word for word with the job model, the largest peak must lie
                                within half a point of the generated delay and within one bin of the
                                generated Doppler, and the clocks per bin and per job must meet the limits
                                of the specification. The memory model applies random backpressure and gaps.
``acq_share``                   Partitions A and B with weights 3 and 1 and two queued jobs each. Every
                                record is compared with the job model, and the bins served while both have
                                work must meet the sharing bound of the specification.
``acq_reset``                   B is soft reset while its first job is in its Doppler bins and a second
                                waits, then gets a new job. A has a job running, a job whose reads are
                                answered with errors and a job whose snapshot is too short. The abandoned
                                jobs must write nothing, the others must match the job model, and the error
                                records must carry status 1 and 2 with no peaks.
``acq_reset_prologue``          The same with the soft reset of B in the signal part of its first
                                prologue, while snapshot bursts are outstanding.
``acq_reset_replica``,          The same with the soft reset of B while the code replica of its first
``acq_reset_flush``,            job is transformed, in the flush that follows its first prologue, in the
``acq_reset_turn_end``,         flush at the end of a turn of bins after at least five bins, and while the
``acq_reset_record``            record of its first job is offered and held back by B's peak ring for
                                eight clocks.
``acq_reset_reads``             One partition's job of 1,024 points, one block and six bins is served
                                while a job of four bins of the other partition waits. The first
                                partition is soft reset at every fourth clock from its first read request
                                until its snapshot reads have ended, and then in the clock in which it
                                presents each of its read requests, alternating between A and B. The
                                reset is held as the register unit holds it. The reset job must write
                                nothing, the waiting job's record must match the job model, and the
                                trials must include resets with a burst open, with a request held and
                                with bursts refused.
``acq_rate``                    50 seeded E1 CBOC pilot trials at 48 dB-Hz. Every record is compared with
                                the job model, and the detection rate must lie within five points of the
                                float model's rate (section 3.1).
``acq_false_alarm``             20 trials of noise alone with the job of ``acq_rate``. Every record is
                                compared with the job model, the false alarms at the threshold must agree
                                with the float model's within one trial, and the mean peak-to-mean ratio
                                must lie within 1% of the float model's (section 3.1).
``acq_groups``                  A and B each get a job of 1,024 points, one coherent block, two groups and
                                one bin, and after its record a job of one group. Every record is
                                compared with the job model, with the assertions on.
``acq_groups_reset``            B's job of two groups and 40 bins is soft reset while the power stage
                                is in the second group of a bin, then A and B get a job of one group
                                each. B's first job must write nothing and the others must match the
                                job model, with the assertions on.
``acq_region``                  Nine submissions of A and B against the code regions: inside, one word
                                past the split, below B's split, past the end of the SRAM, exactly up to
                                the split and in the pilot SRAM with its own split. Refusal codes come
                                from the job model's submission check, and every accepted job, in this
                                and the other engine tests, must leave the code of its partition's last
                                refusal in place. After a job of A is accepted, the data split is moved
                                below its code, so its reads fail and its record must carry status 3 with
                                no peaks, while B's job on the same words runs. The code SRAM model
                                answers with ``error`` as ``sn_cs`` does.
``acq_code_slot``               One job of 16,384 points, one block, one group and one bin, BPSK,
                                ``resample_rate`` 0xFFFFFFFF and ``code_rate`` 0x7F01FC08 on a 4,092-chip
                                code, so a 64-chip word lasts 129 points. The record is compared with the
                                job model, and the clocks from the submission to the record must meet the
                                job limit of the specification, which the bench computes with R rounded
                                up. The reads must follow the code from word 0: the first word and the
                                word after it, then one at every later word entry of the chip, the last of
                                which may be left out. From the third read on each must be requested
                                exactly as the chip enters a word, so that no point is held up after the
                                first word.
``acq_code_rates``              Sixteen jobs of A and B, checked as in ``acq_code_slot``, with the frame of
                                the large build (6 clocks): words of exactly 128 to 134 points and the
                                rate of ``acq_code_slot`` at 4,096 points, words of 128.5 to 133.6 points
                                on codes of 5, 16 and 64 words that wrap within the job, and slower rates
                                down to a job that stays in word 0, at 1,024 points. Requests must be
                                first presented in every slot of the frame.
``acq_code_rates_small``        The same in the small build (frame of 3 clocks), with words of exactly 128
                                to 131 points at 4,096 points.
``acq_code_short_word``         21 jobs of A and B, one block, one group and one bin, on codes whose last
                                word holds 1 to 3 chips (129 to 131 chips at 1,024 and 4,096 points, 4,097
                                to 4,099 chips at 16,384 points) or, at the bound below, 4 and 5 chips,
                                with ``code_rate`` from 2^31 down to words of 134.3 points. Fourteen jobs
                                run in the frame of 6 clocks and seven in a frame of 3 clocks, to which
                                the code SRAM model is switched between jobs while no read is owed, with
                                the large build's engine in both. Records, job limit and read order are
                                checked as in ``acq_code_slot``. The clock of a point is not seen at the
                                ports, so the wait is inferred from the reads. Read r from the third on is
                                requested as the chip enters word entry r - 1, and the clocks between the
                                first presentation of reads r - 1 and r, less the points between entries
                                r - 2 and r - 1, are taken as the wait at entry r - 1. That wait must be
                                0, except at an entry into word 0 after a last word of fewer than F + 4
                                points, where it may be up to F + 2 clocks. Last words of exactly F + 4
                                points (133 chips in the frame of 6, 131 chips at 134.3 points per word in
                                the frame of 3) and longer must not wait. The read of word 0 after a short
                                last word must be first presented in every slot of both frames. A wait at
                                the last word entry of a job, where the read ahead is left out, shows only
                                in the job clocks. ``make test-acq_code_short_word`` measured a largest
                                wait of 8 clocks in the frame of 6 and 5 in the frame of 3.
``acq_code_reached``            A's data split is moved after the acceptance of its job below words that
                                the chip reaches, and for a second job onto the last word it reaches. Both
                                records must carry status 3 with no peaks. A job of A and a job of B on
                                the words that A lost must then match the job model.
``acq_code_ahead``              The pilot split, and for a second job the data split, is moved after the
                                acceptance of A's job onto the word after the last one its chip reaches.
                                Both records must match the job model with status 0, and the error answers
                                of exactly those two words read ahead must be seen and dropped.
``acq_code_one_word``           Codes of 1, 37 and 64 chips must be read exactly once per job, and codes of
                                100 and 128 chips, whose two words the replica holds together, exactly
                                twice, while the chip wraps through them. Every record must match the job
                                model.
``top_acq_large``,              Through ``sn_top``: a GPS L1 C/A signal at 48 or 50 dB-Hz is played into
``top_acq_small``               the L1/E1 port, 193 ring words are captured into a buffer in partition
                                A's window, and the capture record is checked against the request, with
                                zeros after the odd last word and nothing written past the last block.
                                A job of 2,048 points and 7 bins that names the buffer in place is
                                submitted through the ``ACQ_*`` registers after a refused job of 512
                                points, and the peak record is compared word for word with the job model
                                run on the captured samples. The largest peak must lie within half a point
                                of the generated delay and within one bin of the generated Doppler.
                                Counters, ``ACQ_STATUS``, the ``acq_done`` and ``snapshot_done`` interrupts
                                and the absence of any record or interrupt on partition B are checked.
``top_acq_share``               Through ``sn_top`` (small build): weights 3 and 1 on the lock page, a
                                noise snapshot in both memory windows and one code in both code regions.
                                B's job on A's code words is refused with REGION, A fills its queue with
                                four jobs of 16 bins and a fifth is refused with FULL, then B queues four
                                jobs of 8 bins. The host polls ``ACQ_BINS_SERVED`` of both pages, and from
                                B's first job until one partition is done the bins must meet the sharing
                                bound of the specification. All eight records must match the job model.
``top_acq_reset``               Through ``sn_top`` (large build): B's first job is in its bins and its
                                second waits when B's page writes ``SOFT_RESET``. B must end with no
                                queued job and no record, A's job in service must write the record of the
                                job model, and a job of B submitted after the reset must do so too.
``top_acq_reset_read``          Through ``sn_top`` (small build): A's page writes ``SOFT_RESET`` just after
                                an AR of A's snapshot reads is accepted, with B's job queued and a memory
                                that holds its first R beat for 40 clocks at least, so a burst of A is
                                open when the reset starts. The reset must end, B's record must match the
                                job model, and so must A's job submitted after the reset.
``top_acq_code_slot_large``     Through ``sn_top`` (large build): an E1 signal is played into the L1/E1
                                port, 129 ring words are captured into A's window and a 4,092-chip code
                                is loaded through A's code window. The memory takes every transfer at
                                once and answers a read 3 clocks and a write burst 4 clocks after it. A
                                submits the only job in the engine: 16,384 points, C and M of 1, one bin,
                                BPSK, ``resample_rate`` 0xFFFFFFFF, ``code_rate`` 0x7F01FC08 (a code word
                                lasts 129 points) and threshold 0. The job time runs from the clock in
                                which the page performs the ``ACQ_SUBMIT`` write, the clock after the
                                port takes it, to the clock in which the memory takes the AW of the peak
                                record's burst. The record's arrival at the DMA engine is not seen at the
                                ports, so the DMA engine's own delay is counted as well. The time must
                                not exceed the job limit of the specification, which the bench computes
                                from the job's fields (83,181 clocks). The record must go to slot 0 of
                                the peak ring with the AW ID of A's peak class, carry type 3, partition
                                A, the job's tag, status 0, four peaks, 2^14 points, one bin and 16,384
                                cells, and match the job model word for word.
==============================  ==========================================================================

Read Beats in a Soft Reset
--------------------------

The DMA read engine once took and dropped the R beats, and the error beats of refused requests,
of a partition in soft reset, while the acquisition engine waits for every owed beat before it
leaves its abort state. The runs before and after the change of ``sn_dma_read.sv`` are listed
in the following table. Before the change means the same tests and benches on the tree with the
former ``sn_dma_read.sv``.

========================  ==============================================  ==============================
Test                      Before the change                               After the change
========================  ==============================================  ==============================
``dma_reads``             fail: four 16-beat bursts of B in flight and    pass, soft reset of 594 clocks
                          three requests refused, 77 beats owed and 0
                          shown when the soft reset ended
``acq_reset_reads``       pass, because the bench's memory model shows    pass
                          every owed beat, as the specification asks
``top_acq_reset_read``    fail: the write of ``SOFT_RESET`` completed 10  pass, soft reset ended within
                          clocks after an AR of A with one read of A      2,083 clocks of the write, B's
                          still open, and the read of ``SOFT_RESET`` got  and A's records exact
                          no ``arready`` within the host model's 20,000
                          clocks
========================  ==============================================  ==============================

``make test-acq_reset_reads`` ran 1,608 trials, 246 of them with a burst of the reset partition
open, 27 with a request held and 82 bursts refused. The longest time from the start of a soft
reset to idle was 2,092 clocks, against the drain bound D = 3,136 of the specification for
n = 10 and M = 1. The other soft-reset tests of the engine (``acq_reset``, ``acq_reset_prologue``,
``acq_reset_replica``, ``acq_reset_flush``, ``acq_reset_turn_end`` and ``acq_reset_record``)
check the same bound at one placement each, in the bins and in the other states of a job. A
reset early in a Doppler bin is the longest case, because the rest of the bin streams before
the transform is flushed. It was run once outside the suite, with the sweep of
``acq_reset_reads`` extended over the whole job at every seventh clock: 3,260 trials stayed
within the bound, and the longest time printed was 2,979 clocks, for a reset early in a bin.
The last trial of that run placed the reset after the job's record had been taken and so
failed the bench's check that the reset job writes nothing, which is why the extension is not
in the suite.

Code Reads in a Soft Reset
--------------------------

A soft reset that started while the replica waited for the acquisition slot once withdrew the
code read request in the engine's abort state. ``acq_reset_code_reads`` places the soft reset
of one partition at successive clocks from the first code read of its job (1,024 points, six
bins), with the bench's code slot lengthened to 32 clocks (``+code_frame=32``), while a job of
four bins of the other partition follows it. The bench's code SRAM model checks in every test
that a request is held with its payload until ``ready`` and that no partition is reported idle
while a code read of it is presented or answered. The test also checks the drain bound, that
the reset job writes nothing and that the other job's record matches the job model. The runs
before and after the change of ``sn_acq_replica.sv`` are listed in the following table.

==============================  ==========================================  ==================================
Test                            Before the change                           After the change
==============================  ==========================================  ==================================
``acq_reset_code_reads``        fail: soft reset of A in the clock of its   pass, 15 trials, 10 with the
                                first code read, and the request dropped    request held and 3 with the answer
                                without ``ready`` in cycle 16, in the       owed, longest 2,093 clocks to idle
                                abort state                                 against D = 3,136
``top_acq_sweep_a_small``       fail: ``AcqHeld`` in ``sn_cs_code_ram``     pass, 200 placements, longest soft
                                (section Soft Reset in the Snapshot Reads)  reset 2,095 clocks against 3,136
``top_acq_sweep_b_small``       as for A                                    pass, 200 placements, longest
                                                                            2,095 clocks
``top_acq_sweep_random_small``  not run                                     pass, 17 placements, longest
                                                                            2,088 clocks
==============================  ==========================================  ==================================

Before the change means the bench of this test on the former RTL. The sweep outcomes before it
are given in the section Soft Reset in the Snapshot Reads, Ring Activation and Peek Index.
``make test-acq_e1`` measured 16,385 clocks per bin and 426,512 clocks per job on that RTL.

Detection Rate
--------------

Each trial of ``acq_rate`` is a 4 ms snapshot at 24.552 Msps with its own seed
(``acq_rate_e1_trial_00`` to ``acq_rate_e1_trial_49``), a random PRN from 1 to 50, a random
Doppler inside the searched bins and a random code delay placed on a whole transform point. The
pilot secondary code and the data symbols are modulated, so a snapshot can hold a sign change.
The job searches 8,192 points at 2.048 MHz with C and M equal to 1, a code rate that fits one
4,092-chip code exactly into the transform, and 9 bins of 250 Hz from -4 to 4. The threshold
field of the job is 0, so all four peaks are reported. The C/N0 of 48 dB-Hz was chosen with the
float model alone, and the generator stops when the float model passes in fewer than 40% or more
than 90% of the trials.

Both models are judged on the ratio of the largest value to the mean value of the 73,728 cells.
For the RTL this is 16 times the largest peak times the cell count over the noise sum of the
record, because the noise sum is taken before the shift by 4. The ratio threshold of 15.808 is
the one that noise alone, with exponential cell values, exceeds in 1% of jobs. It is computed in
the same way for both models. A trial is a hit when its largest peak passes the threshold within
half a point of the true delay and within one bin of the true Doppler. An RTL peak that passes
the threshold elsewhere fails the test unless the float model has such a peak in the same trial.
The bench prints a table of every trial and the lists of misses of both models.

The results of ``make test-acq_rate`` and ``make test-acq_false_alarm`` are given in the
following table. With the build reused, ``acq_rate`` took 1 min 53 s and ``acq_false_alarm``
59 s, of which 29 s and 12 s are stimulus generation.

============================================  ==============  ==============
Quantity                                      Float model     RTL
============================================  ==============  ==============
Trials detected, 50 trials at 48 dB-Hz        30              30
Detection rate                                60.0%           60.0%
False alarms, 20 trials of noise alone        0               0
Mean ratio against the float model            (reference)     -0.69%
============================================  ==============  ==============

The two models miss 19 trials in common. The float model misses trial 0 (ratio 14.91, 15.88 in
the RTL), and the RTL misses trial 5 (15.57, 16.08 in the float model). Trial 23 is missed by both models with a ratio above 20
because its largest peak lies 1.07 bins from the true Doppler, which a sign change of the pilot
inside the snapshot can cause.

``acq_false_alarm`` runs the same job on 20 snapshots of noise alone (seeds
``acq_false_alarm_trial_00`` to ``acq_false_alarm_trial_19``) and compares every record with the
job model. The false alarms of the two models at the threshold may differ by at most one trial,
which is the five points of the detection rate. Twenty trials cannot resolve a rate of 1%, so
the test also bounds the mean of the RTL's ratio over the float model's ratio, trial by trial, to
1%. At 73,728 cells a ratio 1% high moves the false-alarm rate at the threshold from 1.0% to
1.2%, and the truncated noise sum of the earlier arithmetic raised the ratio by about 2%. Single
trials differ by up to 8%, because the noise cells of the inverse transform hold only about
16 units of V and the peak falls on different cells in the two models.

Loop Tests
==========

The loop bench (``dv/tb/loops/tb_loops.sv``) holds the RTL ``sn_trk`` and ``sn_ctx`` of the large
build and runs one channel through them. The bench takes the place of the scheduler and the lane.
It issues every job, takes the restore, runs the job in the C++ lane model
(``dv/model/sn_model_lane.cpp``, which the ``cluster_`` tests hold bit-exact against the RTL lane),
hands the dump to the tracking processor and writes the context back. The lane model applies the
update entry that the store restores, so the loops are closed through the RTL. Every record and
update entry is compared bit for bit with the fixed-point record and loop model
(``dv/model/sn_model_record.cpp``), and the lane context beats written back must come back
unchanged in the next restore.

The samples are 2-bit samples of one E1 or E5 signal, written by ``dv/gen/loopsig.py`` into the
test folder at test time. The double-precision model (``dv/model/sn_loop_model.py``) closes the
same loops on the same samples with its own correlator, which uses exact carrier phasors, exact
CBOC weights and AltBOC sideband phasors and no accumulator limits. Its update of dump k is applied
at the start of epoch k + 2, as in the design. The bench compares the code phase (chips) and
carrier phase of the two at each epoch start of the RTL run, with the double-precision model's
NCOs extrapolated from its own epoch start to the same sample. With ``+model_only`` the bench
closes the loops in the fixed-point model alone, which checks the two models against each other
with no RTL in the loop.

The loop settings of the tests are derived from the bandwidths in the following table. Gains
follow the usual second- and third-order loop filters for the dump interval T, and the code loop
gain uses the slope of the normalized early-minus-late discriminator of the signal's replica.

==================  ==========  ==========  ============================================
Setting             E1 pilot    E5 AltBOC   Notes
==================  ==========  ==========  ============================================
Dump interval T     4 ms        1 ms        One period of the pilot code
PLL                 10 Hz       15 Hz       Second order, third order in the ramp test
Code loop           1 Hz        2 Hz        First order, carrier aided
FLL assist          off         off         5 Hz, first order, in the FLL test
Early, late         1/16 chip   1/16 chip
Very early, late    1/2 chip    1/2 chip    On the side peaks of the BOC check
``avg_shift``       4           4
Phase lock          0.4         0.4         Threshold on cos 2 phi
Code lock           0.5         0.5         Threshold on the SNR of one dump
BOC check           1.0         off         Ratio of very-early or very-late to prompt
SNR scale           1.135       1.135       Inverse of the 2-bit loss at a 1 sigma threshold
==================  ==========  ==========  ============================================

The secondary-code tests of the BPSK codes (E5a, E5b, L5 and E6) use a BPSK signal with the data
code in I and the pilot code in Q, at the E5 port's 49.104 Msps (E6 at 24.552 Msps), with the E5
AltBOC settings of the table. Data symbols start with the secondary code. For a data code the
prompt taps and sync use the data generator and the carrier loop is a Costas loop.

The set C/N0 of the C/N0 tests is that of the pilot component, because the pilot taps correlate
the pilot alone and it carries half the signal power. The estimate is the mean of
``snr / 2^16 / T`` over 100 dumps from epoch 20, converted to dB-Hz. The bench sets ``snr_scale``
to the inverse of the SNR loss of its 2-bit samples (0.881 at the generator's threshold of one
noise sigma), computed from the Gaussian formula of the tracking section.

The secondary-code switch tests start the channel with ``sec_wait`` set, one primary period per
dump and the gains of the table. The bench acts as the host does. When the first record with
``sec_on`` is that of epoch s, it stages ``dump_periods`` K and the gains for K periods (PLL
bandwidth 5 Hz, because the PLL of the table is poorly damped at 20 ms with the update applied two
epochs after its dump) and commits a command
for epoch s + 2. Before it issues that epoch it waits for the record of epoch s + 1, so that the
last short dump is processed with the gains it was integrated for. In the lost-entry test the
bench commits open loop for the epoch in which the first entry with ``sec_set`` would apply and
closed loop for the epoch after it. The double-precision model follows the same host rules on its
own records. Besides the bit-exact records and entries (``sec_set`` and ``sec_index`` included),
every record's ``sec_on`` must equal the double-precision model's, and its ``sample_count`` must be
within 2 samples of that model's and within 0.01% plus 32 samples of K periods at the configured
code rate, with K = 1 before the command.

The loop tests are listed in the following table. Tests in ``dv/tests/long/`` run longer than the
per-landing suite allows and are run by ``make loops-long``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case and checks
   * - ``loops_e1_open``
     - E1 pilot in open loop for 10 epochs. Records and null update entries bit-exact.
   * - ``loops_model_e1``, ``loops_model_e5``
     - 100 epochs with the loops closed in the fixed-point model alone, against the
       double-precision model.
   * - ``loops_e1_closed``, ``loops_e5_closed``
     - 60 closed-loop epochs at 45 dB-Hz. Records and update entries bit-exact, estimates within
       0.002 chip and 2 degrees rms of the double-precision model.
   * - ``loops_accuracy_e1``, ``loops_accuracy_e5`` (long)
     - The same over 1,000 epochs.
   * - ``loops_cn0_e1_45``, ``loops_cn0_e1_35``, ``loops_cn0_e5_45``, ``loops_cn0_e5_35``
     - C/N0 estimate within 1 dB of the set value. The 35 dB-Hz runs skip the accuracy comparison.
   * - ``loops_boc_late_e1``, ``loops_boc_early_e1``
     - E1 pilot started half a chip late or early, on a side peak, with the BOC check on. Exactly
       one jump in 60 epochs.
   * - ``loops_ramp_e5``
     - Doppler ramp of 100 Hz/s for 500 epochs on the third-order PLL.
   * - ``loops_fll_e5``, ``loops_fll150_e5``
     - Carrier error of 250 Hz or 150 Hz at the start, FLL assist on, 300 epochs. Phase lock
       reached and held from epoch 290 at the latest. Estimates are compared from epoch 200,
       after the pull-in, because during the pull-in the two models take different paths.
   * - ``loops_step_e1``
     - C/N0 step from 45 to 30 dB-Hz at epoch 100 and signal loss at epoch 200. Code lock holds
       before the loss and drops after it, and from then on every entry is null. Estimates are
       compared over the first 200 epochs.
   * - ``loops_sec_e1``
     - E1 pilot started with ``sec_wait`` set, so the lane holds its secondary codes while the
       loops sync to the 25-chip code, which the signal leads by seven chips. Sync by epoch 90,
       and from sync until the codes come on every record's secondary index is that of the
       signal. The switch follows two epochs after sync, with one period per dump throughout.
   * - ``loops_sec_e5ai``, ``loops_sec_e5bi``, ``loops_sec_l5i``
     - Sync on the data code with a Costas loop: E5a-I (20 chips), E5b-I (4) and L5 I (10),
       seven chips off. Sync within 10 epochs of the double-precision model's, index checked.
   * - ``loops_sec_e5aq``, ``loops_sec_e5bq``, ``loops_sec_e6c``, ``loops_sec_l5q``
     - Sync on the pilot code with the pure PLL after sync: E5a-Q, E5b-Q, E6-C (100 chips) and
       L5 Q (20), seven chips off, checked as above.
   * - ``loops_sec_switch_e1``
     - E1 pilot at 45 dB-Hz, 25-chip code, which the signal leads by three chips. Sync by epoch
       45, codes on by epoch 47, then K = 5 (20 ms) for 25 epochs. Estimates within
       0.002 chip and 2 degrees rms over the whole run and over the 20 ms epochs alone.
   * - ``loops_sec_switch_l5q``
     - The same on L5 Q (20-chip code, 1 ms periods) with K = 20, codes on by epoch 42 and 20
       epochs of 20 ms.
   * - ``loops_sec_switch_lost_e1``
     - The E1 case with the first switch entry meeting an open-loop epoch. The codes must come on
       one epoch later from the repeated entry. The state initialized with the codes on must
       synchronize again, with the pure PLL, by epoch 60. 25 epochs of 20 ms.
   * - ``loops_sec_switch_e1_long``, ``loops_sec_switch_l5q_long`` (long)
     - The E1 and L5 Q cases, ending 100 epochs of 20 ms after the command, with sync and the
       switch by epoch 80 and 82.
   * - ``e2e_e5_altboc_closed_large``
     - E5 AltBOC started in closed loop through ``sn_top``, 6 records bit-exact. The signal's
       code is placed on the channel's first chip at a fixed start sample.
   * - ``e2e_e5_altboc_closed_long``, ``e2e_e1_pilot_closed_long`` (long)
     - The same for 50 closed-loop epochs of each signal.
   * - ``e2e_e5_altboc_closed_20`` (long)
     - The E5 AltBOC case for 20 closed-loop epochs, because the 50-epoch run takes more than 90
       minutes on a loaded machine.
   * - ``e2e_loop_switch_small``, ``e2e_loop_switch_long_small`` (long)
     - The small build's rated mix of 48 channels on both partitions, 75% of its lane. Channel 0
       (E1 pilot, 45 dB-Hz) starts in open loop with its carrier word 40 Hz off the signal. The
       host corrects both NCO rates by a command for epoch 1, stages the same rates as the seeds
       with the loop settings on the running channel and closes the loops from epoch 2, and opens
       them again with its own rates from epoch 4 (epoch 6 in the long run). Every record of
       every channel is bit-exact and on time, and the mode bit of channel 0 follows the host's
       commands through epoch 4 (epoch 7), so that two closed-loop records and one reopened
       record are checked at least.
   * - ``e2e_e1_sec_switch_long_small`` (long)
     - E1 pilot through ``sn_top`` started in closed loop with ``sec_wait`` set and a 25-chip
       code, which the signal leads by three periods. The codes must come on by epoch 47, the loop bench's bound. Once
       the first record with ``sec_on`` has been checked, the host stages K = 5 with its gains
       and commits them for the next epoch that has not started, and two epochs of 20 ms follow.
       Records are bit-exact with ``sec_on`` included, ``sec_on`` is clear before that record and
       set from it on, and every sample count is within 64 samples of its K periods.
   * - ``loops_switch_e5``
     - Open and closed loop switched by commands at eight seeded epochs over 300 epochs. Before
       each switch to closed loop the bench writes the current NCO rates as the seeds.
   * - ``loops_switch_seeds_e5``
     - The same switches with the loops closed again on the seeds written before the start.
   * - ``loops_cold_e1_pilot_45``, ``loops_cold_e6_45``, and ``loops_cold_e1_data_45``,
       ``loops_cold_l5_45``, ``loops_cold_e5a_45`` (long)
     - Cold start (tracking section, Cold Start) at 45 dB-Hz. The generator first runs the
       frequency search over 200 seeded trials (``dv/model/sn_cold_model.py``) and fails when a
       residual Doppler error exceeds 0.1/T. The channel then starts in closed loop from the
       section's worst-case code and Doppler error with its start settings. The double-precision
       model and the RTL must both meet the section's lock criterion. Records and update entries
       are bit-exact. The estimates are not compared, because during the pull-in the two models
       take different paths.
   * - ``loops_cold_e5_45`` (long)
     - E5 AltBOC started from the E5a lobe, in step with its secondary codes, from 0.03 chip and
       10 Hz, checked as above.
   * - ``loops_cold_*_35`` (long)
     - The same six cases at 35 dB-Hz, with the 35 dB-Hz lock limits. ``loops_cold_l5_35`` and
       ``loops_cold_e6_35`` are known to fail, because from 100 Hz the double-precision loops do
       not hold phase lock within the limit. ``loops_cold_e5a_35`` is known to fail in its search
       model (tracking section, Known Issues).

Loop Results
============

The figures below were measured on the large build. The code and carrier figures are the rms
differences between the RTL closed loop and the double-precision model at 45 dB-Hz, over every
epoch of the run. Each row names the make target that measured it.

==================================  ========================  ====================  ====================================
Run                                 Measured                  Target                Make target
==================================  ========================  ====================  ====================================
E1 pilot, 1,000 epochs              0.00009 chip, 0.25 deg    0.002 chip, 2 deg     ``make loops-long``
E5 AltBOC, 1,000 epochs             0.00016 chip, 0.23 deg    0.002 chip, 2 deg     ``make loops-long``
E1 pilot, 60 epochs                 0.00006 chip, 0.14 deg    0.002 chip, 2 deg     ``make test-loops_e1_closed``
E5 AltBOC, 60 epochs                0.00012 chip, 0.12 deg    0.002 chip, 2 deg     ``make test-loops_e5_closed``
Doppler ramp 100 Hz/s, 500 epochs   0.00021 chip, 0.28 deg    0.002 chip, 2 deg     ``make test-loops_ramp_e5``
C/N0 step, first 200 epochs         0.00061 chip, 1.57 deg    0.002 chip, 2 deg     ``make test-loops_step_e1``
C/N0 E1 pilot at 45 dB-Hz           44.51 dB-Hz               45 +- 1 dB-Hz         ``make test-loops_cn0_e1_45``
C/N0 E1 pilot at 35 dB-Hz           35.57 dB-Hz               35 +- 1 dB-Hz         ``make test-loops_cn0_e1_35``
C/N0 E5 AltBOC at 45 dB-Hz          45.33 dB-Hz               45 +- 1 dB-Hz         ``make test-loops_cn0_e5_45``
C/N0 E5 AltBOC at 35 dB-Hz          34.70 dB-Hz               35 +- 1 dB-Hz         ``make test-loops_cn0_e5_35``
FLL pull-in from 250 Hz, from 200   0.00059 chip, 1.57 deg    0.002 chip, 2 deg     ``make test-loops_fll_e5``
FLL pull-in from 150 Hz, from 200   0.00040 chip, 1.19 deg    0.002 chip, 2 deg     ``make test-loops_fll150_e5``
Mode switches, first seeds          0.00045 chip, 1.35 deg    0.002 chip, 2 deg     ``make test-loops_switch_seeds_e5``
E1 switch, 100 epochs of 20 ms      0.00009 chip, 0.18 deg    0.002 chip, 2 deg     ``make loops-long``
L5 Q switch, 100 epochs of 20 ms    0.00086 chip, 0.35 deg    0.002 chip, 2 deg     ``make loops-long``
E1 switch, 25 epochs of 20 ms       0.00017 chip, 0.32 deg    0.002 chip, 2 deg     ``make test-loops_sec_switch_e1``
L5 Q switch, 20 epochs of 20 ms     0.00136 chip, 0.59 deg    0.002 chip, 2 deg     ``make test-loops_sec_switch_l5q``
Lost switch entry, 25 of 20 ms      0.00129 chip, 1.00 deg    0.002 chip, 2 deg     ``make test-loops_sec_switch_lost_e1``
E5 AltBOC in sn_top, 50 epochs      50 records bit-exact      bit-exact, 2.0 ms     ``make loops-long``
E5 AltBOC in sn_top, 20 epochs      20 records bit-exact      bit-exact, 2.0 ms     ``make loops-long``
==================================  ========================  ====================  ====================================

The cold start runs are listed in the following table, with the epoch from which phase lock was
held in the RTL and in the double-precision model and, for pilots, the epoch of secondary sync.
The search column gives the largest residual Doppler error of the 200 trials of the search model
that the test's generator runs. Every record and update entry of these runs was bit-exact.

==========================  ==============  =======================  =========  ===================================
Run                         Search          Lock, RTL (model)        Limit      Make target
==========================  ==============  =======================  =========  ===================================
E1 pilot, 45 dB-Hz          0.027/T         89 (89), sync 81         125        ``make test-loops_cold_e1_pilot_45``
E1 data, 45 dB-Hz           0.027/T         85 (83)                  125        ``make long-loops_cold_e1_data_45``
L5 pilot, 45 dB-Hz          0.018/T         163 (168), sync 186      300        ``make long-loops_cold_l5_45``
E6 pilot, 45 dB-Hz          0.017/T         200 (171), sync 292      450        ``make test-loops_cold_e6_45``
E5a lobe, 45 dB-Hz          0.020/T         155 (150), sync 350      450        ``make long-loops_cold_e5a_45``
E5 AltBOC, 45 dB-Hz         none            98 (97)                  200        ``make long-loops_cold_e5_45``
E1 pilot, 35 dB-Hz          0.068/T         131 (134), sync 148      200        ``make loops-long``
E1 data, 35 dB-Hz           0.068/T         97 (82)                  200        ``make loops-long``
E5 AltBOC, 35 dB-Hz         none            216 (218)                250        ``make loops-long``
==========================  ==============  =======================  =========  ===================================


The 1,000-epoch runs took 19 minutes (E1 pilot) and 26 minutes (E5 AltBOC) of wall time on a
shared machine under heavy load, most of it in the signal generator and the double-precision
model. The 50 closed-loop epochs of E5 AltBOC through ``sn_top`` (``e2e_e5_altboc_closed_long``)
were rerun after the FLL, phase lock and C/N0 changes, before the secondary-code switch was added.
All 50 records were bit-exact, with a worst record latency of 1,161 clocks. The run took 104
minutes of wall time (20 minutes to build and 84 to simulate) on a machine with a load of about
26 on 8 cores. The 20-epoch run (``e2e_e5_altboc_closed_20``), made with the secondary-code switch
in the design, gave 20 bit-exact records with a worst latency of 1,145 clocks, and took 61 minutes
(23 to build and 39 to simulate) under the same load. That run and the loop bench use different sample streams, so their estimates agree through
the fixed-point model that both match bit for bit, not sample for sample. Every record and update entry of every run listed was bit-exact with the fixed-point model,
including the runs that miss a target.

The C/N0 estimates of one seed per row scatter by about 0.4 dB (one sigma) around the set value,
because the noise tap gives one complex value per dump, so a 1 dB bound holds for most seeds but
not for every one. In the FLL runs the design holds phase lock from epoch 266 (250 Hz) and 227
(150 Hz). The phase converges slowly after the frequency pull-in, because the FLL error stays
applied until phase lock is declared and it opposes the frequency offset that the PLL needs to
move the phase.

The switch rows give the epochs of K periods alone, from the command on. Over the whole runs, sync
included, the figures are 0.00009 chip and 0.17 degree (E1, long), 0.00067 chip and 0.28 degree
(L5 Q, long), 0.00011 chip and 0.26 degree (E1), 0.00090 chip and 0.38 degree (L5 Q) and 0.00083
chip and 0.66 degree (lost entry, whose state is initialized at epoch 33 with the codes on and
synchronized again at epoch 58). On L5 Q most of the code difference comes from the first few
epochs after the command, while both loops settle to the new gains.
The long runs took 7 minutes (E1) and 14 minutes (L5 Q) of wall time on the loaded machine, of
which the simulation was 5 and 11 minutes. With the 10 Hz PLL of the table kept for the
20 ms dumps, the long E1 run drifted to 2.9 degrees rms, because both models then ring with a
period of about ten epochs and their noise-driven swings part.

In ``loops_switch_e5`` the store accepts the seeds on a running channel and stages them until
the command that closes the loops, and it lowers its loop port's ready for one clock after a loop
bank write. The loop port of ``sn_trk`` keeps a request in its output register until the store
takes it, so a settings copy never replaces a waiting request of the loop engine.

Planned Tests
=============

The following tests wait for features that are not built or for runs that are not yet set up.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - Closed loop switch at the admission limit
     - The switch of ``e2e_loop_switch_small`` on a lane loaded to 816 units. The small build
       runs it at 768 units (75%), its rated load, and the large build's run is not set up.
   * - Top-level closed loop, E1 pilot
     - 50 closed-loop epochs of the E1 pilot through ``sn_top`` (``e2e_e1_pilot_closed_long``).
       The manifest exists, but 200 ms of signal through ``sn_top`` takes hours in Verilator and
       it has not been run.
   * - Secondary sync on every code length
     - Sync on the 4, 10, 20 and 100-chip codes. The loop bench generates only E1 and E5 AltBOC
       signals, and AltBOC runs without sync.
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
   * - Acquisition under load through ``sn_top``
     - Jobs of both partitions while channels are tracked, and a read refused by the memory
       window. ``top_acq_share`` and ``top_acq_reset`` run the engine with no channel tracked.

Proofs
======

``make formal`` runs every SymbiYosys task in ``dv/formal/`` through ``dv/formal/run.sh``, with the
build package ``dv/formal/sn_build_pkg.sv`` of two lanes and four channels. A task passes only when
SymbiYosys reports PASS. A failure, an error or a time-out fails the target. A task is reported as
KNOWN with its reasons only when every failed property and any undecided result in its log has a
line of its own in ``dv/formal/known_issues.txt`` (section `Known-Issue Marks`_). A task listed
in ``dv/formal/long_tasks.txt`` runs longer than the target allows. It is run only by
``FORMAL_LONG=1 make formal``, and ``make formal`` reports it as SKIPPED. Each property is also
written as a concurrent assertion and bound into a simulation test, so that the same rules are
checked there at full size.

Every proof starts from core reset. Units around the proved unit are free inputs, limited only by
the rules of the specification that the proved unit relies on (valid held until ready, lanes
that deliver a channel's dumps in epoch order, and a lock page that holds still once locked). The
proofs are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Proof and task
     - Depth
     - Property
   * - ``trk_mailbox prove``
     - induction, 3 clocks
     - The tracking mailbox and arrival queues deliver every accepted dump of a channel exactly
       once and in the order of acceptance, hold at most four of a channel at once (two mailbox
       entries and the lane's waiting and holding registers), and deliver none of a run before
       its first is accepted. No wait bound is proved. The lanes are free except that a channel
       stays on one lane with one generation and owner during a run and two lanes never offer the
       same mailbox entry. The fetcher is free except that it asks only for a partition whose
       queue holds a dump and only while no fetch is in flight, and every fetch is answered
       exactly two clocks after its request with a valid dump of the requested partition and of
       one of the build's channels. Checkers ``dv/formal/fv_trk_order.sv`` and
       ``dv/formal/fv_trk_fetch.sv``.
   * - ``trk_mailbox reach``
     - covered within 16 clocks
     - A fetch of the watched channel while three of its dumps, the fetched one included, are
       held.
   * - ``trk_core prove``
     - induction, 1 clock
     - The datapath sequencer ``sn_trk_core`` with its multiplier, CORDIC, divider and loop
       engine replaced by units that answer a start after a free number of clocks with free
       results (``dv/formal/fv_trk_core_units.sv``). The mailbox answers every fetch two clocks
       after the request with a dump of the requested partition and of one of the build's
       channels, and the lock page and generations are free. The core asks only for a partition
       whose queue holds a dump and only while no fetch is in flight. Every fetched dump that is
       current at the fetch check (generation, assignment and owner) leaves as its partition's
       next record, with its channel, generation and epoch in the record's header and port fields,
       and every other fetched dump is dropped and counted. At most two dumps of a partition
       wait between the fetch and the hand-over or drop. Checkers
       ``dv/formal/fv_trk_core_order.sv`` and ``dv/formal/fv_trk_fetch.sv``.
   * - ``trk_core reach``
     - covered within 48 clocks
     - A record of partition B handed over after a dropped dump.
   * - ``dma_write prove``
     - induction, 1 clock
     - The write channel ``sn_dma_write`` with queues that return, one clock after a read, a
       word that encodes its own partition, class, slot, word and data group. Addresses are
       accepted only while the order buffer has room, and the W channel is free. The W beats of
       the n-th accepted burst are the eight words of that burst's queue slot in word order, low
       half first, with WLAST on the sixteenth beat and on no other. Checker
       ``dv/formal/fv_dma_write_order.sv``.
   * - ``dma_write reach``
     - covered within 40 clocks
     - The last beat of a burst while the words of the next burst wait in the data buffer.
   * - ``reg_isolation``
     - bounded, 24 clocks
     - With the lock page free for the first ten clocks and the other partition's page and every
       unit input free after that, a partition that sends nothing and has no events keeps its own
       outputs still: its ring, class, capture, regulator and time mark settings, the band and
       time base settings it owns, no soft reset, acquisition job or interrupt, and no channel
       or code request in its name. The lock settings hold while the lock page is quiet. Tasks
       ``quiet_a`` and ``quiet_b`` check each partition, and ``reach_b`` covers a write that
       partition B completes after the setup, so the other page is not idle. Checker
       ``dv/formal/fv_reg_isolation.sv``.
   * - ``ctx_isolation prove``
     - bounded, 24 clocks
     - Both partitions send free channel requests, soft resets are free, and the lock page may
       change until it is locked. A change of a channel's generation or FREE state, and a move
       to RUNNING, happens only while a request of the channel's owner is open, when the lock
       page changes the channel or when the owner's soft reset rises. A request of a partition
       that does not own the channel answers SLVERR. An ALLOC or START on the slot tables names
       the owner and, for an ALLOC, a lane that the owner or both partitions may use. A
       partition's slots are stopped only by its own soft reset. A configuration word of a free
       constant channel reads as the owner last wrote it, or as 0 after an ALLOC or an ownership
       change. From core reset or an ownership change of that channel until its next accepted
       ALLOC, every read of its configuration, staging and state words answers 0. Checker
       ``dv/formal/fv_ctx_isolation.sv``.
   * - ``ctx_isolation reach``
     - covered within 24 clocks
     - An accepted ALLOC, an accepted write of the watched configuration word, and a read of a
       hidden word after the allocated channel was moved on the lock page.
   * - ``ctx_isolation reset_word``
     - bounded, 10 clocks
     - The watched configuration word reads 0 from core reset on.
   * - ``dma_isolation all_traffic``
     - bounded, 16 clocks
     - Every traffic class of both partitions is free, with ring settings that change base and
       size only while the ring is disabled. Every AR transfer lies inside its partition's memory
       window and carries the read class. A ring's write index moves only after a response under
       its own ID or on its activation, it is halted only by an error response under its own ID,
       and it becomes active or inactive only after a change of its own settings or a response of
       its own partition. Checker ``dv/formal/fv_dma_isolation.sv``.
   * - ``dma_isolation dump_writes``
     - bounded, 24 clocks
     - With dump records of both partitions only, and the lock page and regulators as free
       constants, every AW transfer lies inside its partition's memory window, no W beat comes
       before its AW transfer, and word 0 of every record carries the partition of its burst's
       ID. The first burst leaves 22 clocks after reset. Long task.
   * - ``dma_isolation reach``, ``reach_reads``
     - covered within 24 and 8 clocks
     - A record burst of each partition (long task), and a read burst.
   * - ``sched_deadline prove``
     - induction, 1 clock
     - One lane's scheduler under a model of the store, the lane and the rings, with channels
       allocated within the admission limit and jobs of at most 144 clocks. Every job is issued
       with the deadline B(b) + R(b)(s + 4,096). The tick is held below 2^50.
   * - ``sched_deadline issue``, ``wait_*``
     - induction, 1 clock (``issue``) and 2 clocks (``wait_*``)
     - The same bench, with the lane's job time a free input of 1 to 144 clocks. Every job is
       also issued at least 144 clocks before its deadline, and no deadline miss is reported.
       The tick is held below 2^50 - 2^20. The 11 tasks share out the checks and the helper
       invariants, see below.

A bounded proof checks every trace from core reset up to its depth and no longer one, so it
covers a request only when the request and every state change that it causes fit inside the
depth. None of the bounded proofs covers state that earlier traffic leaves behind beyond its
depth, and none of them stands for an unbounded proof. A depth suffices for a kind of request
when the longest path from such a request to the state that it changes, as seen in the traces,
fits inside it with the setup before it. The depths, the requests that each covers in full, and
what lies beyond each depth are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Proof and task
     - Depth
     - Requests covered in full, and what lies beyond the depth
   * - ``reg_isolation quiet_a``, ``quiet_b``
     - 24
     - The lock page is free for the first ten clocks, and the other page's requests are free
       for the remaining 14. A write of the other page is answered inside that time
       (``reach_b``), so a write to any address of the other page after the setup is checked
       against the quiet partition's outputs. Longer sequences of writes of the other page, and
       a lock page that is locked later than clock 10, lie beyond the depth. An induction of the
       same bench (4 clocks, bitwuzla) fails on ``ChkIrq`` from a state that reset cannot reach,
       a pristine partition with an interrupt already raised, and was not pursued.
   * - ``ctx_isolation prove``
     - 24
     - An ALLOC and a following configuration write, STOP or FREE are answered within 15 clocks
       of reset, so every request that starts in the first nine clocks after it is answered
       inside the depth. A START completes more than 40 clocks after reset, because it waits
       for the configuration bank to be cleared by its ALLOC and then reads the bank, so a START
       of the wrong partition and the slot changes that a START makes are checked only by the
       concurrent assertions.
   * - ``ctx_isolation reset_word``
     - 10
     - The watched word reads 0 in every read that completes within ten clocks of reset. Later
       reads are not covered by this task.
   * - ``dma_isolation all_traffic``
     - 16
     - A read burst leaves five clocks after reset, and a ring is activated five clocks after
       its settings (the checker allows eight), so one settings change, its activation, a read
       burst and its response fit in 16 clocks. Record write bursts, which start 22 clocks after
       reset, lie beyond the depth.
   * - ``dma_isolation dump_writes``
     - 24
     - A dump record takes 17 clocks to enter its queue and is issued two clocks later, so the
       first burst of each partition leaves 22 clocks after reset. The depth holds its AW
       transfer and its first W beats, word 0 included, but not the rest of the burst, its
       response or a second record.

None of the isolation proofs was deepened or run by induction in this round. At depth 24 the
store's tasks took 565 s and ``dump_writes`` 910 s, and the START path of the store needs more
than 40 clocks, so a depth that holds it was not tried. The three short isolation proofs were run
again on the present RTL with ``dv/formal/run.sh`` and pass at the depths above. The long tasks
``dma_isolation dump_writes`` and ``reach`` did not finish in that run (see the run times).

The run times of the proofs were measured with ``dv/formal/run.sh NAME`` on the shared 8-core
machine, the isolation proofs at a load average of about 25, the scheduler and mailbox proofs at
21 to 25 with two tasks at a time, and the tracking core, write channel and split deadline tasks
at 15 to 22 with two tasks at a time. They are listed in the following table. At a load of about
25 the two earlier proofs took 550 s, so ``make formal`` takes about 25 minutes there, well past
the ten minutes that CI aims at. The 12 deadline tasks took 728 s together, of which the
``prove`` task took 42 s, so they add about 10 minutes of task time to that.

=============================================  ==========================================
Proof and tasks                                Time
=============================================  ==========================================
``ctx_isolation`` (three tasks)                565 s
``dma_isolation`` (short tasks)                349 s
``dma_isolation dump_writes``                  910 s. Undecided at the 1,200 s limit of
                                               ``run.sh`` (step 21 of 24) at a load of about
                                               40, so that run failed
``dma_isolation reach``                        555 s. Undecided at the 1,200 s limit at a
                                               load of about 40, so that run failed
``dma_write`` (both tasks)                     13 s
``reg_isolation`` (three tasks, two at a time  355 s, after the ring peek change
at a load of 15 to 22)
``sched_deadline`` (12 tasks, three at a time  1,332 s, each task 160 s to 508 s
at a load of 25 to 33)
All 18 deadline properties in one task         undecided after 19 minutes (bitwuzla) and
                                               after 13.5 minutes (yices), 2 clocks, stopped
The same in abc pdr                            no property proved after 4 minutes, stopped
The ten ``wait_*`` properties in one task      undecided after 5 minutes, stopped
``trk_core prove``                             2 s, 4 s with the fetch checker at a load
                                               of 25
``trk_core reach``                             103 s and 158 s in yices, 308 s in bitwuzla,
                                               568 s at a load of 25
``trk_mailbox prove``                          155 s, 101 s with the free fetcher at a load
                                               of 25
``trk_mailbox reach``                          126 s, 20 s with the free fetcher
=============================================  ==========================================

The concurrent assertions are run by the tests listed in the following table.

==========================  ===============================================================
Test                        Checkers bound in
==========================  ===============================================================
``trk_stale_queue``         Mailbox order and wait (``fv_trk_order``)
``reg_map_*``, ``top_*``    Register page isolation (``fv_reg_isolation``), also in every
                            ``e2e_`` and ``rated_`` test of the shared ``sn_top`` build
``top_*``, ``e2e_*``,       A channel's dump taken by the tracking processor before the
``rated_*``, long runs      channel's next job is issued (``sn_dump_job_checker``), in every
                            test of the shared ``sn_top`` builds
``ctx_isolation_sva``       Store isolation and lane deadlines, lock page reassignment
``sched_deadline_sva``      Store isolation and lane deadlines, allocation churn
``dma_isolation_sva``       Memory windows, ring isolation and dump record order in the DMA
``trk_dump_order_sva``      Mailbox order and wait (``fv_trk_order``) together with the dump
                            count and epoch order from lane intake to tracking records
                            (``fv_trk_dump_order``), in one build
``trk_core_order_sva``      Fetch to record order in the tracking datapath (``fv_trk_core_order``)
                            and the fetch handshake between mailbox and datapath
                            (``fv_trk_fetch``)
``trk_core_drop_sva``       The same checkers, with dumps made stale while queued and dropped at
                            the fetch check
``dma_write_order_sva``     W bursts in address order with their queue words
                            (``fv_dma_write_order``)
==========================  ===============================================================

The dump order checkers count each dump of a channel and generation at every stage and require
that a stage passes out each epoch at most once, in rising order, and never one that it has not
taken in. In the DMA engine a record's word 0 identifies it, and the ring writes of each partition
must follow the order in which the records were taken, skipping the ones dropped at the queue
head.

The mailbox checker also bounds the wait of each dump. It counts the dumps of any channel that the
processor fetches while the dump is the oldest of its channel still waiting, and requires fewer
than ``4 * NUM_CHANNELS + 3 * NUM_LANES + 1`` (525 in the large build). From the tracking
specification, such a dump is written to the mailbox within ``3 * NUM_LANES + 1`` clocks plus two
per fetch, so fewer than ``3 * NUM_LANES + 1`` fetches pass before its write, and it is then
fetched after at most 2n + 2 dumps, with n < ``2 * NUM_CHANNELS`` dumps of its partition ahead of
it. In ``trk_dump_order_sva`` the largest count was 120. The count restarts when the dump before it
is fetched, because the specification bounds only the wait of each dump and not how long a channel
keeps some dump waiting. An earlier form of the check counted clocks from the moment the channel
had a dump waiting until it had none, with a limit of 65,535, and failed on channel 101 in
``trk_dump_order_sva``. There the lanes deliver 600 dumps at once under record backpressure,
channel 101 had one to three dumps waiting from clock 30 on, and no dump of it had waited more than
35,000 clocks when the count reached the limit. The failure did not depend on the second checker:
the same scenario with the mailbox checker alone failed at the same clock. The design was not at
fault. With the limit set to 100 in a copy of the bind file, the present check fails on channel
50 in the same test.

The tracking processor copies a job's settings only when the channel's earlier dump is already
inside it when the job is issued (tracking specification, Loop Settings). ``sn_dump_job_checker``
therefore requires that a dump of epoch k of a channel and generation is taken from its lane in a
clock before any job of that channel and generation with a later epoch is issued. A job issued in
the same clock as the take counts as issued first, because the processor's busy bit rises only
in the clock after the take. The lane waits for its dump to be taken before it writes the job
back, and the scheduler issues no job of a channel while its write-back is pending, which is what
the check observes. Each test prints the number of dumps checked and jobs seen (231 dumps against
4,294 jobs in ``rated_small``, none in ``top_ring_small``, which runs no channel). As a deliberate
test fault, a copy of the lane's retire stage that gives each dump the epoch before its own made
the check fail at the first dump of ``e2e_l5_small``. The fault that the check is meant for,
removing the retire stage's wait for the dump take, was not run. By reasoning it would not be
caught, because in ``sn_top`` the tracking processor takes a dump within a few clocks, well before
the write-back completes and the next job can be issued.

The proofs by induction carry helper invariants in their benches, which are proved with the
property. In ``fv_trk_mailbox.sv`` they list every dump of the watched channel in the order in
which it will be fetched (the dump being handed out, the entry being read, the queued entries
from the head, the write in flight, and the lane's waiting and holding registers) and require
that list to equal the checker's accepted epochs. They also require every queued entry to be
occupied, written and distinct, and every occupied entry to be counted exactly once. In
``fv_sched.sv`` they tie the scheduler's tick, band tick base and stale tick to the model's
tick, keep the allocated slots to the four lowest, and require the record of every slot that may
be read, the record being written, the record read and the issued job to carry the deadline of
their start sample. In ``fv_trk_core.sv`` they place each partition's waiting dump in exactly one
of three places (the dump register while the program runs, the partition's record slot once
emitted, or a pending drop), require it to equal the checker's oldest entry, and tie the fetch in
flight to the core's state. In ``fv_dma_write.sv`` they list the checker's bursts as at most one
burst whose words are all read and then the order buffer from its head, and require the words in
flight (the data buffer from its head, then the read of the clock before) to be the words that
follow the beat under way, with the reader's word after them.

The tasks ``sched_deadline issue`` and ``wait_*`` state a bound on the wait of every released job as
invariants of the bench. The wait is the time since the job's last sample reached the ring,
t + 8,192 - D. The bench keeps ghost state for each slot: the other slots whose jobs were issued
while its job waits, and the deadline of its last issued job. It also counts the clocks since the
last issue while any job waits, and the clocks in which the lane is idle while a job waits. The
invariants state that the lane is handed a job at least once every 160 clocks while a job waits
(144 clocks of job, two of hand-over and at most 14 idle), so that a job waits for at most one
ring word of 512 ticks for its release, one turn for each other slot issued ahead of it and one
for the turn under way, 1,152 ticks in all. A slot that was issued ahead cannot be issued again
during that wait, because its next job is released at least 8,192 - 1,152 ticks after the
waiting one. A job would therefore be issued at least 7,040 ticks before its deadline, and its
write-back header taken before the deadline. The idle clocks are bounded by five for the
comparator tree, the record read and the decision, plus one for every record write that takes
the table in that time, counted against the STARTs of the same stretch. Every state that lives
longer than one clock is tied down by an invariant: the slot flags and keys, the records, the
entries of the record pipeline, the winners in the registered levels of the comparator tree, the
record read, the lane's job and the ghost state.

The checks and the invariants were first proved together in one induction of 2 clocks, whose
step neither yices nor bitwuzla decided (see the run times). They are now shared out between
tasks (``GOAL_SET`` in ``fv_sched.sv``). Each task assumes every property in the clocks before
its last one, through a register of all of them in the bench, and asserts its own properties in
the last clock. A solver call then has few goals, and the tasks together make the same
induction, because every property holds at reset and each one holds in a clock wherever all of
them held before. The issue and miss checks are immediate assertions on the present state, so
the checks, the deadline invariants, the slots issued ahead, the lane turns and the write count
close in 1 clock in the one task ``issue``. The store model, the slot flags, the slots that have
issued a job, the comparator tree and issue pipeline, the write-back and the records in the
pipeline, and the idle stretch need 2 clocks and a task each, and so does the wait bound of
each of the four slots. All ten in one task were not decided within 5 minutes.

On the scheduler that takes no write-back of an older generation (channel specification,
Write-backs), six of the twelve tasks first failed their induction step (``wait_flags``,
``wait_issued`` and the four ``wait_bound`` tasks). The step started from a state in which the
lane's job and the registered write-back carried a generation other than the channel's, so the
write-back cleared the slot's busy bit without setting pending and left an epoch-start slot
running without its update entry. The bench never changes a generation, so three invariants now
tie the generation of the issued job, of the lane's job and of the registered write-back to
``chan_gen_i``, and all twelve tasks pass with ``dv/formal/run.sh sched_deadline``.

Admission is decided per lane, and a lane's scheduler takes only the store controls addressed to
its own lane, so no job's deadline depends on another lane. The task therefore proves one lane's
scheduler, with all four channels of the formal build on that lane. Four channels load the lane
with 64 of its 1,024 units, far below the admission limit of 819, so the proof does not reach the
limit. The store model of the bench never stops or frees a channel and never sends a control in the
cycle of a write-back, so no START is parked. Every write-back writes the update entry of its
next epoch, so no channel is held, and the rings keep their cadence, so B(b) stays 0.

The model's rings wrap their 48-bit write index at tick 2^50, 133 days after core reset, where
B(b) leaves 0, so ``sched_deadline`` assumes a tick below 2^50. The ``issue`` and ``wait_*``
tasks stop at 2^50 - 2^20, because a START within 2^18 samples of the wrap places its first job
past it. A copy of the mailbox in which a
held dump may pass a waiting dump of its own channel fails ``trk_mailbox prove``, with a trace from
reset of 10 clocks in the bounded run of the same bench. A copy of the register page that takes
every band as its own fails ``reg_isolation``. A copy of the tracking core that writes both
record slots at every emit, and one that fetches for partition A while its record slot is full,
fail the induction of ``trk_core prove``. A copy of the write channel that raises WLAST on both
halves of the last word fails ``ChkBeat`` at step 19 of a bounded run of the ``dma_write`` bench
from reset. A copy of the scheduler that reads no winner in 1,024 of every 2,048 clocks fails
the induction of ``wait_idle``, while a task of the issue time check alone still passes on it,
because that task assumes the idle bound. These copies are deliberate test bugs, made in the
build folder and not kept.

The checker's age is the time for which the watched channel has any dump waiting, not the wait of
one dump. In ``trk_records`` the lanes deliver each channel's dumps far faster than the specified
dump interval, so a channel has some dump waiting for longer than the 16-bit age counter holds,
although every dump is fetched within the bound of the service order section of the tracking
processor. The checker is therefore not bound into that test.

Dump order by stages
--------------------

The rule that each owned channel gets every dump exactly once and in epoch order is proved for
three stages separately, from the lane's retire into the tracking mailbox, from the mailbox fetch
to the tracking record, and from the DMA engine's accepted address to the W data of the ring
write. Each stage proof assumes at its inputs what the neighbouring proof guarantees at its
outputs where such a proof exists. The assumptions and guarantees are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Stage and proof
     - Assumed at the inputs
     - Guaranteed at the outputs
   * - Lane to fetch, ``trk_mailbox prove``
     - Lanes: a channel's dumps come from one lane during a run of one generation and owner, a
       dump is held until it is taken, and two lanes never offer the same mailbox entry. Fetcher:
       a request names a partition whose queue holds a dump, and no fetch is in flight.
     - Every accepted dump of a run is fetched exactly once, in the order of acceptance, and none
       before the first is accepted. Every fetch is answered exactly two clocks after its request
       with a valid dump of the requested partition and of one of the build's channels.
   * - Fetch to record, ``trk_core prove``
     - A fetch is answered exactly two clocks after its request with a valid dump of the
       requested partition and of one of the build's channels.
     - A request names a partition whose queue holds a dump, and no fetch is in flight. Each
       partition's records are its fetched dumps that were current at the check, each once and
       in fetch order, and every other fetched dump is dropped and counted.
   * - Address to W data, ``dma_write prove``
     - Addresses are accepted only while the order buffer has room, and a queue read returns
       the addressed word in the next clock.
     - The W bursts follow the accepted addresses in order, each with the eight words of its
       own queue slot in word order.

The fetch handshake is the one link between two proved stages. Both benches bind the same
checker (``fv_trk_fetch.sv``) on it with the roles swapped. The core bench asserts the request
rule and assumes the answer, and the mailbox bench assumes the request rule, leaves the choice
of partition and the time of each request otherwise free, and asserts the answer. Each side
therefore assumes only what the other side proves, and the two proofs hold together for
``sn_trk``, whose core and mailbox are connected port to port. The same checker runs as
concurrent assertions in ``trk_core_order_sva`` and ``trk_core_drop_sva``, where it sees both
sides inside ``sn_trk``. As a deliberate test bug, a copy of the mailbox that raises
``fetch_valid_o`` one clock after the request fails the check of the answer time
(``ChkFetchTime`` in simulation) in the induction of ``trk_mailbox prove``, and at step 6 of a
bounded run of the same bench from reset. The copy was made in the build folder and not kept.

With the link closed, the argument for one channel runs as follows. A channel is owned by one
partition during a run, because an ownership change bumps its generation. The mailbox fetches
its accepted dumps once each and in the order in which the lane delivered them. The fetch order
of one channel's dumps is therefore a subsequence of its partition's fetch order, and the core
keeps that order and passes each dump at most once, so the records of one channel leave the
tracking processor in the lane's order, each at most once. A dump is left out only when it is
stale or owned by the other partition at the intake or at the fetch check, and every dropped
dump is counted. The write channel then keeps the order of the accepted addresses and moves
each slot's own words.

The following links and properties are not proved, and the chain holds only as far as they do:

* The lane side of the mailbox's assumptions. That a lane retires a channel's dumps in epoch
  order, holds a dump until it is taken and never offers the same entry as another lane follows
  from the scheduler's single job in flight per channel and from the lane's retire stage. It is
  checked in simulation by ``fv_trk_dump_order`` in ``trk_dump_order_sva`` and by
  ``sn_dump_job_checker`` in the ``sn_top`` tests.
* The stretch from the tracking record to the DMA address. The record queue (records taken in
  order into slots, heads issued or dropped in slot order) and the issue arbiter (an address
  carries its queue head's slot, the ring index advances after the B response in order) have no
  proof. They are checked in simulation by the dump order checker of ``dma_isolation_sva``,
  which compares word 0 of every ring write with the records each partition handed over.
* The two assumptions of ``dma_write``. The room in the order buffer is a rule of the issue
  arbiter, and the one-clock queue read is the read latency of ``sn_ram_sp``. Neither is
  proved.
* Progress. None of the stage proofs shows that a dump is eventually passed on, because the
  datapath units, the record handshake and the W channel are free to stall. A dump held back
  forever would only show as a missing record in the simulation scoreboards.
* Record contents. The core proof cuts the multiplier, CORDIC, divider and loop engine, so it
  shows nothing about a record beyond its header and port fields. Those values are checked
  against the models by the tracking and top-level tests.

Limits of the proofs
--------------------

The proofs leave the following open.

* Dump order from the lane to the ring write is proved in three stages, with the links, the
  progress and the record contents listed in the dump order section above left to simulation.
* The deadline tasks cover four channels on one lane, far below the admission limit, with no
  STOP, FREE, soft reset or held channel and with B(b) at 0. Their wait bound charges one turn of
  160 clocks for every other slot, which does not reach the admission limit. At 51 channels of 16
  units (816 units) the same count gives 51 x 160 + 512 = 8,672 ticks, more than the 8,192 ticks
  between release and deadline, so a proof at the limit would need the earliest-deadline order
  of the comparator tree, which the invariants do not use. Deadlines with more channels on a lane
  and under reallocation are checked only in simulation, by the checker bound into
  ``sched_deadline_sva`` (twelve channels freed and allocated again under load). No run checks
  them at the admission limit.
* The invariants of ``fv_sched.sv`` name registers inside ``sn_sched`` (the tick, tick base and
  stale tick registers, the slot flags, keys and release words, the record table, the control,
  update and write-back input registers, the record pipeline, the registered levels of the
  comparator tree, the record read and the issued job). A change of the scheduler's slot state or
  record pipeline needs the invariants to be checked again, and the store model never lets an
  older write-back meet a reallocated slot or a band stall.
* The isolation proofs are bounded, and the table of depths above states what lies beyond each
  depth, a START in the channel store among it.

Interference Results
====================

The notch bounds of the specification are measured by the tests listed in the following table.
Each test is run by ``make test-NAME``, and ``e2e_cw_notch_pooled_small`` by
``make rated-e2e_cw_notch_pooled_small``.

===============================  =============================================================  =======
Test                             Quantity                                                       Bound
===============================  =============================================================  =======
``im_chain``                     Largest and rms frequency word error after settling            8,192,
                                                                                                2,048
``im_chain_e5``                  The same at R = 2                                              8,192,
                                                                                                2,048
``e2e_cw_notch_small``           Notch 0 distance from the jammer, prompt to noise loss         8,192,
                                                                                                1 dB
``e2e_cw_notch_large``           The same on the E5 port                                        8,192,
                                                                                                1 dB
``e2e_cw_open_small``            Prompt to noise loss with the notches off, must exceed 1 dB    1 dB
``e2e_cw_notch_pooled_small``    Prompt to noise loss with notch 0 on, 48 channels              1 dB
===============================  =============================================================  =======

The two tests of 48 channels give the figures listed in the following table. The standard error is
taken from the spread of the pooled loss of the 12 records, and a verdict needs the loss at least
three standard errors from the bound.

===============================  ==========  ===============  ========================
Test                             Loss        Standard error   Result
===============================  ==========  ===============  ========================
``e2e_cw_open_small``            5.34 dB     0.23 dB          pass
``e2e_cw_notch_pooled_small``    0.93 dB     0.12 dB          known issue, not resolved
===============================  ==========  ===============  ========================

The jammer-free prompt-to-noise ratio of these runs is 10.31 dB. The one-channel tests
``e2e_cw_notch_small`` and ``e2e_cw_notch_large`` pool five records of a channel whose start is
not placed on its signal's code phase, and in the last run of ``e2e_cw_notch_small`` the loss was -0.52 dB with a
standard error of 3.58 dB, so their check of the 1 dB bound is not resolved either.

``im_burst_train`` checks the requantizer rule for blanked samples. Noise alone (sigma 1.6 code
steps, ``rq_target`` 12,000, windows of 1,024 samples) settles the adaptive threshold for 65,536
samples, and its range over the second half is taken as the settled range. A train of bursts of
3,000 samples every 4,000 samples (a CW tone of amplitude 12, blanked with a guard of 4 and 40
samples) then runs for 122,880 samples, followed by 8,192 samples of noise. The threshold must
stay in the settled range from the start of the train to the end of the run, and every sample and
threshold is compared with the model. In the run with its seed the settled range was 2 to 2 and
the threshold stayed at 2, with 94,190 samples blanked.

Scheduler Bench
===============

The scheduler bench (``dv/tb/sched/tb_sn_sched.sv``) drives one lane's ``sn_sched`` with
``sn_sched_busy`` from models of the store, the lane, the rings and the tracking processor. Its
model of the scheduler is written from the scheduling section of the channel specification with
full-width values (the 48-bit start and ring index and the 64-bit deadline), and it checks in
every cycle the state of every allocated slot, the released, late, stale and rebased flags of
every slot (free and pending slots keep them), and every job, claim and deadline miss, so each
flag and decision is checked at its stated latency. The model also checks that the bench stays where
the specification states the narrow compares to be exact. The tests are listed in the following
table.

=================  ==========================================================================
Test               Case and check
=================  ==========================================================================
``sched_flags``    64 slots on all four bands. Write-backs are placed so that the next record
                   is written exactly at, one tick below and one tick above the late and the
                   stale thresholds, then the lane stalls for 20,000 cycles so that waiting
                   jobs cross both thresholds.
``sched_churn``    64 slots with random STOP, FREE, ALLOC and START, soft resets of either
                   partition, random stops by write-back, update entries delayed up to 40,000
                   cycles, a 30,000-cycle lane stall and a phase of 6 to 20-cycle jobs that
                   keeps write-backs six cycles apart. The run must issue stale jobs, resume
                   held channels, report misses, drop tree winners, block winner reads by
                   record writes and park a START behind a write-back.
``sched_realloc``  Eight running channels. The write-back of a job that ends after its
                   deadline is held after the store has taken it, the channel is freed and
                   allocated again in the same slot, in another slot, and from a job claimed on
                   another lane, and the write-back is then passed with its old generation. It
                   must clear only the busy bit of the new slot (pending stays set, no record,
                   no miss), and the new START must run to the model. A write-back whose
                   channel moved to another lane must find no slot. In a fourth case the
                   channel is freed in the cycle after the write-back is passed, so its
                   generation changes just before the scheduler applies it, and the write-back
                   must not be taken. Three rounds.
``sched_stall``    64 slots. The last band's ring starts 60,000 ticks after its channels were
                   started, and band 0 then stops for 70,000 ticks (more than 2^16) while the
                   other bands run. A band 0 channel is started again at the write index so
                   that its record, late and stale from the old base, is written in the move
                   cycle at the end of the stall. Later band 1 stops for 3,000 ticks, and a
                   band 1 channel is started so that its record is written in the cycle after
                   the move cycle. Last, the write-back of a band 2 channel is held until its
                   next job is in the ring and passed so that the next record is written, and
                   released, in the move cycle of a 100-tick pause of band 2. Every flag,
                   rebased deadline and job is checked against the model, and the run must
                   issue rebased jobs, band 0 must run on after the stall, and no job may be
                   late, stale or missed.
=================  ==========================================================================

A second model of the scheduler (``dv/tb/sched/sn_sched_spec_model.sv``) runs beside the first in
all four tests. It was written from the scheduling sections of the channel specification and the
port list of ``sn_sched`` alone, without the RTL bodies or the first model. The sections
Write-backs and Band stalls were added to it later in the same way. A write-back whose
generation differs from ``chan_gen_i`` in the cycle in which the scheduler applies it only clears
the busy bit of its slot, and a move of a band's tick base marks the band's unreleased slots
rebased, gives them the deadline key of their release and clears late and stale, and the
deadline of a rebased job is formed from its key. The model observes the unit's ports and its
slot flags, and in every cycle it compares, for every allocated slot, the valid, run, busy,
pending, released, late, stale, rebased, epoch-start and parity flags and the deadline key, and
the present bits and resuming flag of every running slot, including the cycles in which a slot
waits for its record. It also compares every job, claim and miss report in its cycle. Any
difference fails the test. In the runs listed below the four tests found no difference. They
were made four at a time beside other builds on one machine, so their simulation times are
longer than those of a run alone.

=================  ==========  =============  ======  ======  =========  ========  ==========
Test               Simulation  Compares       Jobs    Misses  Stale      Resumes   Result
                                                              jobs
=================  ==========  =============  ======  ======  =========  ========  ==========
``sched_flags``    195 s       115,278,976    1,172   291     17         29        pass
``sched_churn``    336 s       220,010,803    1,665   514     287        74        pass
``sched_realloc``  354 s       73,234,348     507     46      0          0         pass
``sched_stall``    329 s       209,554,983    1,884   0       0          0         pass
=================  ==========  =============  ======  ======  =========  ========  ==========

Each figure was measured by the test's own target (``make test-sched_flags`` and so on). In
``sched_realloc`` the model saw 12 write-backs of an older generation, 3 of which became stale
only in the cycle in which the scheduler applied them. In ``sched_stall`` it saw 64 rebased
releases, one of them at the record write, and 64 rebased jobs.

To show that the second model can fail, three one-line faults from the mutant table were applied
to copies of the repository and run against the tests. These are deliberate test bugs, and the
product was not changed. The outcomes are listed in the following table.

=====  ===================================================  ===============  ==================
Row    Fault                                                Test             Second model
=====  ===================================================  ===============  ==================
m68    Stale threshold one tick early                       ``sched_flags``  3 differences
m93    Epoch-start flag stuck at one in the record write    ``sched_flags``  differences from
                                                                             tick 5,604
m94    Release, late and stale evaluated while a slot is    ``sched_flags``  7,020 differences
       free or waits for its record                         ``sched_churn``  18,857 differences
=====  ===================================================  ===============  ==================

Under m93 the run then stops at the cycle watchdog, so the count of differences is not printed.

Row m94 had survived ``sched_flags`` and ``sched_churn`` before the second model was added. The
second model also compares the flags in the cycles in which a slot waits for its record, where
the fault shows.

The rules of the sections Write-backs and Band stalls were checked in the same way with faults
in copies of the second model itself, each run against the unchanged unit. A fault that the unit
does not share must show as differences. These are deliberate test bugs in copies, and neither
the product nor the model was changed. The outcomes are listed in the following table.

=====================================================  =================  ====================
Fault in the copy of the second model                  Test               First difference
=====================================================  =================  ====================
Write-back generation compared in the cycle the        ``sched_realloc``  tick 95,073, miss
store passes it                                                           and pending
Rebased job carries the deadline of its record         ``sched_stall``    tick 68,923, job
                                                                          deadline
Rebased at the record write only in the move cycle     ``sched_stall``    tick 185,893,
                                                                          rebased
Late kept at a rebased release after the record write  ``sched_stall``    tick 169,895, late
Record key kept at a rebased release at the record     ``sched_stall``    tick 213,765,
write                                                                     deadline key
=====================================================  =================  ====================

The third and fourth faults passed ``sched_stall`` before its two restarted channels were added.
The last fault is found only by the held band 2 write-back, the one rebased release at a record
write in the run.

The second model was written before the specification gave a write-back of an older
generation, the busy bit of a new allocation and a band stall their outcomes (channel
specification, Write-backs and Band stalls). It now takes a write-back only when its generation
equals the channel's, gives a slot the channel's ``busy_i`` bit at an ALLOC unless ``wb_i``
carries a write-back of the channel in the same cycle, and rebases a slot whose band's tick base
moves before its release, with the key and job deadline of that section. ``sched_realloc`` and
``sched_stall`` had not been built since the second model was bound into the bench, because their
manifests did not name its file. They name it now. Before the band stall rule was added,
``sched_stall`` failed on the second model alone (slot 43, a key of 0x2d34 against 0x40ac from
tick 68,918). With the three rules all four tests pass, as listed in the following table.

=================  ==========  =============  ======  ======  =========  ========  ==========
Test               Simulation  Compares       Jobs    Misses  Stale      Resumes   Result
                                                              jobs
=================  ==========  =============  ======  ======  =========  ========  ==========
``sched_flags``    300 s       107,074,592    1,172   291     17         29        pass
``sched_churn``    485 s       204,072,793    1,665   514     287        74        pass
``sched_realloc``  455 s       55,267,811     400     34      0          0         pass
``sched_stall``    227 s       184,865,697    1,778   0       0          0         pass
=================  ==========  =============  ======  ======  =========  ========  ==========

The simulation times were taken at a load average of 30 to 42, three or four runs at a time.
``sched_flags`` and ``sched_churn`` give the counts of the first table, so none of the three
cases arises in them. ``sched_stall`` ran into its 600 s wall-clock limit once at a load of
about 42 (78 s of processor time) and passed when run again with a longer limit, in 84 s of
processor time.


Mutants
=======

``make mutants`` runs ``dv/mutants/run.sh``, which applies each row of ``dv/mutants/table.csv``
to a copy of the repository and runs the row's catching test there. These are deliberate test
bugs, and the product source is never changed. The rules of the table (drawing, operators, rows
that moved or came back, equivalence proofs and waivers) are given in ``dv/mutants/README.rst``.
The target passes when every row is killed or proved equivalent, with at most two rows waived.
Rows m12 and m28 are waived by argument, without a proof, and their reasons stand in the table.

The whole table was run by ``make mutants`` on a clean clone of the current design, on the 8-core
machine with no other job: 68 rows killed, 5 proved equivalent and the 2 waived rows survived, so
no row is an unexplained survivor. The run took 581 s (76 processor-minutes).

Before that run, the rows were run one at a time with ``dv/mutants/run.sh ID`` or its ``--one`` form, two
to four at a time on the shared 8-core machine at a load average of 25 to 35 from other jobs.
The outcomes, with the build and simulation seconds of each row, are listed in the following
table. A row marked not run was not run in this round. Its outcome in the last run of the whole
table, before these changes, was a kill, an equivalence proof or, for m12 and m28, a waived
survivor. The store's rows m29, m70, m71, m72, m82 and m89 were stopped or not started when
the run's time ran out, and each of them was killed in the run given in section Build and Run
Times.

=====  ==========  ==========================  ================================  =======  =======
Row    Unit        Test                        Outcome                           Build s    Sim s
=====  ==========  ==========================  ================================  =======  =======
m01    sn_fe       ``fe_agc_loop``             killed                                 20        0
m02    sn_fe       ``fe_cadence``              killed                                 25        0
m03    sn_im       ``im_requantizer``          killed                                 18        0
m04    sn_im       ``im_requantizer``          killed                                 18        0
m05    sn_ring     ``ring_l1``                 killed                                 23        0
m06    sn_ring     ``ring_l1``                 killed                                 23        0
m07    sn_meas     ``meas_epochs``             proved equivalent                      --       --
m08    sn_meas     ``meas_epochs``             killed                                 15        0
m09    sn_reg      ``reg_map_large``           killed                                277        0
m10    sn_reg      ``reg_map_large``           killed                                277        1
m11    sn_dma      ``dma_rings``               killed                                128        0
m12    sn_dma      ``dma_rings``               waived, not run                        --       --
m13    sn_dma      ``dma_rings``               killed                                130        0
m14    sn_trk      ``trk_records``             killed                                581        0
m15    sn_trk      ``trk_records``             killed                                509        0
m16    sn_trk      ``trk_stale_queue``         killed                                546        1
m17    sn_cs       ``cs_reset``                proved equivalent                      --       --
m18    sn_cs       ``cs_lfsr``                 killed                                547        1
m19    sn_cs       ``cs_lfsr``                 killed                                537       43
m20    sn_lane     ``cluster_signals``         killed                                837      141
m21    sn_lane     ``cluster_signals``         killed                                886      119
m23    sn_lane     ``cluster_signals``         killed                                881        0
m28    sn_ctx      ``ctx_commit_race``         waived, not run                        --       --
m29    sn_ctx      ``ctx_free_realloc``        stopped unfinished                     --       --
m30    sn_ctx      ``sched_hold``              proved equivalent                      --       --
m40    sn_trk      ``trk_records``             killed                                317        1
m42    sn_trk      ``trk_loops``               killed                                316        0
m45    sn_im       ``im_chain``                killed                                 56        2
m46    sn_im       ``im_chain``                killed                                 54        1
m47    sn_im       ``im_chain``                killed                                 57        0
m50    sn_acq      ``acq_e1``                  killed                                 78        0
m51    sn_acq      ``acq_e1``                  killed                                 75        9
m52    sn_acq      ``acq_e1``                  killed                                 60        5
m55    sn_dma      ``dma_capture``             killed                                174        0
m56    sn_dma      ``dma_capture``             killed                                152        1
m57    sn_dma      ``dma_capture``             killed                                155        1
m58    sn_acq      ``acq_region``              killed                                 54        0
m59    sn_acq      ``acq_region``              killed                                 46        0
m60    sn_acq      ``acq_region``              killed                                 46        1
m61    sn_acq      ``acq_region``              killed                                 46        0
m62    sn_acq      ``acq_region``              killed                                 47        0
m65    sn_sched    ``sched_power_up``          killed                               1188        0
m66    sn_sched    ``sched_edf_order``         killed                               1220      265
m68    sn_sched    ``sched_flags``             killed                                 76       82
m43    sn_trk      ``trk_loops``               killed                                284        0
m44    sn_trk      ``trk_loops``               killed                                338        0
m33    sn_lane     ``cluster_epoch_edges``     killed                                319       61
m34    sn_lane     ``cluster_saturation``      killed                                317       27
m74    sn_lane     ``lane_rate``               killed                                119        0
m69    sn_trk      ``trk_busy``                killed                                902        0
m79    sn_trk      ``trk_records``             killed                                983        0
m80    sn_trk      ``trk_records``             killed                                449        0
m81    sn_trk      ``trk_sec``                 killed                                213        0
m82    sn_ctx      ``ctx_sec_interval``        not run                                --       --
m83    sn_lane     ``cluster_sec_switch``      killed                                381      170
m70    sn_ctx      ``ctx_start_checks``        stopped unfinished                     --       --
m71    sn_ctx      ``ctx_soft_reset``          stopped unfinished                     --       --
m72    sn_ctx      ``ctx_miss_count``          stopped unfinished                     --       --
m84    sn_sched    ``sched_flags``             killed                                141      106
m85    sn_sched    ``sched_flags``             killed                                185        7
m86    sn_sched    ``sched_flags``             killed                                149      140
m87    sn_ctx      ``sched_busy_churn``        proved equivalent                      --       --
m88    sn_ctx      ``sched_busy_churn``        proved equivalent                      --       --
m89    sn_ctx      ``ctx_start_checks``        not run                                --       --
m90    sn_lane     ``lane_masks``              killed                                103        0
m91    sn_lane     ``cluster_signals``         killed                                367       42
m92    sn_sched    ``sched_flags``             killed                                383        9
m93    sn_sched    ``sched_flags``             killed                                414       13
m94    sn_sched    ``sched_flags``             killed                                277      315
m95    sn_lane     ``cluster_epoch_edges``     killed                                349       52
m96    sn_lane     ``lane_rate``               killed                                124        1
m97    sn_lane     ``lane_bpsk``               killed                                131        1
m98    sn_trk      ``trk_records``             killed                                169        0
m99    sn_trk      ``trk_records``             killed                                109        0
m100   sn_trk      ``trk_loops``               killed                                103        0
=====  ==========  ==========================  ================================  =======  =======

Row m68 sets the stale threshold one tick early. Both models of the scheduler bench catch it in
``sched_flags``: the bench's own model reports three wrong stale flags (slots 51, 49 and 8 from
tick 37,709) and the second model three differences on the same slots and ticks. Rows m92 and m93
first ran ``sched_flags`` into its 600 s wall-clock limit before the bench's cycle watchdog, which
counts as a survivor, because the run was slowed by the load. The bench now stops at its 40th
failed check, and both rows were then killed in 9 s and 13 s of simulation.

Coverage
========

Line and branch points are counted by Verilator 5.052 (``--coverage-line``), and the cover points
of the RTL (``SN_COVER``) by ``--coverage-user``. With ``COVERAGE=1``, ``dv/run_test.sh`` builds
with both options and every test writes ``coverage.dat`` into its own folder. Only the RTL is
instrumented. The coverage builds read ``dv/coverage/bench.vlt``, which turns coverage off for every
file under ``dv/``, because the instrumented bench processes made the builds of the largest
benches run past their time limits. For the same reason a coverage build compiles its static
set-up code (Verilator's ``Slow`` files) without optimization.
``dv/coverage/report.py`` sums the hits of each point over every instance and bench. A point
missed in one instance but hit in another is therefore counted as hit, and a cover point is hit
when any instance hits it. A line point is one of Verilator's blocks of straight-line code, not a
source line. The goal is 90% of the line points and of the branch points of every unit (one folder
under ``rtl/``) and of the total, and at least one hit on every cover point.

Verilator 5.052 never counts a point whose lines hold a ``return`` in a function, even when it
runs (an ``if`` arm or a case item). Such a point without hits is left out of the figures and
listed apart in ``build/coverage/uncovered.txt``. The case items of the acquisition mixer's
carrier table are an example, since none of its sixteen items has a hit although acquisition
passes.

The coverage targets are listed in the following table.

==================================  ============================================================
Target                              Runs and reports
==================================  ============================================================
``make coverage``                   Every test of the suite with coverage, then the report over
                                    all of them
``make coverage-small``             The unit benches and the small build of ``sn_top``
                                    (``COVERAGE_SMALL`` in the Makefile), each bench built once
                                    ahead of its tests and ``COVERAGE_JOBS`` jobs at a time (two
                                    by default), then the report over them
``make coverage-report``            The report over data already written, for the tests named by
                                    ``COVERAGE_TESTS`` and the units named by ``COVERAGE_UNITS``
                                    (all by default)
==================================  ============================================================

A test named in ``COVERAGE_TESTS`` without ``coverage.dat`` fails the report, and a test that did
not pass is named but its data is merged. A unit named in the report must have data for every file
that holds procedural code and for every cover point, or the report fails. The report also fails
when a unit or the total has less than 90% of its line or branch points hit, or when a cover point
without a hit is not listed in ``dv/coverage/known_issue.txt``. A listed point without a hit is
printed as KNOWN, and a listed point that was hit is printed as a line that can go. Neither target
is part of ``make ci``.

Exclusions
----------

Every exclusion is a line of ``dv/coverage/exclusions.txt`` that names a file, the source text of
the excluded lines and the reason. The report prints each with its count of excluded points. The
exclusions are listed in the following table.

=======================  ===========================================================================
File                     Excluded points and reason
=======================  ===========================================================================
``sn_acq.sv``            Default arm of the sequencer state. The seven named states are the only
                         values held from reset on.
``sn_reg_chan_arb.sv``   Default arm of the arbiter state. Three named states are held from reset
                         on.
``sn_reg_port.sv``       Default arm of the port state. All four codes are named states.
``sn_ram_sp.sv``         Branches of the macro geometry functions. They run only at elaboration,
                         where they set local parameters.
``sn_trk_mul.sv``        Loop and branch of the compressor tree depth functions. They run only at
                         elaboration, where they set local parameters.
``sn_trk_core.sv``       Default arm of the sequencer state. The seven named states are the only
                         values held from reset on.
``sn_trk_loop.sv``       Default arm of the loop sequencer state. The 24 named states are the only
                         values held from reset on.
``sn_trk_mailbox.sv``    Default arm of the fetch state. Three named states are held from reset on.
=======================  ===========================================================================

Measured Figures
----------------

The figures below were measured by ``make coverage-small COVERAGE_JOBS=2`` with ``BUILD_JOBS=2``
in a clean clone, on the shared 8-core machine at a load average of 7 to 22 from other jobs. The
run built 40 benches with coverage and ran all 144 tests of ``COVERAGE_SMALL``, every one of which
passed, and it took 4,296 s from start to report. The two shared ``tb_top`` builds set four jobs in
their manifests, which override ``BUILD_JOBS``. The figures are listed in the following table.
Line and branch columns give the points hit and the points counted.

==========  ======================  ======================  ============
Unit        Line points             Branch points           Cover points
==========  ======================  ======================  ============
``acq``     2,248 of 2,249 (99.9%)  336 of 352 (95.4%)      none
``common``  11 of 11 (100%)         10 of 10 (100%)         none
``cs``      89 of 89 (100%)         188 of 189 (99.4%)      2 of 2
``ctx``     238 of 240 (99.1%)      357 of 369 (96.7%)      4 of 5
``dma``     105 of 106 (99.0%)      229 of 232 (98.7%)      7 of 7
``fe``      27 of 27 (100%)         38 of 38 (100%)         6 of 6
``im``      56 of 56 (100%)         84 of 84 (100%)         7 of 7
``lane``    176 of 178 (98.8%)      373 of 376 (99.2%)      4 of 4
``meas``    28 of 28 (100%)         58 of 58 (100%)         4 of 4
``reg``     278 of 279 (99.6%)      187 of 188 (99.4%)      4 of 4
``ring``    25 of 25 (100%)         32 of 32 (100%)         2 of 2
``sched``   35 of 35 (100%)         73 of 74 (98.6%)        10 of 10
``top``     4 of 4 (100%)           --                      none
``trk``     232 of 233 (99.5%)      347 of 352 (98.5%)      none
Total       3,552 of 3,560 (99.7%)  2,312 of 2,354 (98.2%)  50 of 51
==========  ======================  ======================  ============

Every unit and the total reach 90% of their line and branch points. The one cover point without a
hit is ``AllocAtLimit`` of ``sn_ctx_admit.sv`` (an allocation that brings a lane exactly to its
load limit), which no allocation can reach (section `Admission Boundary`_). It is listed in
``dv/coverage/known_issue.txt``, so the report ends with KNOWN. The figures do not include the
large-build tests of ``sn_top`` or the loop runs, and ``make coverage`` was not run as a whole.

Gaps
----

The points without hits in the measured units belong mainly to the following behaviours.

=========  ==================================================================================
Unit       Behaviour without hits
=========  ==================================================================================
``acq``    A partition weight of zero read as one, a job that finds its replica already
           loaded for the same partition and skips the prologue, an input scale below the 13-bit
           clamp, four arms of the transform's stage geometry functions that return on the line
           of their condition, a queue refusal for a full queue or for zero bins or code length,
           a read burst cut at the end of a page, the E1-B replica (``SIGNAL_CBOC_DATA``), the
           clamps of the spectrum at full scale, and a noncoherent group that is not the last of
           its job.
``cs``     A fetch that finds the standby buffer's fetch still in flight.
``ctx``    A stop or overrun write-back of a running channel, a stop or start while a command is
           pending, the secondary-code alignment check of a dump interval, an overrun counted
           by the miss counters, the saturation of the late counter, the refusals for a code
           status and for slots, and a read of ``RESULT`` without a valid value.
``dma``    A token bucket that holds less than one record as it is charged, an occupancy that
           would fall below zero, the saturation of the ring's drop counter and a capture
           asked for by both partitions at once.
``lane``   A code jump past its limit in either direction, a hold request at or above its limit,
           the saturation of the sample count and a restore of a channel whose secondary code
           has one chip or none.
``reg``    The lock register written with bit 0 clear, and a channel request that completes
           while the channel arbiter is still in its request state.
``sched``  The comparator tree's right-hand winner.
``trk``    The wrap of a discriminator angle into the other half plane, the saturation of the
           stale-drop counter and the loop of the multiplier's sign constant, which runs only at
           elaboration.
=========  ==================================================================================

Measured Results
================

The figures of the following runs are not given in the sections above. A test of the suite is
run by ``make test-NAME``, and a run under ``make rated`` or ``make loops-long`` by its own rule
of that target.

Unit and Cluster Benches
------------------------

The figures of the unit and cluster benches are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 52 22

   * - Test
     - Result
     - Bound
   * - ``lane_rate``
     - 16.00 samples per clock while a job streams, and a mean context switch overhead of 8.13
       clocks per job at the rated job length.
     - 16 samples, at most 16 clocks
   * - ``ring_l1``
     - 16.000 samples per clock read by each lane.
     - 16 samples
   * - ``trk_burst``
     - 362 clocks per dump with every loop enabled.
     - at most 400 clocks
   * - ``trk_held_partition``
     - Dumps of both partitions on one lane, with the record output of one partition held. The
       other partition's record left after 691 clocks, and the lane did not stall.
     - 0.52 ms
   * - ``trk_settings_queue``
     - The last dump before a dump-interval command took the old gains and the first dump after
       it the new ones, both with an empty queue and with 96 dumps queued.
     - as specified
   * - ``cluster_slew_epochs``
     - All 5 epochs of a channel over a slew that spans two measurement epochs were captured
       once, and the two in the slewed span were flagged without phases.
     - once each
   * - ``ctx_commit_next_race``
     - Every commit for the next epoch made beside an epoch-start take was applied by the job of
       its target epoch, at offsets of -2 to +2 from the issue.
     - as specified
   * - ``dma_release``
     - The release of a freed channel under a halted ring took 1 clock.
     - at most 2 clocks
   * - ``acq_e1``
     - 16,385 clocks per Doppler bin and 426,023 clocks per job, at 16,384 points and 17 bins.
     - 16,388 and 426,700
   * - ``acq_share``, ``top_acq_share``
     - The worst imbalance at weights 3:1 was 48 bins in the unit and 48 bins through
       ``sn_top``.
     - at most 52 bins
   * - ``acq_reset_replica``, ``acq_reset_flush``, ``acq_reset_turn_end``, ``acq_reset_record``
     - A soft reset of one partition in every part of a job. The other partition's records were
       bit-exact, and none came from the reset partition.
     - as specified
   * - ``acq_groups``, ``acq_groups_reset``
     - Four and two records bit-exact with the job model and no assertion. Before the group
       count properties were changed, ``BlocksInRange`` fired at cycle 17,559, seven clocks
       after the first record, and ``GroupsInRange`` at cycle 20,577, after the soft reset at
       cycle 16,517.
     - as specified
   * - ``reg_map_large``, ``reg_map_small``
     - 32 and 16 peeks with the index rewritten 0 to 3 clocks after the ``PEEK_CTRL``
       response returned the first word, and the index registers read the new one. Before the
       peek held its own index, ``SnapshotRequestHeld`` fired on the first such peek.
     - as specified
   * - ``im_notch_windows``, ``im_notch_windows_e5``
     - Six windows of each notch judged as the rule gives, with windows 0 and 3 converged and
       window 2 (934 samples on) not. Before the change, both notches read 0 after window 0,
       and notch 0 read 0 after window 3 with the reset value alone changed. The notch model
       had the same fault before it was rewritten from the rule.
     - as specified
   * - ``im_chain``, ``im_chain_e5``
     - The notch frequency word error after settling was 2,772 words at most and 780 words rms.
     - 8,192 and 2,048
   * - ``loops_switch_e5``
     - Open and closed loop switched at random epochs, with the seeds rewritten on the running
       channel. Code 0.00140 chip and carrier 1.51 degree rms against the double-precision model.
     - 0.002 chip, 2 degrees

Ring Restarts
-------------

``dma_restart`` gives each ring of both partitions 14 slots, and the snapshot ring 8 slots filled
by one-word captures. After size - 5 records the read index is set to size - 5, the enable is
cleared and set again, and the ring must then take size - 1 records into slots 0 onward and drop
the next one. The same must follow when the window is shrunk below the ring and restored with a
read index of 2, and when the enable is cleared and set again with a read index of 3 while the
partition's last write waits 150 to 200 clocks for its response, so that the start waits for it.
The bench stands in for the register page and clears the read index in the clock after it sees the
ring active. The dump and peak rings are then started 20 more times with a read index of 1 left
over and size - 1 records offered back to back, the enable being set 0 to 19 clocks after the first
offer, and every record accepted while the ring reads active must be written. ``ring_restarts`` in
``reg_map_large`` and ``reg_map_small`` runs both restarts on every ring through the register
pages, against a model of the rings of the DMA section, and reads ``*_RIDX``, ``*_WIDX`` and
``*_DROPS`` after each. It then writes ``*_RIDX`` at 18 offsets around a window restore on every
ring and checks that a write performed up to the clock in which the page clears the register is
lost and a later one is kept.

On the design before the change, ``reg_map_large`` read ``DUMP_RIDX`` as 9 on page A after the
enable was set again (expected 0). ``dma_restart`` passed the enable, window and write steps,
because its page clears the read index, and failed in race step 13, where partition A's dump ring
wrote 12 of 13 records and dropped one although all 13 were accepted while it read active. Both
tests stop at their first failed check. The first version of the change replaced only the sampled
read index, and the ``all_traffic`` task of ``dma_isolation`` then failed at step 14, because a
read index from before activation could fail the settings check in the clock after activation, so a
ring left the active state and entered it again outside the clocks in which the checker allows a
change. The settings check made in the activation clock now leaves the read index out, and the task
passes. The runs on the design after the change are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 44 10 46

   * - Test or check
     - Result
     - Figures
   * - ``make lint``, ``make elab``
     - pass
     - 120 s and 73 s
   * - ``dma_restart``
     - pass
     - 6 records accepted in the first clock in which their ring read active
   * - ``reg_map_large``, ``reg_map_small``
     - pass
     - 66 read index writes lost, 6 of them in the clock of the clear, 42 kept
   * - ``dma_rings``, ``dma_rings_small``, ``dma_capture``, ``dma_classes``, ``dma_reads``,
       ``dma_release``, ``dma_isolation_sva``, ``dma_write_order_sva``, ``reg_header``
     - pass
     -
   * - ``top_soft_reset_small``, ``top_isolation_small``, ``top_reset_small``,
       ``top_acq_small``, ``e2e_soft_reset_small``, ``e2e_core_reset_small``,
       ``rated_isolation_small``
     - pass
     -
   * - ``reg_isolation`` (``quiet_a``, ``quiet_b``, ``reach_b``)
     - pass
     - bounded, depth 24, 224 s
   * - ``dma_isolation`` (``all_traffic``, ``reach_reads``)
     - pass
     - bounded, depth 16, 102 s
   * - ``e2e_ring_full_large`` (``make rated-e2e_ring_full_large``)
     - pass
     - ``DUMP_DROPS`` of B 117, 162 and 205, 355 records bit-exact, worst latency 0.306 ms
       (A) and 0.232 ms (B), build 562 s, simulation 279 s

No mutant row names ``sn_dma_ring.sv``, ``sn_reg_dump.sv`` or ``sn_reg_dma.sv``, so no mutant was
run. The long tasks of ``dma_isolation`` were not run.

Top-Level Runs
--------------

The figures of the runs through ``sn_top`` that section `Top-Level Acceptance Runs`_ and section
`Loop Results`_ do not give are listed in the following table. Latencies are those of the B
handshake after the last sample of an epoch.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result
   * - ``rated_large``
     - 3.5 ms of traffic with two slews. 262 records were bit-exact. The worst latency of this
       length was not recorded. The earlier run of 5.5 ms of traffic (7 ms simulated), which is
       not kept, gave lane loads of 640 units each and 466 records bit-exact, none missing,
       duplicated or late, with a worst latency of 27,569 clocks (0.281 ms). In that run every
       measurement capture of 84 to 117 channels per epoch matched the model, 23 of them after a
       reallocation, 4 after a slew and 86 on a job boundary, with PPS and two time marks.
   * - ``rated_small``
     - 7.5 ms of traffic with a lane load of 768 units. 231 records were bit-exact, with a worst
       latency of 9,745 clocks (0.099 ms).
   * - ``e2e_loop_switch_small``
     - 25 ms simulated, 863 records bit-exact.
   * - ``e2e_loop_switch_long_small``
     - 1,295 records of 48 channels were bit-exact (A 647, B 648). Channel 0 was closed from
       epoch 2 and open again from epoch 6, and the worst latency was 8,688 clocks (0.088 ms).
       This run was made when it was the suite's ``e2e_loop_switch_small``.
   * - ``e2e_soft_reset_large``, ``e2e_soft_reset_small``
     - The soft resets with a burst half sent took 71 and 111 clocks (large) and 64 and 38 clocks
       (small), within the bound of the DMA section. The other partition's records stayed
       bit-exact and on time.
   * - ``e2e_commit_race_large``
     - Of the 16 raced commits, 15 were applied and 1 was answered LATE. Every raced record was
       bit-exact.
   * - ``e2e_isolation_large``
     - A's 24 records were bit-exact and on time. B's freed channel was released 18 clocks after
       its FREE under the halted ring.
   * - ``rated_isolation_small``
     - 5 ms. A's 104 records were bit-exact, none missing, with a worst latency of 10,509 clocks
       (0.107 ms), and A's event, error, late, stale, miss, drop and acquisition counters read 0.
       Every answer to B was as specified: 66 refused channel writes, 7 LATE commits, 20
       decoder refusals, 347 FULL, 1 REGION and 1 SIZE refusal, and B's ring full at 15 records
       and then halted.
   * - ``rated_isolation_large``
     - 8 ms. Lane loads of 640 units each. A's 428 records were bit-exact, none missing, with a
       worst latency of 29,226 clocks (0.298 ms), and A's counters read 0. Every answer to B was
       as specified: 100 refused channel writes, 12 LATE commits, 28 decoder refusals, 557 FULL,
       1 REGION and 1 SIZE refusal, and B's ring full at 15 records and then halted.
   * - ``top_acq_small``, ``top_acq_large``
     - Peak record against the job model and the generated signal. Small build: delay 335
       (truth 335.295) and bin -2 (truth -1.7). Large build: delay 1,361 (truth 1,360.996) and
       bin 1 (truth 1.2), measured before the snapshot buffer format and not run since.
   * - ``top_acq_start_records_small``
     - Peak delay 14,602 (truth 14,601.894) and bin -3 (truth -3.48), search estimate -873.5 Hz
       (truth -870 Hz), code error -0.027 chip, 5 search records and 3 tracking records
       bit-exact. This run was made when it was the suite's ``top_acq_start_small``.
   * - ``e2e_e1_sec_switch_long_small``
     - The E1 pilot channel's secondary codes came on from epoch 32 and 5 periods per dump ran
       from epoch 33. All 35 records were bit-exact against the model (5,961 checks). The run
       took 49 minutes of simulation with ``make long-e2e_e1_sec_switch_long_small``.
   * - ``e2e_e1_pilot_closed_long_small``
     - 50 closed-loop epochs of the E1 pilot through the small build, every record bit-exact.
   * - ``e2e_cw_notch_small``, ``e2e_cw_notch_large``
     - Prompt-to-noise power with the jammer and notch 0 on against the jammer-free run, 2.93
       against 2.41 dB (small) and 1.63 against 1.34 dB (large).

The 45 ms rated runs of section `Top-Level Acceptance Runs`_ took 72 minutes (large) and 32
minutes (small) with their builds.

Code SRAM Reset Cones
---------------------

``make elab`` walks the input cone of each code SRAM wrapper (``req_i``, ``we_i``, ``addr_i``,
``wdata_i`` and ``wmask_i``) back to flops in the flattened netlist of each build and fails when a
flop in it has an asynchronous pin whose own cone reaches a port or another flop with an
asynchronous pin. It also fails when it finds no code SRAM wrapper. The cones found before and
after the code unit took the clocked copy of the core reset are given in the following table, per
code SRAM.

=====  ===============  ==================  ===============  =================
Build  Flops before     Not clocked before  Flops after      Not clocked after
=====  ===============  ==================  ===============  =================
Small  38 (276 bits)    36                  28 (235 bits)    0
Large  77 (493 bits)    69                  58 (432 bits)    0
=====  ===============  ==================  ===============  =================

Before the change the cone held the slot counter, ``host_seen_q``, ``host_ok_q`` and the fetch
buffers of the engines, the window registers and pending flop of both pages, the code arbiter, the
lock page settings and the acquisition replica (through the acquisition request), and lane restore
and NCO flops (through the lane start into the fetch request). Every one of these was cleared by
``u_rst_sync.release_q`` as soon as ``rst_ni`` fell. No simulation with the timing model of the
SRAM macros was made, because the project's simulators do not evaluate its timing checks.

After the change ``make lint``, ``make elab``, the ``cs_*`` tests, ``cluster_code_sram``,
``reg_map_small``, ``reg_map_large``, ``reg_header``, ``top_reset_small``,
``e2e_core_reset_small``, ``e2e_e1_pilot_small`` and ``top_acq_small`` passed. Mutant row m18 was
killed by ``cs_lfsr``, m17 was proved equivalent, and the three tasks of the proof
``reg_isolation`` passed at depth 24. The other tests of the suite were not run on this change.

Mutant Runs
-----------

``dv/mutants/table.csv`` holds 75 rows. These are deliberate test bugs, each applied to a copy
of the repository. The 16 faults that had left the table or were drawn again are back as rows m84
to m99, and the fault of m41 as m100. Of these 17 rows, 14 were killed in their last runs, m87 and
m88 are proved equivalent, and m94 is killed by ``sched_flags`` since the bench's model checks
the flags of free and pending slots (section `Scheduler Bench`_). m71 is killed by the cycle
watchdog of ``ctx_soft_reset``. The other 57 rows were last run as a whole on an earlier revision
of the RTL, where each was killed or proved equivalent (m07, m17 and m30) or is waived (m12 and
m28). m07, m17, m30, m87 and m88 are proved equivalent in every run, m88 by k-induction with the
invariants in ``dv/mutants/invariants/m88.sv``. The rows that came back are listed in
``dv/mutants/README.rst``. After the changes to the ring peek, the notch convergence flag and the
group count property of the power stage, the rows on those files (m09, m45, m46, m47, m60 and
m61) were run again with ``dv/mutants/run.sh ID``, and each was killed by its test.

Soft Reset in the Snapshot Reads, Ring Activation and Peek Index
----------------------------------------------------------------

These top-level tests of the small build were written from the specification. Their outcomes on
the RTL before the read engine showed every owed beat, the ring read index was cleared on
activation and the peek held its word index are listed in the following table. All six pass on
the present RTL (``.ci/run``).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Outcome before the changes
   * - ``top_ring_enable_small``, ``top_ring_window_small``
     - After the ring is active again, ``DUMP_WIDX`` reads 0 but ``DUMP_RIDX`` still reads 9 on
       both pages. Of the 13 later records each ring takes 8 (slots 0 to 7) and drops 5, against
       13 and none on A and 10 and 3 on B. The 34 records that landed equal the model's, and the
       run ends when A's ninth record of the second run never arrives.
   * - ``top_peek_hold_small``
     - The first index write during a peek fires ``SnapshotRequestHeld`` in the register unit's
       peek arbiter, which stops the run, so the data were not compared.
   * - ``top_acq_sweep_a_small``, ``top_acq_sweep_b_small``
     - Both give the same outcome, with the roles of A and B exchanged: the first run and 198
       placements, which reach every clock of the four ranges. 72 soft resets did not end. These
       are the starts from 4 clocks before to 11 clocks after the AR of bursts 2, 9 and 17, from
       124 to 128 clocks after the AR of burst 9 (up to the AR of burst 10), and from 4 clocks
       before the first burst to 18 clocks after it, which covers the second burst 2 clocks
       later. In each the page took no transfer and the other partition's job was not served until
       the bench's core reset. The other 127 ended within 2,025 clocks against a bound of 4,397,
       and the other partition's record matched the model.
   * - ``top_acq_sweep_random_small``
     - 9 of 16 soft resets did not end, among them one 121 clocks after a burst's AR, where the
       reader presents its next request. The other 7 ended within 2,043 clocks against a bound of
       at least 10,130, each with the other partition's record exact.

With the read beats shown, both deterministic sweeps then stopped on ``AcqHeld`` in
``sn_cs_code_ram`` at a soft reset whose first clock is 10 clocks after the submission, while the
replica waits for its code slot. The replica withdrew its request in the abort state. It now
holds the request until ``ready`` (section `Code Reads in a Soft Reset`_), and on that RTL
``top_acq_sweep_a_small`` and ``top_acq_sweep_b_small`` run 200 placements each with the longest
soft reset 2,095 clocks against the bound of 3,136 clocks, and ``top_acq_sweep_random_small`` 17
placements with the longest 2,088 clocks. Each sweep places the start of the soft reset on every
clock of its four ranges only, not across the whole of a job's reads.

Requantizer Entry Stage
-----------------------

After the requantizer was changed to register each sample's weight and window end flag on entry,
``make lint`` and ``make elab`` passed, the tests ``im_requantizer``, ``im_requantizer_e5``,
``im_burst_train``, ``im_chain``, ``im_chain_e5``, ``im_notch_windows`` and ``im_notch_windows_e5``
passed, mutant rows m03 and m04 were killed by ``im_requantizer``, and ``make gate-im`` passed on
the new netlist. The new tests ``im_requantizer_settings`` and ``im_requantizer_settings_e5`` change
the target and the fixed threshold in every cycle and clear the mode for single cycles. They first
stopped on a mismatch (threshold 1, model 7) where a window steps down from a fixed threshold of 0,
because the model formed T + d in unsigned arithmetic. With the model's step formed signed and
clamped as the specification states, both pass on the RTL before and after the change. In scratch
copies of the new RTL that took the step's target, the step's mode or a blanked sample's target
from the wrong cycle, both failed, while ``im_requantizer``, ``im_requantizer_e5`` and
``im_burst_train`` passed on those three copies.

Known Issues
============

The following tests, targets and limits are open. The synthesis and layout issues are given in
the known issues of the synthesis document.

Known-Issue Marks
-----------------

A failing test stays in the suite with a mark in its manifest that names the one check it
excuses. The fields of a mark are listed in the following table.

===============  ===================================================================================
Field            Content
===============  ===================================================================================
``KNOWN_ISSUE``  The reason, on one line
``KNOWN_CHECK``  Extended regular expression of the line that the excused check prints when it fails
``KNOWN_VALUE``  Optional, ``name lo hi``: the range of the number printed after ``name`` in that line
===============  ===================================================================================

``dv/run_test.sh`` writes KNOWN, which does not fail CI, in two cases only:

* The generator exits with code 1, its last line matches ``KNOWN_CHECK`` and it printed no Python
  traceback. The build and simulation are then not run.
* The simulation ends normally and every error line of its log (``%Error``, ``%Fatal``,
  ``Assertion failed``, ``MISMATCH`` or ``TEST FAILED``) matches ``KNOWN_CHECK``, except one
  closing ``TEST FAILED N errors`` line whose count equals the number of matching lines.

With ``KNOWN_VALUE``, at least one matching line must print the value and every value printed must
lie in the range. A marked test is simulated with Verilator's error limit raised, because by
default the first failed check stops the simulation before the later checks are made. Every other
outcome of a marked test is FAIL, with the reason why the mark did not apply: a build failure or
time-out, a generator that failed elsewhere, a wall-clock time-out, a crash, an assertion, another
error line, a missing ``TEST PASSED`` line for another reason, and a value out of range or not
printed. A mark needs both ``KNOWN_ISSUE`` and ``KNOWN_CHECK``. For a known test
``dv/summary.sh`` prints the failed line, the measured value with its range and the stage that saw
it, and it fails a KNOWN status that does not give them.

The coverage report and the proofs keep their marks in lists of their own.
``dv/coverage/known_issue.txt`` names, with a reason, the cover points that may go without a hit
(section `Coverage Below Target`_). ``dv/formal/known_issues.txt`` names known proof failures one
at a time, each by the failed property (its SymbiYosys name or its file:line) or as ``undecided``
for a time-out or an UNKNOWN result. A task is KNOWN only when every failure in its log has a line.

The marks of the suite are listed in the following table. The results were measured by
``dv/run_test.sh`` on each manifest, as the rules of ``make rated-NAME`` and ``make long-NAME``
run it (section `Checks of the Marks`_).

=================================  ==========================================  ============  =======
Test                               Excused check                               Range         Result
=================================  ==========================================  ============  =======
``e2e_cw_notch_pooled_small``      Loss within three standard errors of the    0.6 to 1.0    0.93 dB
                                   1 dB bound, standard error below 1 dB       dB
``loops_cold_e6_35``               Double-precision phase lock later than      epoch 551     599
                                   epoch 550, and secondary sync missed        to 602
``loops_cold_l5_35``               Double-precision phase lock later than      epoch 501     602
                                   epoch 500, and secondary sync missed        to 602
``loops_cold_e5a_35``              E5 search trials above 0.1/T                1 to 10 of    7
                                                                               200
=================================  ==========================================  ============  =======

Epoch 602 means that the loops did not hold phase lock at the end of the 602 model epochs.

Checks of the Marks
-------------------

Each marked test was run with ``dv/run_test.sh``, and each mark was then tried against failures
planted on copies: manifests copied under other names, a clone of the repository for the bench
and proof changes, and merged coverage data edited in the build folder. The planted failures are
deliberate test bugs and are not committed. The runs were made on the shared 8-core machine at a
load average of 10 to 22, and they are listed in the following table.

=====================================  ==========================================  ==================================
Run                                    Change on the copy                          Result
=====================================  ==========================================  ==================================
``e2e_cw_notch_pooled_small``          none                                        KNOWN, loss 0.93 dB, standard
                                                                                   error 0.12 dB, 576 records
                                                                                   checked after the marked check,
                                                                                   182 s
``loops_cold_e6_35``                   none                                        KNOWN, lock from epoch 599, 13 s
``loops_cold_l5_35``                   none                                        KNOWN, lock from epoch 602, 26 s
``loops_cold_e5a_35``                  none                                        KNOWN, 7 of 200 trials, 2 s
Notch manifest copy                    ``TIMEOUT`` of 60 s                         FAIL, wall-clock time-out
Notch manifest copy                    ``KNOWN_VALUE`` range 0.0 to 0.5 dB         FAIL, value 0.93 out of range
Notch manifest copy                    Jammer word 0x8320d for the notch check     FAIL, 48 notch distance errors
                                                                                   beside the marked check
Notch bench copy                       One record word of channel 5 expected       FAIL, 12 record errors beside the
                                       with bit 0 flipped                          marked check
E6 manifest copy                       Model lock limit 600, sync limit kept       FAIL, the sync line alone gives no
                                                                                   lock epoch
E6 manifest copy                       Search bound 0.05/T                         FAIL, the search fails first
E6 manifest copy                       Loop model reads a missing folder           FAIL, traceback
``make coverage-small``                none                                        KNOWN, 144 tests, no shortfall
                                                                                   but ``AllocAtLimit`` (section
                                                                                   `Measured Figures`_)
``meas_epochs`` coverage data          none, reported for ``meas``                 PASS, 28 of 28 line points, 58 of
                                                                                   58 branch points, 4 of 4 covers
``meas_epochs`` coverage data          Every second line and branch point of       FAIL, 50.0% of lines and branches
                                       ``meas`` without hits
``meas_epochs`` coverage data          No hit on cover point ``EpochPublished``    FAIL, cover point not listed
Made-up data of ``meas``, ``ctx`` and  Every point hit except the listed cover      KNOWN
``sched``                              point
Made-up data of ``meas``, ``ctx`` and  ``RestoreStalled`` without a hit as well    FAIL, cover point not listed
``sched``
Made-up data of ``meas``, ``ctx`` and  Every point hit                             PASS, with a line for the listed
``sched``                                                                          point that can go
Made-up data of ``meas``, ``ctx`` and  A listed cover point that the RTL does not  FAIL, unknown cover point
``sched``                              declare
``dma_write prove`` in a clone         Depth assertion fails, listed by file:line  KNOWN
                                       and as undecided
``dma_write prove`` in a clone         Depth assertion listed alone                FAIL, undecided not listed
``dma_write prove`` in a clone         Beat assertion fails as well                FAIL, the beat assertion is not
                                                                                   listed
=====================================  ==========================================  ==================================

The coverage rows on ``meas_epochs`` data were made with ``make coverage-report
COVERAGE_TESTS=NAME COVERAGE_UNITS=meas`` on a copy of the test's data, and the made-up rows with
``dv/coverage/report.py`` alone and the present list. The two rows with a planted shortfall on
``meas_epochs`` data were also run with the earlier Makefile, report and list of four points,
which accepted any below-goal exit while ``known_issue.txt`` was not empty, and both read KNOWN. The last proof row was also run with the earlier
``dv/formal/run.sh``, which matched its list per task, and it read KNOWN. The earlier
``dv/run_test.sh`` wrote KNOWN for any failure of a marked test, which follows from the script
and was not run for the test rows.

Notch Loss over 48 Channels
---------------------------

``e2e_cw_notch_pooled_small`` (``make rated``) loses 0.93 dB of prompt-to-noise power with notch
0 on, with a standard error of 0.12 dB. The loss is less than three standard errors from the 1 dB
bound, so the test gives no verdict and is a known issue. The run without the notch,
``e2e_cw_open_small``, passes in the suite with a loss of 5.34 dB and a standard error of 0.23 dB
(section `Interference Results`_). The one-channel tests ``e2e_cw_notch_small`` and
``e2e_cw_notch_large`` pool five records, which spread the noise tap estimate by several dB, so
their check of the 1 dB bound is not resolved either. The notch bounds of the specification were
set after the first unit runs.

Cold Start at 35 dB-Hz
----------------------

The host's cold start (tracking section, Cold Start) searches the Doppler on open-loop channels
and starts the channel within 0.1/T. At 45 dB-Hz it locks E1 pilot and data, E5 AltBOC, E5a, L5
and E6 in the loop bench, and at 35 dB-Hz E1 pilot, E1 data and E5 AltBOC. At 35 dB-Hz the
double-precision loops of L5 did not lock within 600 dumps and those of E6 only at dump 599 from
the search's residual error, so ``loops_cold_l5_35`` and ``loops_cold_e6_35`` are known issues,
and the E5a search misses its 0.1/T bound in 7 of its 200 trials, two of them by about 1.5/T
(``loops_cold_e5a_35``). All three run under ``make loops-long``. Their checks run in the
generator, so while they fail the three tests stop before the build, and their RTL runs (lock,
sync, records and update entries against the model) are not made. An L5 or E5 period does not fit a transform, so these bands start from a fix
on another band. The E5 AltBOC start from the E5a lobe is assumed to be within 0.03 chip and
10 Hz, which is not measured. One cold start runs through ``sn_top`` (``top_acq_start_small``),
for E1 at 50 dB-Hz, with one dump per search channel instead of 25 and no fine search, because
the wide fit alone meets the start bound at that level.

C/N0 Estimate
-------------

The requantizer loss is removed by the ``snr_scale`` setting, which the host must set for its
threshold. One noise value per dump spreads a 100-dump estimate by about 0.4 dB (one sigma), so
the 1 dB bound does not hold for every seed.

BOC Check Tap Offset
--------------------

The BOC ambiguity check jumps the right way only with the very-early and very-late taps at half a
chip. This was found by reasoning and checked numerically. The specification does not state the
offset.

Secondary-Code Switch Limits
----------------------------

The tracking processor synchronizes a channel only when it starts with ``sec_wait`` set, because
the processor stops comparing once a dump reports its codes on. The store refuses a START or a
commit that breaks a host rule of the switch (channel section, Secondary-Code Switch Setup, tested
by ``ctx_switch_setup`` and ``ctx_sec_interval``). It cannot see when the switch has happened, so
a longer dump interval staged before it is accepted, and the host must wait for a record with
``sec_on``. Gains for 20 ms dumps need a PLL noise bandwidth of about 5 Hz, because an update
applies two epochs after its dump and a 10 Hz loop rings. A loop state initialized again after the
switch regains sync from wiped dumps (``loops_sec_switch_lost_e1``), and a dump takes the settings
of its own epoch (``trk_settings_queue``).

Closed Loop through ``sn_top``
------------------------------

The 50-epoch E1 pilot run is made through the small build's top. The 50-epoch E5 AltBOC run took
104 minutes and was made before the secondary-code switch was merged, and its 20-epoch run with
the switch took 61 minutes, both on a loaded machine (section `Loop Results`_). The 50-epoch E1
pilot run through the large build has not been run (section `Planned Tests`_). An open-to-closed
switch and back runs through the small build's top under its rated mix
(``e2e_loop_switch_small``).

Tracking Wait at the Processor's Own Ports
------------------------------------------

``trk_held_partition`` passes. A dump whose mailbox entry is still occupied waits in one register
per lane and partition, so the lane stays free. A second such dump of the same partition on the
same lane still stalls the lane (tracking section, Known Issues). In ``sn_top`` the scheduler's
hold on the update entry prevents it (``trk_held_with_hold``), which is argued from the
specification.

Dump Before the Next Job
------------------------

A dump takes the settings copied by the restore of its epoch, which assumes that a lane delivers a
job's dump before the channel's next job is issued. ``sn_dump_job_checker`` checks this in every
test of the shared ``sn_top`` builds (section `Proofs`_). The fault that the check is meant for,
a retire stage that no longer waits for the dump take, was not run, and by reasoning it would not
be caught, because in ``sn_top`` the tracking processor takes a dump within a few clocks.

Top-Level Runs Not in the Suite
-------------------------------

Use case 2 at the rated mix runs in the suite in the small build (``rated_isolation_small``). Its
large-build run (``rated_isolation_large``) is under ``make rated``. The isolation runs do not
check B's peak records, because their snapshots are not generated. Random churn in the rated runs
never met a job, a dump and a record in flight at once, so that case is staged in
``e2e_free_in_flight_large`` only. The three staged rated-mix cases (``e2e_free_in_flight_large``,
``e2e_ring_full_large``, ``e2e_reset_waiting_large``) and the 45 ms rated runs are under
``make rated``, not in ``make test``. A slew across two measurement epochs is run in the unit and
cluster benches, not through ``sn_top``.

Acquisition
-----------

The peak list holds the four largest cells, which can be adjacent cells of one peak, as
specified. A code read error (status 3) arises only when the lock split moves under a queued job
and is tested at unit level only, like a read refused by the memory window. Twenty noise trials
bound the ratio bias but cannot resolve a 1% false-alarm rate, and single-trial ratios differ from
the float model by up to 8% (section `Detection Rate`_). The sharing bound at 3:1 is reached in
the start-up transient. Top-level acquisition tests run with no channel tracked during the job,
and ``top_acq_start_small`` tracks channels only after it.

Blanker and Notch Limits
------------------------

The guard before a burst is at most 7 samples, so pulse edges below the threshold reach the
notches. The convergence flag is also set on noise alone. Blanked samples weigh the requantizer
window at its target, so bursts hold the threshold (``im_burst_train``, section
`Interference Results`_).

Time Marks Closer than 18 Clocks
--------------------------------

Time marks are queued four deep, then lost and counted in ``TM_LOST``. That the DMA engine loses
none at 18 clocks is argued from its staging time and not tested at the top level.

DMA Engine Limits
-----------------

Generations count modulo 256 in the per-channel release. Only one partition's acquisition reads
are on the bus at a time. A capture keeps a count of blank flags in its record, not the flags of
each word.

Admission Boundary
------------------

An allocation to exactly 819 or 820 units and the SLOTS refusal cannot occur, because every
channel costs a multiple of 16 units. The tests check 816 units accepted and 832 refused
(``e2e_admission_large``, ``sched_admission``).

Waived Mutants
--------------

Rows m12 and m28 are waived by argument, not proved. Each register is loaded before every use
and otherwise drives only an AXI address or bank addresses that nothing reads. A proof of m12 with
the address masked by its valid did not finish within 600 s, and induction cannot model the SRAM
macros.

Coverage Below Target
---------------------

``make coverage-small`` ran all 144 of its tests, and every unit and the total reach 90% of
their line and branch points (section `Coverage`_). The cover point ``AllocAtLimit`` has no hit
because no allocation can reach it, and it is the only shortfall that
``dv/coverage/known_issue.txt`` excuses. The large ``sn_top`` tests and the loop runs were not run
with coverage. A point missed in one instance only is hidden, because the report merges instances
and benches. Coverage is not part of ``make ci``.

Proof Limits
------------

The isolation proofs of the register pages, the channel state store and the DMA engine are
bounded (section `Proofs`_), and the START of a channel lies beyond the store's depth of 24, so it
is checked by the bound checker in simulation only. Dump order is proved in three stages, with the
fetch handshake between the mailbox and the datapath proved on both sides. The lane side of the
mailbox's assumptions, the DMA record queue and issue arbiter, the assumptions of ``dma_write``,
the progress of a dump and the record contents are left to simulation (section `Dump order by
stages`_). The deadline proof covers four channels on one lane, far below the admission limit,
and holds for ticks below 2^50 - 2^20. The two long tasks of ``dma_isolation`` run only with
``FORMAL_LONG=1``.

Test Run Time
-------------

CI aims at 30 minutes for ``make ci`` on eight cores and 100 minutes for ``.ci/run`` held to two
cores. ``.ci/run`` on a clean clone with an empty ``HOME``, on the 8-core machine with no other
job, took 2,067 s to the end of its test stage: installation, lint and elaboration 168 s, then
``make test`` with a wall time of 1,899 s, with ``make formal`` beside it (every task passed within
about 20 minutes). That run found one failure, ``ctx_soft_reset``, whose check still expected the
store idle two cycles after a soft reset began. The store now registers its soft reset and the
specification gives three, the check was changed to that, and the test passed alone.
``make mutants`` was then run in the same clone and took 581 s, so ``make ci`` takes about 44
minutes on eight cores, above its aim. The runs used 327 processor-minutes (251 for lint, elaboration,
tests and proofs, 76 for the mutants), so ``.ci/run`` held to two cores cannot take less than
about 164 minutes. It was not run held to two cores. The largest shares are the top-level runs of
the shared ``sn_top`` builds and the builds of the full-size channel bench and the two shared
benches (section `Build and Run Times`_).

The latest ``.ci/run`` on a clean clone with an empty ``HOME``, on the same machine with no other
job, passed in 3,361 s: 222 tests with a wall time of 2,609 s for ``make test`` and every proof
task beside it, then ``make mutants`` in 628 s. It used 382 minutes of user and 13 of system
processor time, so ``.ci/run`` held to two cores cannot take less than about 198 minutes. The eight
tests of the code read-ahead add about 80 processor-seconds and one build of the small acquisition
bench.

Code SRAM Inputs after Core Reset
---------------------------------

The flops ahead of the code SRAMs that sample signals of units on the asynchronous copy of the
core reset can go metastable at the first clock edge after ``rst_ni`` falls. These are the engine
flops that take the lane requests, ``host_ok_q`` and ``acq_ok_q``, which take the lock page split,
and the copies of the acquisition request. Each has one clock, less the logic up to the SRAM, to
resolve before the SRAM samples it, as the first stage of a synchronizer has. Only ``host_ok_q``
reaches the write enable, and either of its values gives a whole word or none. This was found by
reasoning and is not measured.
