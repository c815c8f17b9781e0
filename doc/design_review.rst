#############
Design Review
#############

.. sectnum::

Findings
========

The architecture was reviewed before design work by working concrete cases through it. The
findings below each name the failing case, its severity, the change made to the design and the
test or run that covers it. A test named as not yet built is listed among the known issues in the
README.

The first review produced the following findings.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A channel switched from open to closed loop at epoch 50 waits at the epoch start for the
       update entry of dump 48, which open loop never wrote, so it is held until the ring
       overruns. A start in closed loop waits for the entry of epoch -2 in the same way.
     - High
     - Every dump produces an update entry, a null entry in open loop. Start presets the entries
       of epochs -2 and -1 as null. The mode latched at the epoch start travels with the dump.
     - ``ctx_start_null`` (closed-loop start on null entries), ``sched_hold``, ``cluster_jumps`` (open and closed loop with entries), ``trk_loops`` (an entry for every dump through closed, lost-lock, open and reopened loop, at the tracking processor alone), ``loops_e1_closed`` and ``loops_e5_closed`` (closed-loop start with loop updates), ``loops_switch_seeds_e5`` (eight switches by command on one channel, bit-exact), ``loops_switch_e5`` (open and closed loop switched at random epochs with the seeds rewritten on the running channel, in the loop bench). ``e2e_loop_switch_small`` (open to closed loop and back through ``sn_top`` under the small build's rated mix).
   * - 2
     - On an idle lane the update of dump 41 lands before epoch 42 starts and overwrites the update
       of dump 40 that epoch 42 needs, so the applied update depends on queue depth.
     - High
     - Two update entries per channel, selected by epoch parity.
     - ``sched_hold`` (each restore carries the entry of its parity with 1.5 ms tracking latency), ``loops_e1_closed`` and ``loops_e5_closed`` (bit-exact closed loop with the next job issued as soon as its entry is present). A closed-loop run on a lane at 80% is not built.
   * - 3
     - A slew applied at the restore of an already released job makes the lane read samples the
       writer has not reached, which come from one ring period earlier.
     - High
     - A slew retires its job with no samples and writes back b + N as the next start. The ring
       flags every read at or ahead of its write index.
     - ``cluster_slew`` (slews longer than a code period with the previous dump held back), ``lane_commands``, ``ring_l1`` (error flag at or ahead of the write index).
   * - 4
     - A command committed 40 clocks after the context prefetch of the job that starts its target
       epoch passes the late check, and the job runs without it.
     - High
     - Commands become visible on a final commit write. The epoch-start restore and the commit
       pass one arbiter that records the started epoch in flops, and a later commit for that
       epoch is refused as late.
     - ``ctx_commit_race``, ``e2e_commit_race_large`` (eight commits per partition around the release of epoch-start jobs on the rated start, each applied at its epoch or answered late, and every commit answered before the release accepted)
   * - 5
     - A channel freed on lane 0 with a job in flight is allocated on lane 2 and started. Lane 0's
       write-back then overwrites the new state and its old dump reaches memory after the new
       run's first dump.
     - High
     - A generation per channel in flops, bumped on allocation, free and ownership change, is
       carried by every job, write-back, dump, update and record. A busy bit is visible to every
       lane, and stop or free completes only when nothing of the channel is in flight.
     - ``ctx_free_realloc``, ``sched_busy_churn``, ``trk_stale_queue``, ``trk_busy`` (each channel's tracking busy bit set exactly while a dump of it is held, with no gap and no other channel shown), ``dma_release`` (stale records dropped by generation, a freed channel released under a halted ring and under a stalled memory, reallocation to the other partition), ``e2e_isolation_large`` (a channel freed under a halted ring through ``sn_top`` and started on another lane), ``e2e_free_in_flight_large`` (a FREE through ``sn_top`` while ``STATUS`` shows the channel's job, dump and record in flight, reallocation on another lane, the old record dropped as stale and every record bit-exact)
   * - 6
     - A partition soft reset clears its ring while its 8-beat burst has sent 3 W beats. The
       remaining beats are never sent, and the other partition's next burst can never send data.
     - High
     - The soft reset fences the partition's traffic first, sends the W beats of every issued
       burst, drains and discards its B and R responses, then clears. The page accepts no
       transfer until this ends, within the bound the specification states.
     - ``dma_rings`` (burst half sent under slow memory, other partition in order), ``dma_reads`` (reads outstanding at the soft reset, beats discarded, idle only after the last R beat), ``top_soft_reset_large``, ``top_soft_reset_small``, ``e2e_soft_reset_large`` and ``e2e_soft_reset_small`` (each partition reset through ``sn_top`` with a burst half sent under one beat in four clocks, the other partition's records exact and on time)
   * - 7
     - Two channels started 3 ms in the past on a shared lane release 72 jobs at once, which run
       ahead of the other partition's next job and make it miss its deadline.
     - High
     - A channel can only start at or after the ring's write index.
     - ``ctx_start_checks`` (one sample in the past refused, at the write index accepted), ``e2e_admission_large`` (the same through ``sn_top``, and no epoch held after the start)
   * - 8
     - A backward BOC correction of half a chip at an epoch start moves the prompt back across the
       code wrap, which is then crossed again 12 samples later, producing a runt dump or a
       duplicated one.
     - High
     - A backward jump is a code hold that masks samples and holds the code engine while the code
       NCO advances. A forward jump steps the engine. Neither moves the epoch count or the
       secondary-code index.
     - ``cluster_jumps`` (jumps of 2.5 and 8 chips either way on the E1 pilot with its secondary code), ``cluster_sec_switch`` (jumps of 1.5 chips forward and 2.5 chips back at the epoch start that places the secondary code), ``lane_commands``, ``cs_lfsr``
   * - 9
     - One partition loads 16-chip codes on 64 channels and dumps every code period. Each job then
       costs more lane time than admission assumes, and its dumps delay the other partition's in
       the tracking processor.
     - High
     - Dump intervals under 1 ms at the nominal chip rate and code rates above the code engine's
       capacity are refused. The tracking processor serves one queue per partition alternately.
     - ``ctx_start_checks`` (interval), ``cs_refusal`` (code rate), ``trk_alternate`` (alternate service under a flood), ``trk_held_with_hold`` (a partition's held records fill its mailbox entries on a lane shared with the other partition, whose dump passes), ``e2e_isolation_large`` (B churns, slews, floods acquisition and has its ring halted while A's records stay exact and on time)., ``e2e_ring_full_large`` (rated mix with B at its shortest dump interval and its epochs aligned, its ring full and its acquisition queue kept full, its drop count exact and A's records exact and on time)
   * - 10
     - 32 E1 and 32 E6 memory codes need 4,608 words in each code SRAM, which held 4,096.
     - High
     - Each code SRAM holds every memory-code channel of the build plus 25%: 6,144 words in the
       large build and 3,072 in the small.
     - ``cs_rated_mix``, ``cluster_code_sram``, ``rated_large`` (all memory codes of the rated mix loaded through both pages at once, every record bit-exact)
   * - 11
     - 128 channels with aligned 1 ms epochs emit 128 dumps within 83 us, while the tracking
       processor retires about 20, so small lane FIFOs stall the lanes for tens of thousands of
       clocks.
     - High
     - A per-channel mailbox with two entries by epoch parity, per-partition arrival queues,
       32-record DMA queues per partition and class, and a stated memory acceptance of one write
       beat in four clocks for the latency guarantee.
     - ``trk_burst`` (aligned epochs on every channel, no lane stall), ``dma_rings`` (32-record queues, one beat in four clocks), ``rated_large`` and ``rated_small`` (rated mix with aligned epochs at one beat in four clocks, worst record latency 0.28 ms and 0.10 ms)
   * - 12
     - The E5a and E5b pilots carry different secondary codes, so with one pilot secondary code
       the E5b half has the wrong sign on about half of the epochs.
     - High
     - Each of the four code generators has its own secondary code of up to 100 chips.
     - ``cluster_signals`` (AltBOC with four distinct secondary codes, bit-exact), ``cs_lfsr``, ``loops_accuracy_e5`` (1,000 closed-loop epochs of E5 AltBOC with the four distinct secondary codes, ``make loops-long``)
   * - 13
     - At every measurement tick 128 channels end a job and send a record through tracking,
       leaving 22 clocks per record in its share of the latency.
     - Medium
     - The lane captures code and carrier phase at the measurement sample from its per-sample
       phases, and the channel's next dump carries them.
     - ``cluster_epoch_edges``, ``lane_commands``, ``rated_large`` and ``rated_small`` (epochs at 1 ms on the rated mix, every capture against the model)

A second review of the plan produced the following cases.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - 25 A and 25 B L1 channels share a lane. B's ring halts and tracking holds B's channels for
       2 ms. When B resumes, each of its channels has about 12 released jobs with passed
       deadlines, which earliest-deadline-first runs ahead of every A job, so A misses deadlines.
     - High
     - A channel resuming from a hold ranks below every on-time job until it has caught up.
     - ``sched_resume``
   * - 15
     - A channel sits on a side peak half a chip away. Dump k and dump k + 1 both fail the
       ambiguity check, so two half-chip jumps are issued and the channel oscillates between the
       side peaks.
     - High
     - After an entry that carries an ambiguity jump, the check is suppressed for the next dump and
       its averages restart two dumps later.
     - ``loops_boc_late_e1``, ``loops_boc_early_e1`` (E1 pilot started on either side peak, exactly one jump in 60 epochs)
   * - 16
     - The measurement epoch and DMA regulator settings have no owner, so partition B can change
       the interval under A's records or slow A's dump class.
     - High
     - The lock page names the measurement-epoch owner, and the regulator settings are written
       only through the lock page.
     - ``reg_map_large`` (measurement settings refused to the other page, regulators only on the lock page)
   * - 17
     - A partition soft reset clears the rings while aligned dumps wait in mailboxes. They are
       written into the new ring after reset, or reset waits for them and hangs on a fenced full
       queue.
     - High
     - Soft reset bumps the generation of every channel of the partition, discards its stale
       dumps and queued records without needing DMA space, and ends only when none remain.
     - ``ctx_soft_reset``, ``dma_rings`` (queued records dropped during the fence), ``trk_stale_queue``, ``e2e_soft_reset_large`` and ``e2e_soft_reset_small`` (each partition's soft reset in traffic with a burst half sent under backpressure, while the other partition's records stay bit-exact and on time). ``e2e_reset_waiting_large`` lands the soft reset while 34 of the partition's aligned dumps wait in the mailboxes, and every START after it answers OK.
   * - 18
     - The measurement sample falls inside a slew, which no job processes, so the channel's next
       dump carries no capture or an old one.
     - Medium
     - A measurement sample inside a slew is captured without phases, and the next dump carries
       that capture (the fix of row 19, which replaced a capture of the held code phase and the
       advanced carrier phase).
     - ``lane_commands`` (capture inside a slew), ``cluster_slew``
   * - 19
     - A slew longer than a measurement interval covers two epochs. The second is published after
       the slew job has retired, and the next job starts past its sample, so no job captures it,
       and a capture in the span would claim phases that the channel does not have.
     - Medium
     - An epoch whose sample lies in a slewed span is captured without phases, by the slew job or
       by the job that follows it from the epochs published while it waited. The capture names
       the latest epoch of the span and counts all of them, and the record flags it with
       ``meas_no_phase``.
     - ``cluster_slew_epochs`` (every epoch of the channel counted exactly once from its dumps,
       against the lane model), ``cluster_slew``, ``lane_commands``
   * - 20
     - The fetch unit keeps ring samples in slots written in arrival order and moves only the
       tag, fault flag, word index and slot through its queue and head. With three words held
       (head and two queued), an arrival would be written into the head's slot while the lane
       still reads it.
     - High
     - A ring read issues only while the words held and the read outstanding stay within the
       depth of three, so the slot after the newest word is always free when its word arrives.
       The fetch unit asserts that an arrival never writes the slot of a held head.
     - ``lane_rate`` (words at full rate with the buffer full), ``lane_overrun`` (faulty words
       that stop a job), ``lane_engine``, every ``cluster_`` test
   * - 21
     - The issue enable of each group of the phase stage comes from its own flop copies. A block
       that fires without a new issue frees the block register, and a copy of the free flag that
       missed that clock would hold its group while the others take the next block, so the
       block register would mix two blocks.
     - High
     - Each copy takes the same next state as the flag it copies, and the phase stage asserts in
       every clock that all copies and all group enables agree with the shared issue.
     - every ``lane_`` and ``cluster_`` test, with assertions on
   * - 22
     - The correlator writes a job's partial accumulators one clock after the activation. If the
       restore stage replaced the taken job in that clock, the slot would take the next job's
       accumulators.
     - Medium
     - The restore stage accepts a job header no earlier than the clock after the take and its
       first beat a clock later, so the taken record is held for that clock. The correlator
       asserts that the record is unchanged when the slot is written.
     - ``lane_reset``, ``lane_engine``, ``cluster_throughput`` (jobs back to back)
   * - 23
     - The phase stage forms a job's first prompts with the adders of every later block. The last
       block of the previous job leaves its advance of up to 8 chips in the block register, and
       that advance would move every first prompt of the next job by as many chips.
     - High
     - The advance is held at zero in the sums while the bases are filled, and the code phase
       before the first block is formed in carry-save form and checked against the plain
       difference by an assertion.
     - every ``lane_`` and ``cluster_`` test, bit-exact against the lane model
   * - 24
     - The write-back unit no longer takes the accumulators, saturation flag and sample count
       from the job end. A write-back header sent before the correlator's result would carry
       the previous job's accumulators.
     - Medium
     - The header waits for the result of its own job, and every job, a phantom job of a slew or
       stop included, delivers one from its last block.
     - ``lane_commands`` (slews and stops), ``lane_reset``, ``cluster_slew``, ``cluster_switch``
   * - 25
     - 64 channels share a lane at 80% with write-backs six cycles apart. The scheduler finds
       released, late and stale jobs by reading its record table one slot at a time in cycles the
       table is free, and ranks keys by a pass over a key table, so a job released by the ring
       waits 64 scan reads plus every record write, decision and miss read in between (more than
       100 clocks, with no bound under load), and a job past its stale threshold is ranked by its
       wrapped key until the scan reaches it. Both are searches of a RAM.
     - High
     - Every slot's deadline key, release word and released, late and stale flags are kept in
       flops and evaluated in every cycle, with a fixed latency per flag. A binary comparator
       tree over all 64 slots, registered every second level, presents a winner three cycles
       after the candidates it ranked, and only the winner's record is read.
     - ``sched_flags`` (records written at, one below and one above the late and stale
       thresholds, every flag and job checked cycle by cycle against the bench's model),
       ``sched_churn`` (full table, random churn, soft resets, a lane stall and long holds, with
       a busy record port)
   * - 26
     - A channel has started epoch 41, and the host commits a command for epoch 43 in the cycle in
       which the store takes the job that starts epoch 42. The arbiter marks the command against
       the started epoch before the take, so the restore of epoch 43 finds it pending but not due
       and the command is never applied or answered late. Found by reasoning.
     - High
     - A commit beside an epoch-start take marks its command for the epoch after the taken one,
       and a pending command found again by a restore never targets the epoch being started
       (assertion ``RecheckTargetAhead``).
     - ``ctx_commit_next_race`` (commits for the next epoch landing from two cycles before the
       issue of an epoch-start job to two after it, each applied by the job of its target epoch)
   * - 27
     - A pilot channel is started with ``sec_wait`` set and a 25-chip secondary code while the
       tracking processor syncs on 20 chips, or with a second generator of another primary
       length, with CM/CL interleave, or with two periods per dump. The switch then places the
       codes at a wrong index and the loop loses the pilot without any report.
     - Medium
     - START refuses such a setup with CODE and code check status SWITCH, and a commit that stages
       a sync length that a secondary length does not divide is refused in the same way. The
       store cannot see the switch itself, so a longer dump staged before it is not refused.
     - ``ctx_switch_setup`` (each rule broken alone and kept, at START and at the commit)
   * - 28
     - At the tracking processor's own ports, B's record output is held while B's channel fills
       both mailbox entries. The lane delivers B's dump k + 2, which waits for its entry in the
       lane's holding register, so the lane stalls and A's dump behind it waits past 0.52 ms.
     - High
     - Each lane has one waiting register per partition. A held dump whose entry is occupied moves
       there, so the lane delivers its next dump, and a held dump never passes a waiting dump of
       its own channel.
     - ``trk_held_partition`` (A's record after 691 clocks with B's record output held, no lane
       stall), ``trk_held_with_hold``, ``trk_stale_queue`` (order checker bound)
   * - 29
     - The last loop bank write of a dump waits in the registered loop port while the store is
       busy. The record and update entry leave, the busy bit falls and the host's STOP completes,
       and the write lands after a START of the same generation.
     - Medium
     - A datapath write waiting in the port register keeps the channel's busy bit high.
     - ``trk_loop_busy`` (the store holds the last write of eight dumps for 40 clocks, none is
       taken after the busy bit falls. It fails on the design before the change), ``trk_busy``
   * - 30
     - After the secondary-code switch, a loop state that is initialized again (a reopened loop or
       a switch entry lost to an open-loop epoch) has no sync and no polarity, because wiped dumps
       are never compared. Its PLL stays two-quadrant until the channel is restarted.
     - Medium
     - A wiped dump is compared with an expected transition of zero, and sync with polarity
       ``b`` follows M dumps of steady sign.
     - ``loops_sec_switch_lost_e1`` (sync again with the pure PLL after the state is initialized)
   * - 31
     - A dump-interval command at epoch e carries new gains. The restore of epoch e copies them
       while dump e - 1 waits behind a deep tracking queue, so dump e - 1 is processed with the new
       gains on a loaded processor and with the old ones on an idle one.
     - Medium
     - A restore issued while the channel has a dump in the processor copies nothing, so a dump
       takes the settings of its own epoch.
     - ``trk_settings_queue`` (dumps e - 1 and e bit-exact with the queue empty and 96 dumps deep)
   * - 32
     - A train of long pulse bursts blanks most samples of many requantizer windows. A blanked
       sample has no magnitude bit, so every such window counts far fewer bits than the target and
       the adaptive threshold steps down to 1 within the first windows of the train, where the
       noise alone had held it at 2.
     - Medium
     - A blanked sample adds twice ``rq_target`` in units of ``2**-16`` of a magnitude bit to the
       window's sum, in place of its magnitude bits, so a fully blanked window leaves the threshold
       where it is and a partly blanked one adapts on its other samples.
     - ``im_burst_train`` (noise, then 122,880 samples of bursts 3,000 samples long every 4,000,
       the threshold held at its settled 2 through the train and after it, every sample and
       threshold bit-exact against the model. The design before the change reads 1 about 1,040
       samples into the train, where the model holds 2), ``im_chain``, ``im_chain_e5``,
       ``im_requantizer``, ``im_requantizer_e5`` (``im_chain`` fails on the design before the
       change at its first blanked pulse pair)

The following cases had no outcome in the specification. They were found from a surviving mutant
and from the specification's own note on tick base moves, and the outcome now specified is the
fix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 33
     - A write-back taken by the store before a FREE reaches the schedulers after the channel was
       allocated again, in its old slot, in another slot or on another lane. The new slot takes
       the old job's next start as its record and checks the old job's header against a key that
       belongs to another allocation, so a miss can be counted against the new allocation.
     - Medium
     - Write-backs carry their generation to the schedulers. One of an older generation than the
       channel's only clears the slot's busy bit and reports no miss.
     - ``sched_realloc`` (all three placements against the model), ``e2e_wb_race_small``
       (through ``sn_top``)
   * - 34
     - The L1/E1 front end stops its strobe for 3 ms. The jobs of its channels that were not yet
       released keep deadline keys formed with the old tick base, so at the resume they are late
       and stale from the 16-bit key alone, rank ahead of every other channel and count misses,
       and whether a key has wrapped depends on the gap modulo 2^16. A START before a band's first
       ring word does the same.
     - Medium
     - A move of a band's tick base marks the slots of that band that are not released, and such
       a slot takes the deadline T(b) + 2048 R(b) from the ring word step that releases it.
     - ``sched_stall`` (a late ring start and a stall of more than 2^16 ticks against the model),
       ``e2e_band_stall_small`` (3 ms stall through ``sn_top``)

The following case was found later by reading the specification. The fix is specified in the
channel section.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 35
     - Partition A configures and runs channel 10, stops it, and the lock page gives the channel to
       B. Before its first ALLOC, B reads A's configuration and staging words, the target epoch of
       A's last command, A's last result and flags, and the lane, band and epoch of A's run.
     - Medium
     - An ownership change clears the channel's cleared flag, which hides the configuration,
       staging and state words until the new owner's first accepted ALLOC, as after a core
       reset, and its result word until the new owner's first write.
     - ``ctx_reassign_words`` (every word read by B as 0, A's other channel and counters
       unchanged. It fails on the design before the change), ``e2e_reassign_words_small`` (the
       same through ``sn_top`` with A's records checked), ``ctx_isolation`` (reads after an
       ownership change, bounded)

The following cases were found later in simulation, in runs through ``sn_top`` and by
reading the code unit against the timing model of the code SRAM macros.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 36
     - Partition A's soft reset starts while an 8-beat snapshot burst of its acquisition job is in
       flight, or while the engine holds its next read request, and B has a job queued. The read
       engine takes the owed beats, and the error beats of the refused request, without showing
       them, so the acquisition engine waits for them in its abort state. A's soft reset never
       ends, and B's job is never served.
     - High
     - Every beat owed to the acquisition engine is shown on ``acq_rd_rsp_o`` whatever the state
       of its partition, a refused request with its error beats, and the engine counts each one
       down. The soft reset is bounded by the DMA bound T plus the acquisition drain bound D.
     - ``dma_reads`` (reads in flight, held and refused at a soft reset of B, every beat checked.
       It fails on the design before the change), ``acq_reset_reads`` (soft reset of each
       partition across its snapshot reads, the drain bound and the other partition's record
       checked. The fault was not in the engine, so it also passes before the change),
       ``top_acq_reset_read`` (through ``sn_top``, with B's record and a later job of A
       checked. It fails on the design before the change)
   * - 37
     - Partition A's dump ring of 14 slots takes 9 records, software writes ``DUMP_RIDX`` = 9,
       clears ``DUMP_CTRL`` and sets it again. Activation sets the write index to 0, but
       ``DUMP_RIDX`` keeps 9, so of the next 13 records 8 are written and 5 are dropped, and
       software that reads ``DUMP_RIDX`` back takes old slots as valid. A window that the lock
       page shrinks and restores, and an activation that waits for earlier writes, do the same
       on every ring of both partitions.
     - High
     - The page sets ``*_RIDX`` to 0 in the clock after activation, winning over a write in the
       same clock, and the engine takes the read index as 0 until that value arrives.
     - ``dma_restart`` (every class of both partitions, started by the enable, by the window
       and after the last write, and records accepted in the first active clock with a read
       index of 1 left over), ``reg_map_large`` and ``reg_map_small`` (``ring_restarts``
       against a ring model, and a write of the read index at offsets around the start). Both
       fail on the design before the change. ``dma_isolation`` (``all_traffic``, bounded).
   * - 38
     - A job of n = 10, C = 1, M = 2 and one bin is followed, after its record, by a job with
       M = 1. ``BlocksInRange`` in ``sn_acq_spectrum`` fires before the second prologue, because
       the group count of the first job stays until the launch while the job register already
       holds M = 1. ``GroupsInRange`` in ``sn_acq_power`` fires in the same way after a soft reset
       between the two groups of a bin. The records are exact.
     - Low
     - Both properties are checked only on the frames that arrive, the first on every signal
       point of the prologue and the second on every inverse frame.
     - ``acq_groups`` (both partitions, records against the job model),
       ``acq_groups_reset`` (soft reset of B in group 1 of a bin). Both fail on the design
       before the change.
   * - 39
     - ``PEEK_WORD_LO`` is written with w1 0 to 3 clocks after the response to the ``PEEK_CTRL``
       write of a peek of word w0, while the peek is busy. The request to the ring moves to w1
       in flight, the request handshake assertion fires, and ``PEEK_DATA`` and ``PEEK_BLANK``
       return word w1.
     - Medium
     - The peek holds its own copy of the word index from the ``PEEK_CTRL`` write to the
       response, and the index registers read back the value last written.
     - ``reg_map_large``, ``reg_map_small`` (``ring_peek_index_moved`` on both pages, every band
       and every delay). It fails on the design before the change.
   * - 40
     - A notch enabled before the first sample after reset, on noise, reads
       ``notch_converged`` 0 after sample 1023 although the sum of g over samples 0 to 1023 lies
       in [-64, 64]. A notch that is off for samples 2982 to 3071 and on from sample 3072 reads
       0 after sample 4095 in the same way.
     - Low
     - The whole-window flag resets to 1, and every window end opens a whole next window
       whether or not the notch is on at that sample. The notch model had the same fault and
       follows the rule of the specification now.
     - ``im_notch_windows``, ``im_notch_windows_e5`` (both notches, every window judged by the
       rule from the model's gradient signs, the flag compared with the model in every cycle).
       Both fail on the design before the change.
   * - 41
     - Partition B writes word W of its data code region. In the host slot that writes it,
       ``rst_ni`` falls less than the macro setup time (1.0 ns) before the closing edge. The
       slot counter, ``host_seen_q``, ``host_ok_q`` and the window's address and pending flops
       clear at once, so enable, write enable and address change inside the setup window and
       any word, in either partition's region, can be corrupted silently. The specification
       keeps the code SRAM contents across core reset.
     - High
     - The code unit, the code window registers and the host write arbiter take a copy of the
       core reset whose assertion is clocked and which releases with the core reset. The
       acquisition read and the lane start, which come from units on the asynchronous copy, no
       longer reach the SRAM inputs without a flop. A word in flight is written whole or not at
       all. The ring, context store banks, tracking mailbox, acquisition buffers and DMA queues
       are not kept across core reset, so they need no such copy.
     - ``make elab`` (reset cone check of both code SRAMs, both builds. It fails on the design
       before the change), ``cs_reset``, ``e2e_core_reset_small``
   * - 42
     - Partition A's soft reset starts about 10 clocks after its ``ACQ_SUBMIT`` is taken, while
       the replica waits for the acquisition slot with a code read, and B has a job queued. The
       abort state clears the replica's running flag, so the request is withdrawn before
       ``ready``, and ``AcqHeld`` fires in the code unit. The code unit could otherwise serve
       the previous clock's address, and an answer that came after the abort could load a word
       of A's job into B's.
     - High
     - The replica holds a presented request with its payload until ``ready`` in every state,
       presents no new one in the abort state and drops an answer that comes after its job has
       ended. The engine leaves the abort state only when no code read is presented or owed,
       which adds at most F + 7 clocks, within the drain bound D.
     - ``acq_reset_code_reads`` (soft reset at every clock of each partition's first code read,
       with the request held and the answer owed, the drain bound and the other partition's
       record checked. It fails on the design before the change), ``top_acq_sweep_a_small``,
       ``top_acq_sweep_b_small``
   * - 43
     - Large build, one acquisition job of 16,384 points, one bin, ``code_rate`` 0x7F01FC08, so
       a code word lasts 129 points. The code unit accepts an acquisition read only once the
       request has been present for a clock, which keeps the asynchronous reset assertion off
       the code SRAM pins. The replica raised its request in the clock after its chip left a
       word, which for this rate is the acquisition slot's own clock, so each word waited a
       whole frame and stalled the points F + 3 clocks where the job limit allows 8. The
       record came about 16 clocks after the limit through ``sn_top``.
     - Medium
     - The replica holds the chip's word and the word after it and reads the next word while
       the current one is in use, from a request register. After the first word a point waits
       only at the wrap of a code whose last word lasts fewer than F + 4 points, for at most
       F + 2 clocks. An error answer counts when the chip reaches its word. The code unit's
       acceptance rule is unchanged.
     - ``acq_code_slot`` (this job at the unit, with the bench's code slot following the code
       section's rule), ``acq_code_rates``, ``acq_code_rates_small`` (words of 128 to 128 + F
       points and crossings in every slot of the frame), ``acq_code_reached``,
       ``acq_code_ahead``, ``acq_code_one_word``, ``acq_code_short_word``,
       ``top_acq_code_slot_large`` (the job through ``sn_top``, submission to the record's
       burst). All but ``acq_code_short_word``, which was not run on it, fail on the design
       before the change.
       ``make synth-cs``, ``make synth-acq``
