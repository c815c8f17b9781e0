Channels and Scheduling
=======================

A channel is one tracked signal. It is allocated to one lane and one band, started at a sample
index, and then runs as a chain of lane jobs of at most 2,048 samples each. The channel state
store (``sn_ctx``) holds every channel's configuration, lane context, pending command, update
entries and generation, and it serves the host's channel block. Each lane has a scheduler
(``sn_sched``) that keeps the lane's allocated channels in a slot table and issues the next job
by earliest deadline.

In this section "cycle c" is a clock cycle, t(c) is the tick of cycle c, and W(b) is the write
index of band b's ring (``sn_ring`` output, a multiple of 128, every sample below it held). R(b)
is the band's clocks per sample. A value "in cycle c" is the value of a register during c, and a
change "made in cycle c" is seen from cycle c + 1.

The store registers ``lock_cfg_i`` on entry. Every rule of this section that names the lock page
in cycle c uses the value that ``lock_cfg_i`` held in cycle c - 1, so a lock page change reaches
the store one cycle after it reaches the register pages.

Channel States
--------------

Each channel is in one of three states, held in flops of the store. The states are listed in the
following table.

=====  ===========  ===========================================================================
Code   State        Meaning
=====  ===========  ===========================================================================
0      FREE         Not allocated. Holds no lane load and is not in any slot table.
1      STOPPED      Allocated to a lane and band, counted in the lane load, never scheduled.
2      RUNNING      Allocated and started. Its jobs are scheduled on its lane.
=====  ===========  ===========================================================================

A channel leaves reset FREE. The host moves it with the ALLOC, START, STOP and FREE registers. A
write-back that reports a stop or a ring overrun moves it from RUNNING to STOPPED, a soft reset of
its partition moves it from RUNNING to STOPPED, and an ownership change on the lock page moves it
to FREE from any state.

Generation
~~~~~~~~~~

Every channel has an 8-bit generation in flops, reset to 0 and incremented modulo 256. It is
incremented at the end of a cycle in which any of the following happens to the channel, once
however many of them coincide:

* an ALLOC or FREE write takes effect,
* its ``chan_assigned`` or ``chan_owner`` bit in ``sn_lock_cfg_t`` differs from the previous
  cycle (the copy of the previous cycle is cleared by core reset, so an assignment present when
  reset ends counts as a change),
* ``soft_reset_i`` of the partition that owns it rose in the previous cycle (the store registers
  ``soft_reset_i`` on entry).

Every job carries the generation of its channel in the cycle of the scheduling decision, and so
do its write-back, its dumps, the update entries written from them and their records. The store
drops a write-back, an update entry or a loop bank write whose generation differs from the
channel's generation in the cycle it is taken. It increments the stale counter and raises
``stale_drop`` of the partition the dropped item belongs to, which is the job's partition for a
write-back and the request's partition for an update entry or a loop write. ``FLAGS`` bit 3 is
set when the dropped item belongs to the partition of the channel's current allocation. The
tracking processor and the DMA engine compare against the ``chan_gen_o`` vector in the same way
and drop dumps and records.

Register Block
--------------

Channel c has a block of 256 word registers at byte offset 0x20000 + 0x400 c of its owner's page.
The page forwards an access with the word index (offset bits 9:2) in ``sn_chan_req_t.addr``. The
block is divided into the regions listed in the following table.

=============  =============  ==================================================================
Word index     Byte offset    Contents
=============  =============  ==================================================================
0x00 - 0x3F    0x000 - 0x0FC  Configuration words 0 to 63 (lane 0-7, loop 8-15, code 16-63)
0x40 - 0x44    0x100 - 0x110  Command staging words
0x7F           0x1FC          Command commit
0x80 - 0x84    0x200 - 0x210  Allocation, start, stop and free
0x88 - 0x8D    0x220 - 0x234  Channel status
0x90 - 0x93    0x240 - 0x24C  Lane loads
0x98 - 0x9A    0x260 - 0x268  Partition counters
=============  =============  ==================================================================

Words not listed are unmapped. The configuration words are written as section
`Configuration Writes`_ describes. Their meaning is given in the lane and code sections, and the
store reads only the fields named in section `Start`_. The registers of the block are listed in the following table.

=======  ==================  ======  ======================================================================
Word     Register            Access  Fields
=======  ==================  ======  ======================================================================
0x00+w   ``CFG(w)``          RW      31:0 configuration word w, w = 0 to 63
0x40     ``CMD_FLAGS``       RW      0 set_carr_rate, 1 set_code_rate, 2 set_carr_phase, 3 set_mode,
                                     4 jump, 5 slew, 6 stop, 8 mode (0 open, 1 closed),
                                     24:16 jump_sixteenths (two's complement)
0x41     ``CMD_CARR_RATE``   RW      31:0 carr_rate
0x42     ``CMD_CODE_RATE``   RW      31:0 code_rate, bit 31 must be 0
0x43     ``CMD_CARR_PHASE``  RW      31:0 carr_phase
0x44     ``CMD_SLEW``        RW      31:0 slew_samples
0x7F     ``CMD_COMMIT``      WO      31:0 target epoch
0x80     ``ALLOC``           WO      1:0 lane, 5:4 band
0x81     ``START_LO``        RW      31:0 start sample bits 31:0, one register per partition
0x82     ``START``           WO      15:0 start sample bits 47:32, 16 closed loop
0x83     ``STOP``            WO      any value
0x84     ``FREE``            WO      any value
0x88     ``STATUS``          RO      1:0 state, 2 busy, 3 job, 4 dump, 5 record, 6 command pending,
                                     7 command claimed, 8 epoch started, 10:9 entry present,
                                     12:11 entry null, 13 closed-loop start, 17:16 lane, 21:20 band
0x89     ``RESULT``          RO      3:0 result code, 15:8 word index of the write, 18:16 code check
0x8A     ``GEN``             RO      7:0 generation
0x8B     ``EPOCH``           RO      31:0 last started epoch
0x8C     ``CMD_EPOCH``       RO      31:0 target epoch of the pending or claimed command
0x8D     ``FLAGS``           W1C     0 command late, 1 deadline miss, 2 ring overrun, 3 stale drop
0x90+l   ``LANE_LOAD(l)``    RO      10:0 load of the own partition on lane l, 26:16 total load of lane l
0x98     ``STALE_COUNT``     RO      31:0 stale drops of the partition, saturating
0x99     ``LATE_COUNT``      RO      31:0 late commits of the partition, saturating
0x9A     ``MISS_COUNT``      RO      31:0 deadline misses of the partition, saturating
=======  ==================  ======  ======================================================================

``LANE_LOAD(l)`` exists for l below the number of lanes. ``START_LO`` and the three counters
belong to the partition, so every channel block of the partition shows the same value. The
counters and ``START_LO`` are cleared by core reset and by the partition's soft reset. Every other
register is cleared by core reset. The configuration words, the staging words and ``CMD_EPOCH``
are held in RAM banks, which core reset leaves alone. The store therefore keeps one flop per
channel that core reset and every ownership change of the channel (section `Generation`_) clear,
and that the channel's next accepted ALLOC sets. While it is clear, the configuration words, the
staging words, ``STATUS``, ``GEN``, ``EPOCH``, ``CMD_EPOCH`` and ``FLAGS`` read as 0, and
``RESULT`` reads as 0 until a write of the owner sets it. A partition that is given a channel
therefore reads nothing of the earlier owner's settings or state before its own first ALLOC,
exactly as after a core reset. An ALLOC that takes effect clears ``FLAGS``, ``EPOCH``, the staging
words, any pending command and the configuration words, so a channel never shows an earlier
owner's settings. A read that answers SLVERR returns 0. The counters are held at zero while the
partition's soft reset is in progress. A ``FLAGS`` bit that is written with 1 in the cycle of a
new event stays set.

The ``STATUS`` bits job, dump and record show the ``busy`` bit of the channel number, the
tracking processor's ``trk_busy_i`` bit and the DMA engine's ``dma_busy_i`` bit. Busy is set
while the state is not RUNNING and any of the three is set, so a stop or free has completed when
busy reads 0. Command pending and claimed are described in section `Commands`_, and entry
present and null in section `Update Entry Store`_.

Responses and Result Codes
~~~~~~~~~~~~~~~~~~~~~~~~~~

The store takes one request at a time. It raises ``ready`` for one cycle in the first cycle in
which a request is valid, no earlier request is open and the requesting partition is not in soft
reset. The request is then performed in one cycle e, after the RAM reads that it needs, and the
response is valid in cycle e + 1. A read returns the state of cycle e before any change made in
e. The effect cycle follows ``ready`` by at most 256 cycles.

Every write that is performed sets ``RESULT`` to a result code and the word index of the write,
and answers OKAY when the code is OK and SLVERR otherwise. A refused write changes nothing except
``RESULT`` and the events and counters named below. A read of a mapped word answers OKAY, and a
write-only word reads as 0. A read of an unmapped word answers SLVERR and changes nothing. A request whose partition is not the
channel's owner in cycle e answers SLVERR with code OWNER and leaves ``RESULT`` unchanged,
because ``RESULT`` belongs to the owner. The result codes are listed in the following table.

=====  ============  ===========================================================================
Code   Name          Cause
=====  ============  ===========================================================================
0      OK            Write performed
1      STATE         Operation not allowed in the channel's state
2      BUSY          START while a job, dump or record of the channel number is in flight
3      LANE          Lane index not below the number of lanes, or lane not owned
4      BAND          Band index not below the number of bands
5      LOAD          Total lane load would exceed 819 units
6      SHARE         Own load on a shared lane would exceed the partition's share
7      SLOTS         The lane already holds 64 channels
8      PAST          Start sample below the band's write index
9      INTERVAL      Dump interval shorter than 1 ms
10     CODE          Code configuration check failed (code check status in ``RESULT`` 18:16)
11     RATE          Code rate above the code engine's capacity
12     LATE          Command for an epoch that has started
13     PENDING       A command is already pending or claimed
14     ADDRESS       Write to an unmapped or read-only word
15     OWNER         Request from a partition that does not own the channel
=====  ============  ===========================================================================

Each operation checks its causes in the order given in its section and reports the first that
applies. With CODE, ``RESULT`` 18:16 holds the status of ``sn_cs_check`` (code section,
Refusal Rules), MODE for the CM/CL rule of section `Start`_, or SWITCH (7), which ``sn_cs_check``
never returns, for the rules of section `Secondary-Code Switch Setup`_. It is 0 with any other
code.

Configuration Writes
--------------------

A write to ``CFG(w)`` on a STOPPED channel stores the word at once. On a RUNNING channel only the
loop words can be written, which are word 1 (``carr_rate``), word 3 (``code_rate``), word 6
(``dump_periods``) and words 8 to 15 (the loop settings). The lane uses words 1 and 3 only for a
fresh context, so on a running channel they serve as the tracking processor's loop seeds. A loop
word written on a RUNNING channel is staged in the settings bank, not stored. It becomes visible
with the next command, in the restore that claims it (section `Commands`_), so the host can write
the seeds with its current NCO rates and commit the switch to closed loop for the same epoch, or
commit a longer dump interval together with the loop gains for it. The checks are made in cycle e
in this order:

#. STATE if the channel is FREE, or RUNNING and w is not a loop word.
#. PENDING if w is a loop word and a command is claimed, or the channel is RUNNING and a command
   is pending.

Every claimed command copies all staged words into the configuration words, whatever its flags.
A word stays staged until the channel is allocated again or the word is written on a STOPPED
channel, which stores the word and withdraws it from the staged words. A later command copies a
word that has not been staged again with the value it already has. A read of ``CFG(w)`` returns
the stored word and never a staged one. Words other than the loop words must be written while the
channel is STOPPED, so the checks of section `Start`_ stay valid while the channel runs.

Allocation
----------

A write to ``ALLOC`` allocates the channel to a lane and a band. The checks are made in cycle e in
this order:

#. STATE unless the channel is FREE.
#. BAND unless the band index is below the number of bands.
#. LANE unless the lane index is below the number of lanes and ``lane_owner[l]`` is the
   requesting partition or ``LANE_OWNER_SHARED``.
#. LOAD if the lane's total load plus the channel's cost exceeds 819 units.
#. SHARE if the lane is shared and the partition's load on it plus the cost exceeds its share
   (``lane_share_a[l]`` or ``lane_share_b[l]``).
#. SLOTS if the lane already holds 64 channels.

The cost of a channel is 64 / R(b) units, so 16 units for a 24.552 Msps band and 32 units for a
49.104 Msps band. An allocation that brings the total to exactly 819 units is accepted, and one
that brings it to 820 is refused. Because every cost is a multiple of 16, the highest total that
can be reached is 816 units. On a lane owned by one partition the share is not checked. An
accepted ALLOC adds the cost to the partition's load on the lane, increments the generation,
clears the configuration and staging words, ``FLAGS``, ``EPOCH`` and any command, and leaves the
channel STOPPED in the lowest free slot of the lane's scheduler. It is accepted while an earlier
allocation of the channel still has work in flight, which the new generation keeps apart.

A change of ``lane_owner`` or of a share on the lock page applies to later allocations only.
Channels already allocated on the lane keep running.

Start
-----

``START`` starts a STOPPED channel at sample S = {``START`` 15:0, ``START_LO``}. The checks are
made in cycle e in this order:

#. STATE unless the channel is STOPPED.
#. BUSY if the channel number's ``busy`` bit, ``trk_busy_i`` bit or ``dma_busy_i`` bit is set.
#. PAST if S is below W(b) in cycle e. A start at exactly W(b) is accepted.
#. INTERVAL if the shortest epoch lasts less than 1 ms at the code rate word, as defined
   below.
#. CODE unless ``sn_cs_check`` of configuration words 16 to 63 returns OK for the partition and
   the lock page's code splits.
#. CODE with code check status MODE when ``interleave`` is set and ``epoch_gen`` is 1, because
   the lane takes CM/CL epochs from generator 0 only.
#. CODE with code check status SWITCH (7) when ``sec_wait`` is set and the setup breaks a rule
   of section `Secondary-Code Switch Setup`_.
#. RATE if ``sn_cs_rate_ok`` refuses the code rate word, which it does for a word above 2^31.

The interval check reads the lane's words 0, 3 and 6 and the code engine's decode of words 16 to
63 (``sn_cs_decode``). Let g be ``epoch_gen`` (word 0 bits 13:12), L the primary length of
generator g in chips, doubled when CM/CL interleave is on and g is 0 or 1, M its secondary code
length, and K the ``dump_periods`` field (word 6 bits 11:0, 0 acts as 1). When ``sec_align``
(word 0 bit 16) is set, K is replaced by 1 if M is at most 1 and by M if M is smaller than K. With
R_p the code rate (word 3, chips per sample with 32 fraction bits) and S_ms the band's samples
per millisecond (24,552 at R = 4 and 49,104 at R = 2), the start is refused with INTERVAL when

    K L 2^32 < R_p S_ms.

The code rate word stands for the signal's nominal chip rate, so the host writes the nominal rate
there and sets Doppler through commands.

An accepted START sets the lane context of the channel to zero, presets the update entries of
epochs -2 and -1 as null updates (section `Update Entry Store`_), clears the started epoch and moves
the channel to RUNNING with its first job at S, which starts epoch 0. When bit 16 is set, the job
that starts epoch 0 also sets closed loop, as section `Restore`_ describes. A pending command is
kept, so the host's initial NCO words can be committed for epoch 0 before the first START after
ALLOC.

Secondary-Code Switch Setup
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel whose word 0 has ``sec_wait`` (bit 17) set runs with its secondary codes held until the
tracking processor switches them on (lane section, Secondary Code Switch). The switch places every
generator by the epoch generator's period and assumes one primary period per dump until it has
happened, so such a setup must follow the rules of the following table. S is a generator's
secondary length, M is ``sec_length`` of loop word 8 (bits 14:8), and generators in mode 0 are
not checked.

=====================  ==========================================================================
Rule                   Refused when
=====================  ==========================================================================
Equal lengths          A generator with S above 1 has a primary length other than the epoch
                       generator's
No CM/CL pair          ``interleave`` is set
Sync length            A generator has S above 1 and M is 0 or not a multiple of S
One period per dump    ``dump_periods`` (word 6 bits 11:0) is above 1
=====================  ==========================================================================

The sync length rule is evaluated by a shift-and-subtract remainder in the steps of the interval
check, so it adds no cycle to a START. A commit on a channel with ``sec_wait`` set that stages
word 8 is checked against the sync length rule with the staged M (section `Commands`_). The store
does not see when the switch has happened, so a commit that stages a longer dump interval is not
checked against the last rule, and the host must wait until a record reports ``sec_on``
(tracking section, Integration Across Primary Periods).

Stop and Free
-------------

A write to ``STOP`` moves a RUNNING channel to STOPPED and discards a pending command that no
restore has claimed. A STOPPED channel stays STOPPED and the write answers OK. A FREE channel
answers STATE.

A write to ``FREE`` answers STATE for a FREE channel. Otherwise it releases the channel's lane
load and slot, discards a pending command, increments the generation and moves the channel to
FREE.

Neither write waits for work in flight. A job that has been issued completes, and its dumps and
records continue through the tracking processor and the DMA engine. After a STOP they carry the
current generation and are delivered. After a FREE they carry an old generation and are dropped
and counted. ``STATUS.busy`` reads 1 until none of them is left.

Commands
--------

A command changes NCO rates and phases, jumps the code by up to 8 chips either way, slews, changes
the loop mode or stops the channel, at the start of a target epoch. The host writes the staging
words and then writes the target epoch to ``CMD_COMMIT``. The checks are made in cycle e in this
order:

#. STATE if the channel is FREE.
#. PENDING if a command is pending or claimed.
#. LATE if an epoch has started since the channel's START and the target epoch T is not after
   it, that is when the 32-bit difference T minus the started epoch, read as a signed number, is
   0 or less. An epoch counts as started from the cycle in which the scheduler issues its
   epoch-start job. Once an epoch has started after ALLOC, the started epoch stands until the
   next START, also while the channel is stopped, so a commit for epoch 0 before a restart is
   refused as LATE.
#. RATE if set_code_rate is set and ``sn_cs_rate_ok`` refuses the staged code rate, which it does
   for a word above 2^31.
#. INTERVAL if word 6 is staged and the staged ``dump_periods`` fails the interval check of
   section `Start`_, made with the staged word 6 and the stored words 0, 3 and 16 to 63.
#. CODE unless ``sn_cs_check`` of configuration words 16 to 63 returns OK.
#. CODE with code check status SWITCH when ``sec_wait`` is set, word 8 is staged and the staged
   M breaks the sync length rule of section `Secondary-Code Switch Setup`_.

A LATE refusal also sets ``FLAGS`` bit 0, increments the partition's late counter and raises
``command_late``. An accepted commit makes the command pending with target T. The store keeps T
in the command bank, so the effect cycle of a commit is a cycle in which no restore uses the
configuration banks. Writes to the staging
words are refused with PENDING while a command is pending or claimed, so the staged words are the
committed command until it has been read.

The restore of a job that starts epoch E claims the pending command when its target is E, in the
cycle the job is taken (section `Restore`_). A claimed command reads as claimed until the restore
has read it, and then the staging words are free again. A command whose target is after E stays
pending. The restore of a job that claims a command first writes the staged loop words into
configuration beats 0 and 1 and then reads them, so this restore and every later one carry them.

Commit and prefetch
~~~~~~~~~~~~~~~~~~~

The commit and the epoch-start restore pass one arbiter in the store, which holds the started
epoch of every channel in flops. The store takes a job in the cycle after the scheduler issues
it. When a job that starts epoch E is issued in cycle e and a commit for the same channel is
performed in cycle e or e + 1, the job is ordered first. The started epoch is then E, the claim
sees no command, and a commit for E is refused as LATE. A commit for E + 1 or a later epoch
performed in cycle e or e + 1 is accepted and stays pending, because the arbiter marks it for the
epoch after the one being started, and the job that starts its target epoch claims it. A commit
performed before cycle e is pending when the job is taken, so it is applied. No commit is both
accepted and lost: it is applied at its epoch, stays pending, or is discarded by a
STOP, a FREE, an ownership change or a soft reset.

Update Entry Store
------------------

Each channel has two update entries, selected by epoch parity. The tracking processor writes the
entry of epoch k (``sn_update_t`` with the channel, partition and generation) after dump k, and
the restore of the job that starts epoch k + 2 applies it. Each entry has a present bit and a null
bit in flops. The store raises ``update_ready_o`` only in the cycle before the shared slot of the
configuration frame (section `Banks and Slots`_), so it takes at most one entry per frame. It
compares the generation in the cycle it takes the entry and writes the entry in the shared slot,
where no restore reads the bank. A write that is not dropped stores the entry of parity k mod 2,
sets its present bit and clears its null bit at the end of that slot. START sets both present bits and both null bits, so epochs 0 and 1 start
without waiting and apply null updates. The claim of an epoch-start job clears the present bit of
its parity.

A RUNNING channel whose next job starts epoch E is held, and not a candidate, until the present
bit of parity E mod 2 is set. A job that does not start an epoch is never held.

Restore
-------

The scheduler issues a job (``sn_job_t``) to the lane and to the store in the same cycle. The
store takes it in the next cycle, holds ``job_ready_o`` low in that cycle, and then streams the
restore to the lane as 8 ``BEAT_CFG`` beats (configuration words 0 to 63,
word w in beat w / 8 at bits 32 (w mod 8) + 31 down to 32 (w mod 8)), 5 ``BEAT_LANE`` beats (lane
context) and one ``BEAT_CMD`` beat with ``last`` set. The beat index counts from 0 within each
kind.

The ``BEAT_CMD`` data is an ``sn_ctx_cmd_beat_t`` (``sn_ctx_pkg``), LSB aligned with the update in
the low bits. The update carries every field of the tracking processor's entry except the epoch,
including ``sec_set`` and ``sec_index``. Its command (``sn_ctx_cmd_t``) and update (``sn_ctx_update_t``) carry no epoch,
because a 32-bit epoch for each would not fit the 256-bit beat. The command epoch is the job's
epoch, and the update epoch is the job's epoch minus 2. The command and update
parts are filled as follows:

* A job that does not start an epoch carries an invalid command and an invalid update.
* A job that starts epoch E carries the update entry of parity E mod 2, with ``is_null`` set when
  its null bit is set, and the claimed command if there is one.
* The job that starts epoch 0 after a START with bit 16 set carries a valid command with
  set_mode and mode closed, unless the claimed command sets the mode itself. Its other fields come
  from the claimed command, or are clear when there is none.

A job is an epoch-start job only the first time it starts an epoch. A write-back whose
``next_epoch`` equals the channel's started epoch is passed to the scheduler with
``next_epoch_start`` cleared.

Write-Back
----------

A lane sends the ``sn_wb_t`` header and then 5 ``BEAT_LANE`` beats. The store compares the
header's generation with the channel's generation in the cycle the header is taken. When they
differ, the beats are taken and discarded, and the write-back is counted as a stale drop.
Otherwise the beats are written to the lane bank, and a write-back with ``stopped`` or
``overrun`` set moves a RUNNING channel to STOPPED. An overrun also sets ``FLAGS`` bit 2 and
raises ``ring_overrun``. When the last beat has been written or discarded, the store passes the
header to the schedulers in the next cycle (``sched_wb_o``), with the dropped flag, the header's
generation and the tick of the cycle the header was taken. The channel's ``busy`` bit is cleared at the end of that cycle.

Banks and Slots
~~~~~~~~~~~~~~~

The lane bank holds 5 beats of 256 bits per channel and has fixed slots in a frame of 2 N + 1
cycles, where N is the number of lanes. In slot 2 l lane l's restore may read, in slot 2 l + 1
lane l's write-back may write, and the last slot and every slot its lane does not use serve the
zeroing of a START. The configuration, command and update banks share a frame of N + 1 cycles.
In slot l lane l's restore may read them, and the last slot and every unused slot serve the host.
The tracking processor's update writes use the last slot. A lane therefore restores one job in at
most 8 (N + 1) + 5 (2 N + 1) + 2 (N + 1) cycles and writes one back in at most 5 (2 N + 1) cycles,
95 and 45 in the large build and 35 and 15 in the small build, against a job of 144 cycles.

The settings bank holds the staged loop words of every channel with a staged bit per word. A
restore that claims a command reads it twice, two cycles before its slots l (modulo the frame),
into a holding register shared by the lanes, and in each following slot l it writes the staged
words of beat 0 and then beat 1 into the configuration bank under the staged bits. Such a restore
takes at most 2 (N + 1) cycles more, 105 in the large build and 39 in the small build. The host's
writes to the settings bank share its slots on the configuration bank.

Scheduling
----------

Each lane's scheduler holds a slot table of 64 entries. Everything that decides whether a slot is
a candidate and how it ranks is kept in flops, and every slot is evaluated in every cycle. The
start sample, epoch and deadline of each slot's next job are kept in a record table of 64 words, a
single-port RAM behind ``sn_ram_sp``, which is read only for the winner of the comparator tree. The
fields of a slot are listed in the following table.

==============  ======  =======  ==================================================================
Field           Bits    Storage  Meaning
==============  ======  =======  ==================================================================
valid           1       flops    Slot allocated
run             1       flops    Channel RUNNING as seen by the scheduler
busy            1       flops    A job of the slot is in flight
pending         1       flops    Record not yet written after ALLOC, START or a write-back
released        1       flops    Job released, kept until the record is written again
late            1       flops    t above D seen, kept until the record is written again
stale           1       flops    t above D + 2^14 seen, kept until the record is written again
rebased         1       flops    Deadline taken at the release, not from the record
resuming        1       flops    Rank below every job that is not resuming
epoch_start     1       flops    The next job starts an epoch
parity          1       flops    Epoch of the next job, bit 0
present         2       flops    Present bits of the update entries, by parity
part            1       flops    Owner partition
chan            7       flops    Channel number, matched against write-backs and update entries
band            2       flops    Band
release word    20      flops    r = ceil((s + 2,048) / 128) mod 2^20
deadline key    16      flops    D mod 2^16
start           48      record   s
epoch           32      record   Epoch of the next job
deadline        64      record   D
==============  ======  =======  ==================================================================

The scheduler registers ``ctl_i``, ``update_i`` and ``wb_i``. A change that the store drives in
cycle c is applied by the scheduler in cycle c + 1, and the text below counts from that cycle.

Release and deadline
~~~~~~~~~~~~~~~~~~~~

The scheduler registers W(b) and keeps a step tick T(b) per band. In every cycle in which bit 7 of
W(b) differs from its value in the previous cycle, T(b) takes t of that cycle. W(b) must advance
by one ring word (128 samples) at a time, so T(b) is the tick at which W(b) last changed. The tick
base is B(b) = T(b) - R(b) W(b), formed in a register from T(b) and W(b) of the previous cycle.
It is 0 from core reset until W(b) first changes, and B(b) + R(b) n is the tick at which the
ring's write index passes sample n. A job's deadline is

    D = B(b) + R(b) (s + 4,096),

the tick at which its last sample reaches the ring (its release tick) plus 2,048 R(b) ticks.

With w(b) the registered ring word W(b) / 128, a job is released at its record write when
(w(b) - r) mod 2^20 is below 2^19, and after the record write in the cycle that follows a cycle
in which w(b) equals r while the slot is allocated and not pending. A pending slot is not
released, so the release word of a finished job has no effect while the slot waits for its next
record.
Because w(b) steps by one word at a time, this is W(b) at least s + 2,048 while the release word
lies at most 2^19 words (2^26 samples, 2.73 s at 24.552 Msps and 1.37 s at 49.104 Msps) above
w(b) at the record write. A start or slew that places the release word more than 2^19 words above
w(b) is released too early, at the record write or when w(b) next equals r, because the compare
is modulo 2^20 words. The lane's first read of the job is then refused by the ring as a read
ahead of the write index, which stops the channel with overrun status. The deadline of such a job
lies more than 2^15 ticks after t, beyond the reach of the 16-bit key, so the write-back of that
stop may also count a deadline miss (``FLAGS`` bit 1, ``MISS_COUNT`` and ``deadline_miss``).

Late and stale are set when the record is written if t of that cycle is above D, or above
D + 2^14. After that, in every cycle in which the slot is allocated, not pending and released,
the scheduler forms (t - 1 - D) mod 2^16 from the deadline key and sets late when it is below
2^15 and stale when it lies from 2^14 to 2^15 - 1. Released, late and stale are set only at the
record write and by these evaluations, and a rebased release (section `Band stalls`_) clears late
and stale. Each keeps its value until the record is written again, and released is also cleared
when the scheduler takes a write-back, or applies START or ALLOC.

For a job whose release word lies at most 2^19 words above w(b) at its record write, the narrow
compare is exact because the tick advances by one in every cycle and a released job's deadline lies
at most 2,048 R(b) ticks (8,192 at most) after t, so (t - 1 - D) mod 2^16 passes each threshold in
the cycle that the full values do and the flags hold it from then on. B(b) stays constant while the
band keeps its sample cadence. Section `Band stalls`_ gives the deadline of a job whose band's tick
base moves before its release.

Flag latencies
~~~~~~~~~~~~~~

Every flag has a fixed latency from the cycle in which its cause is seen at the scheduler's ports.
The latencies are listed in the following table, where cycle c is the first cycle in which the
cause holds.

=====================================  ==========================================  ===========
Flag change                            Cause seen in cycle c                       Flag from
=====================================  ==========================================  ===========
released set                           ``ring_widx_i`` of the band at least        c + 2
                                       s + 2,048
late set                               ``tick_i`` above D                          c + 1
stale set                              ``tick_i`` above D + 2^14                   c + 1
present set, hold ended                ``update_i`` for the channel                c + 2
busy cleared                           ``wb_i`` for the channel                    c + 2
pending set, released cleared          ``wb_i`` taken (section `Write-backs`_)     c + 2
run cleared                            ``wb_i`` taken with ``stopped`` or          c + 2
                                       ``overrun`` set
record flags loaded, pending cleared   ``wb_i`` taken                              c + 4
rebased set                            ``ring_widx_i`` of the band moves its tick  c + 2
                                       base (section `Band stalls`_)
valid, run, pending, present           ``ctl_i`` ALLOC, START, STOP or FREE        c + 2
busy copied (section `Write-backs`_)   ``ctl_i`` ALLOC                             c + 2
record flags loaded after START        ``ctl_i`` START                             c + 4
run cleared                            ``part_stop_i``                             c + 1
busy set, present of E cleared         ``job_o`` valid                             c + 1
=====================================  ==========================================  ===========

A START that the scheduler applies in the same cycle as a write-back that is taken waits
one cycle, so its record flags are loaded from c + 5. Two STARTs are never applied in consecutive
cycles. The rows for released, late and stale hold for a slot that is released in a band at its
cadence, and late and stale are set at the record write when their cause already holds then.

Record pipeline
~~~~~~~~~~~~~~~

A START or a write-back that is taken enters a record pipeline in the cycle a in which the
scheduler applies it, and the slot is pending from cycle a + 1. D and the release word are
computed in cycle a + 1 with the register B(b) of that cycle, which holds the tick base of cycle
a. In cycle a + 2 the record is written to the record table, and the slot takes the deadline key,
the release word, released (with w(b) of that cycle), late, stale, rebased, epoch_start and
parity, and pending is cleared. An ALLOC, START or FREE of a slot cancels every record of that slot still in
the pipeline, including one that would be written in the same cycle, so an older record never
replaces a newer one.

Write-backs
~~~~~~~~~~~

The scheduler matches a write-back to the slot of its channel on its own lane. In the cycle in
which it applies the write-back, it compares the write-back's generation with the channel's
``chan_gen_i``. The write-back is taken when a slot matches, it is not dropped and the two
generations are equal. A taken write-back clears busy, sets pending, clears released, clears run
when ``stopped`` or ``overrun`` is set, enters the record pipeline and is checked for a deadline
miss.

Every other write-back that matches a slot only clears that slot's busy bit. It leaves pending
and every other slot state as they are, writes no record and reports no miss. This covers a
write-back that the store dropped, and one that the store accepted but whose channel's generation
was incremented at the end of a cycle from the one in which the store took its header to the one
in which it drives ``sched_wb_o`` (a FREE, an ALLOC, an ownership change or a soft reset). Such a
write-back can meet the channel allocated again in the same slot, in another slot of the lane or
on another lane. In the cycle in which the scheduler applies an ALLOC, the slot takes the
channel's bit of ``busy_i`` in that cycle as its busy bit, or 0 when ``wb_i`` carries a write-back
of the channel in that cycle, because the channel's bit is cleared at the end of it. The
write-back clears the bit that the new slot took. The new allocation therefore keeps the state of
its ALLOC (STOPPED, pending, no record) until its START. A write-back that meets its own slot
after a soft reset of the partition likewise leaves the slot STOPPED with its old record until the
next START.

Candidates and rank
~~~~~~~~~~~~~~~~~~~

A slot is a candidate in a cycle when it is allocated, RUNNING, released, not pending, not busy
and not held. Candidates are ranked by the key {resuming, stale, deadline key, channel}, smallest
first:

* every resuming job ranks below every job that is not resuming;
* a stale job goes before a job that is not stale;
* between two jobs that are not stale, deadline keys a and b are compared modulo 2^16, and a is
  earlier when (a - b) mod 2^16 is 2^15 or more;
* a tie, and any pair of stale jobs, goes to the lower channel number.

The modulo compare gives the deadline order exactly. A released job's deadline lies at most
8,192 ticks above t, and a job that is not stale has a deadline at most 2^14 ticks below t, so
the deadlines that are compared lie within 2^15 ticks of each other. A job that is late ranks by
its deadline ahead of every job on time. The order among stale jobs ignores their deadlines.

Comparator tree and decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The comparator tree is a binary tree over all 64 slots, six levels deep and registered after
levels 2, 4 and 6. It takes the candidate, resuming and stale flags, deadline keys and channels of
cycle c and presents the winner of cycle c in cycle c + 3, in every cycle. A tie between equal
keys cannot occur, because a lane holds each channel in at most one slot.

In a cycle d0 in which the tree presents a winner, the winner's slot is still a candidate, both
job ready inputs are high, no record was read for a decision in d0 - 1, no job is issued in d0
and no record is written, the scheduler reads the winner's record. In cycle d = d0 + 1 it decides
for the winner when the slot is still a candidate, the store shows the channel RUNNING, both ready
inputs are high and no job is issued in d. The job is issued in cycle d + 1 for exactly one cycle,
with the generation of cycle d and the start, epoch and deadline of the record, and ``claim_o``
carries its channel in the same cycle. Both ready inputs must stay high from d until the job is
issued. A decision is therefore made four cycles after the cycle whose candidates ranked the job
first, and the job is issued five cycles after it, while the lane runs its current job.

The tree ranks every slot as it was in cycle c. A winner that stops being a candidate in c + 1 to
c + 4 (issued, written back, stopped, freed, held again or made pending) is not issued. When it is
no longer a candidate in d0 its record is not read, and when it is no longer a candidate in d the
decision is refused. The scheduler then takes the tree's next result, which ranks the candidates
of the following cycle, so a refused winner costs one or two cycles and never a pass. A slot's
deadline key only changes while the slot is pending, so a winner that is still a candidate in d
carries the key that the tree ranked. A slot that becomes a candidate, or changes rank, after
cycle c competes from the next cycle's ranking on, so a decision may pass it over for at most
four cycles after the change. A record write takes the table ahead of a winner's read, and the
winner of that cycle is dropped in the same way.

Resume from a hold
~~~~~~~~~~~~~~~~~~

A channel that was held for its update entry can come back with released jobs whose deadlines
have passed, and earliest-deadline-first would run all of them before the on-time jobs of the
other channels. Such a channel is ranked as resuming. A slot becomes resuming when the scheduler
applies the entry write that ends its hold in a cycle in which its job is released and late is
set. It stays resuming until the record write of a write-back leaves it with a next job that is
not yet released (the release compare false at the write), which means the channel has caught up
with the ring. START and ALLOC clear it.

Band stalls
~~~~~~~~~~~

A front end can stop its strobe for any length of time. The band's samples keep consecutive
indices across the gap, its ring's write index stands still, and its cadence check reports the
gap as a missing strobe (sample path section, Strobe Cadence Check). While the band has no
samples, no job of its channels is released. A job released before the gap runs and is written
back as usual, and the other bands' channels keep their deadlines and their rank. A channel of the
stalled band therefore issues no job, starts no epoch and produces no dump, and it counts no
deadline miss, late commit or stale drop, however long the gap lasts. When samples resume, each
channel continues at the sample where it stopped. Its dumps and records are those of an
uninterrupted sample stream, delayed by the gap, and the deadline of each job counts from the
release of that job, so a stall by itself causes no miss, late or stale flag, or ``deadline_miss``
in a dump.

The scheduler sees a stall as a move of the band's tick base. The base of band b moves in a cycle
x in which W(b) changes on ``ring_widx_i`` and t(x) differs from T(b) + 128 R(b), with T(b) the
step tick held before the change, which is exactly when B(b) formed after the change differs
from B(b) before it. The first change of W(b) after core reset moves the base unless it comes
exactly at tick 128 R(b), because B(b) is 0 until then, so a channel started before its band's
first ring word is handled in the same way. A move seen on the port in cycle x is applied by the
scheduler in cycle x + 1 (the move cycle below).

A slot is rebased when its band's base moves before its job is released:

* in a move cycle in which the slot is not released, rebased is set, and a slot released in that
  cycle counts as rebased at its release;
* at the record write, rebased is set when a move cycle of the band is the cycle of the write or
  the cycle before it (so the deadline of the record was formed with the old base), and cleared
  otherwise.

When a rebased slot is released, either after its record write in the cycle after w(b) equals r
or at the record write itself, its deadline becomes D = T(b) + 2,048 R(b). T(b) is the tick of the
ring word step that released the job, so the job has 2,048 R(b) ticks from its release. In that cycle the slot's deadline key becomes D mod
2^16, late and stale are cleared, and the evaluations of section `Release and deadline`_ continue
with the new key. A slot stays rebased until its record is written again, and a move after the
release changes nothing. The deadline of a rebased job is not in its record, so the job carries

    D = t + 8,192 - ((t + 8,192 - k) mod 2^16),

formed from its deadline key k in the decision cycle d, with t = t(d). This is the job's deadline
for every job decided less than 2^16 - 8,192 ticks (57,344) after it. The miss check of section
`Deadline misses`_ uses the key as for any other job.

The rule is also applied when the base moves without a stall, for example at extra strobes. A
rebased deadline lies up to 127 R(b) ticks later than the value B(b) + R(b) (s + 4,096) formed
with the moved base. Measurement epochs whose sample falls in or after a gap are computed as the
sample path section gives, and a stall is not a ring overrun.

Deadline misses
~~~~~~~~~~~~~~~

A job misses its deadline when its write-back header is taken at a tick h above D. In the cycle in
which the scheduler applies a write-back that is not dropped, the slot still holds the finished
job's deadline key and flags. A miss is found when the slot is stale, or when (h - D) mod 2^16,
formed from the key, is from 1 to 2^15 - 1, and it is reported on ``miss_o`` in the next cycle.
This is exact because the store passes the header to the scheduler fewer than 2^14 ticks after it
takes it, so the header tick of a job that is not stale lies within 2^15 ticks of its deadline.
The store registers the miss and, in the cycle after it takes it, sets ``FLAGS`` bit 1,
increments the partition's miss counter and raises ``deadline_miss``. A write-back that is not
taken (section `Write-backs`_) is not checked, so the slot that a checked write-back finds is the
one that issued its job and still holds that job's key and flags. The job carries D, and the lane sets ``deadline_miss`` in a dump that it offers at a
tick above D, so a job whose dump leaves before D and whose header follows after D is counted
without a flag in the dump.

Concurrent Requests
-------------------

The outcome of requests that meet on one channel is fixed as follows.

* Host and lane on one channel. A job decided in cycle d is issued even when a STOP or FREE takes
  effect in d. A STOP or FREE in cycle e prevents decisions from e + 1 on. A write-back taken in
  cycle e uses the generation of e, so a FREE in e leaves it accepted, and a FREE in an earlier
  cycle makes it stale. An accepted write-back whose channel is freed, or freed and allocated
  again, before the store passes it to the schedulers is not taken by any scheduler and reports
  no miss (section `Write-backs`_).
* Commit and epoch-start restore in one cycle. The job is ordered first, the commit for that
  epoch is refused as LATE, and a commit for a later epoch is applied at its epoch (section
  `Commit and prefetch`_).
* Lock page change and write-back. A change that the store sees in cycle c (at ``lock_cfg_i`` in
  c - 1) increments the generation at the end of c and moves the channel to FREE. A write-back header taken after c is dropped and counted, a
  job not yet decided is never issued, and the channel comes up FREE and stopped for its new
  owner, with its words reading 0 until the new owner's first accepted ALLOC (section
  `Register Block`_). Releasing the lane loads and slots of changed channels takes one cycle each, and no
  host write is performed until they are all released. Until its slot is released, a changed
  channel can still win a lane's comparator tree and be refused at the decision, so decisions on
  that lane wait until the changed channels' slots are released.
* Free with a job, a dump and a record in flight. The FREE is accepted. The write-back is
  dropped and counted by the store, the dump and the record by the tracking processor and the DMA
  engine. The channel can be allocated again at once, on any lane, but START answers BUSY until
  ``busy``, ``trk_busy_i`` and ``dma_busy_i`` are all clear.
* Update entry and START or FREE. An entry written with an older generation is dropped.
* Soft reset. The store registers ``soft_reset_i`` on entry. When ``soft_reset_i`` of a partition
  rises in cycle c, every channel the partition owns gets a new generation at the end of cycle
  c + 1, every RUNNING one becomes STOPPED, and pending commands are discarded. Write-backs, dumps and
  records of jobs decided in or before c + 1 are then stale. No request of the partition is taken
  while ``soft_reset_i`` is high, and a request that is already open may take effect in c. The
  partition's counters are held at zero from cycle c + 1 to the cycle after ``soft_reset_i``
  falls. ``soft_reset_idle_o`` is registered and low in cycles c + 1 and c + 2, so it reports the
  store idle from cycle c + 3, or from the second cycle after a request of the partition that is
  still open completes.
* Two lanes never hold jobs of one channel, because a channel has one slot on one lane and a new
  allocation copies the channel's ``busy`` bit into its slot.

Ports
-----

The ports of ``sn_ctx`` are listed in the following table. N is the number of lanes, C the number
of channels.

========================  ===  ===============================  =================================================
Port                      Dir  Type                             Description
========================  ===  ===============================  =================================================
``soft_reset_i``          in   2                                Soft reset of A (bit 0) and B (bit 1), registered
``soft_reset_idle_o``     out  2                                Store idle for the partition's soft reset
``lock_cfg_i``            in   ``sn_lock_cfg_t``                Lock page settings, registered on entry
``tick_i``                in   64                               Tick counter
``ring_widx_i``           in   NB x 48                          Ring write index per band
``chan_req_i``            in   ``sn_chan_req_t``                Channel block request from the pages
``chan_rsp_o``            out  ``sn_chan_rsp_t``                Channel block response
``job_i``                 in   N x ``sn_job_t``                 Job issued by each lane's scheduler
``job_ready_o``           out  N                                Restore engine of the lane can take a job
``restore_o``             out  N x ``sn_ctx_beat_t``            Restore beats to the lane
``restore_ready_i``       in   N                                Lane takes the restore beat
``wb_i``                  in   N x ``sn_wb_t``                  Write-back header from the lane
``wb_ready_o``            out  N                                Store takes the header
``wb_beat_i``             in   N x ``sn_ctx_beat_t``            Write-back beats from the lane
``wb_beat_ready_o``       out  N                                Store takes the beat
``update_i``              in   ``sn_ctx_update_req_t``          Update entry from the tracking processor
``update_ready_o``        out  1                                Store takes the update entry
``loop_req_i``            in   ``sn_ctx_loop_req_t``            Loop bank access from the tracking processor
``loop_ready_o``          out  1                                Store takes the loop bank access
``loop_rsp_o``            out  ``sn_ctx_loop_rsp_t``            Loop bank read data, one cycle after the read
``busy_i``                in   C                                Job or write-back in flight, per channel
``trk_busy_i``            in   C                                Dump of the channel in the tracking processor
``dma_busy_i``            in   C                                Record of the channel in a DMA queue
``miss_i``                in   N x ``sn_sched_miss_t``          Deadline miss from each lane's scheduler
``sched_ctl_o``           out  ``sn_sched_ctl_t``               Slot table changes to the schedulers
``sched_update_o``        out  ``sn_sched_update_t``            Update entry written, to the schedulers
``sched_wb_o``            out  ``sn_sched_wb_t``                Write-back done, to the schedulers
``part_stop_o``           out  2                                Soft reset stop of the partition's slots
``chan_gen_o``            out  C x 8                            Generation per channel
``chan_run_o``            out  C                                Channel is RUNNING
``chan_live_o``           out  C                                Channel is not FREE
``events_o``              out  2 x ``sn_events_t``              Events of partition A and B
========================  ===  ===============================  =================================================

The store performs a loop bank write in the cycle after it takes it, with the generation check
of section `Generation`_ made against the generation of the cycle it was taken. It holds
``loop_ready_o`` low in that cycle, so a read taken after a write returns the written word. A read
is performed in the cycle it is taken. The tracking processor need not hold a request while
``loop_ready_o`` is low, because the store takes only the request of a cycle in which it is
high.

``trk_busy_i`` must be set from the cycle the tracking processor takes a dump of the channel until
its record has been passed to the DMA engine, and ``dma_busy_i`` from then until the record's
write response or drop, so that every dump and record of the channel is covered by one of the two
bits. ``dma_busy_i`` is the DMA engine's ``chan_busy_o``, which counts only records of the
channel's current generation. After a FREE or an ownership change that takes effect in cycle e
it is therefore low from cycle e + 2, whatever the state of the partition's DMA rings, and a
channel freed while its partition's ring is halted can be started again once ``busy`` and
``trk_busy_i`` are clear. After a STOP the generation is kept, and ``dma_busy_i`` stays high until
the channel's last record has been written or dropped. The ports of ``sn_sched``, one instance
per lane with the lane index as parameter ``LANE``, are listed in the following table.

========================  ===  ===============================  =================================================
Port                      Dir  Type                             Description
========================  ===  ===============================  =================================================
``tick_i``                in   64                               Tick counter
``ring_widx_i``           in   NB x 48                          Ring write index per band
``ctl_i``                 in   ``sn_sched_ctl_t``               Slot table changes from the store
``update_i``              in   ``sn_sched_update_t``            Update entry written
``wb_i``                  in   ``sn_sched_wb_t``                Write-back done
``part_stop_i``           in   2                                Stop every slot of the partition
``busy_i``                in   C                                ``busy`` bits of all channels
``chan_gen_i``            in   C x 8                            Generation per channel
``chan_run_i``            in   C                                Channel is RUNNING
``lane_ready_i``          in   1                                Lane can take a job
``ctx_ready_i``           in   1                                Store can take a job (``job_ready_o``)
``job_o``                 out  ``sn_job_t``                     Job, valid for one cycle
``claim_o``               out  ``sn_sched_claim_t``             Channel of the job issued in this cycle, to ``sn_sched_busy``
``miss_o``                out  ``sn_sched_miss_t``              Deadline miss
========================  ===  ===============================  =================================================

``sn_sched_busy`` holds the ``busy`` bit of every channel. A claim from any lane shows on
``busy_o`` in its own cycle and sets the bit at the end of that cycle. The bit is cleared at the
end of the cycle in which ``sched_wb_o`` is valid for the channel. Its ports are listed in the following table.

========================  ===  ===============================  =================================================
Port                      Dir  Type                             Description
========================  ===  ===============================  =================================================
``claim_i``               in   N x ``sn_sched_claim_t``         Claims of every lane's scheduler
``done_valid_i``          in   1                                ``sched_wb_o.valid`` of the store
``done_chan_i``           in   7                                ``sched_wb_o.chan`` of the store
``busy_o``                out  C                                ``busy`` bit per channel
========================  ===  ===============================  =================================================
