DMA Engine
==========

The DMA engine writes the records of each partition into rings in host memory through the AXI4
manager port, and it reads memory for the acquisition engine. Each partition has three record
classes (dump, peak and snapshot), and each class has its own queue of 32 records in SRAM, its
own ring and its own token bucket. A record is 128 bytes and is written as one INCR burst of 16
beats of 8 bytes. Up to eight write bursts are in flight at once. The write index of a ring
advances only when the B response of its next record arrives, so software never sees a record
before memory has accepted it. The snapshot class is filled by the engine itself, which captures
sample ring words through the rings' snapshot slots into a sample buffer in the partition's
memory window and then writes one capture record into the snapshot ring. Reads for acquisition
pass a check against the partition's memory window before any AR transfer is issued.

The engine also tracks, per channel, the dump records of the channel's current generation that it
still holds. The channel state store uses this to release a stopped or freed channel.

Ports
-----

The ports of ``sn_dma`` are listed in the following table. Index p is the partition (0 for A,
1 for B), k the record class (``sn_class_e``, 0 to 2), b the band and c the channel.

==============================  =====  ===============================  ========================================
Port                            Dir    Type                             Description
==============================  =====  ===============================  ========================================
``clk_i``                       in     1                                Core clock
``rst_ni``                      in     1                                Core reset, synchronized, active low
``record_i[p]``                 in     ``sn_record_t``                  Dump records of partition p
``record_ready_o[p]``           out    1                                Dump record taken when valid and ready
``peak_i[p]``                   in     ``sn_record_t``                  Peak records of partition p
``peak_ready_o[p]``             out    1                                Peak record taken when valid and ready
``time_mark_i``                 in     ``sn_time_mark_t``               Time-mark stamp, valid for one clock
``tm_enable_i[p]``              in     1                                ``TM_CTRL.enable`` of partition p
``acq_rd_req_i``                in     ``sn_acq_rd_req_t``              Acquisition read request
``acq_rd_ready_o``              out    1                                Read request taken when valid and ready
``acq_rd_rsp_o``                out    ``sn_acq_rd_rsp_t``              Read beats, always accepted
``capture_req_i[p]``            in     ``sn_dma_capture_req_t``         Snapshot capture start, one clock
``capture_status_o[p]``         out    ``sn_dma_capture_status_t``      Snapshot capture status
``ring_widx_i[b]``              in     48                               Sample ring write index of band b
``snap_req_o[b]``               out    ``sn_ring_rd_req_t``             Ring snapshot slot requests
``snap_rsp_i[b]``               in     ``sn_ring_rd_rsp_t``             Ring snapshot slot responses
``chan_gen_i[c]``               in     8                                Generation of channel c
``chan_busy_o[c]``              out    1                                Current dump records of channel c held
``lock_cfg_i``                  in     ``sn_lock_cfg_t``                Memory windows
``regulator_i[p][k]``           in     ``sn_regulator_t``               Token bucket setting of class k of p
``ring_cfg_i[p][k]``            in     ``sn_dma_ring_cfg_t``            Ring registers of class k of p
``ring_status_o[p][k]``         out    ``sn_dma_ring_status_t``         Ring status of class k of p
``stale_drops_o[p]``            out    32                               ``DMA_STALE`` of partition p
``soft_reset_i[p]``             in     1                                Soft reset of partition p in progress
``soft_reset_idle_o[p]``        out    1                                Nothing of partition p left in the DMA
``events_o[p]``                 out    ``sn_events_t``                  DMA events of partition p
``mem_req_o``                   out    ``sn_axi_req_t``                 AXI4 manager requests
``mem_rsp_i``                   in     ``sn_axi_rsp_t``                 AXI4 manager responses
==============================  =====  ===============================  ========================================

In ``sn_top`` the regulator settings of partition A are the lock page's ``REGULATOR_*`` words
(``lock_cfg.regulator``) and those of partition B the ``REGULATOR_B_*`` words. The peak port and
the read port are tied off until the acquisition engine is part of ``sn_top``.

The ring settings and status types are defined in ``sn_reg_pkg``. Their fields are listed in the
following table and correspond to the ``DUMP_*``, ``PEAK_*`` and ``SNAP_*`` registers.

=========================  ================  =====  ==============================================
Type                       Field             Width  Meaning
=========================  ================  =====  ==============================================
``sn_dma_ring_cfg_t``      ``enable``        1      ``*_CTRL.enable``
                           ``base``          40     Ring base address, bits 6:0 zero
                           ``size``          20     Ring size in records
                           ``read_index``    20     ``*_RIDX``
``sn_dma_ring_status_t``   ``active``        1      Ring accepts records
                           ``halted``        1      Halted by an error response
                           ``window_error``  1      Enabled, but the settings fail the check
                           ``busy``          1      Writes of the partition are outstanding
                           ``write_index``   20     ``*_WIDX``
                           ``drops``         32     ``*_DROPS``, saturating
=========================  ================  =====  ==============================================

Memory transactions
-------------------

Every write burst has the form listed in the following table.

===========  ===================================================================
Field        Value
===========  ===================================================================
``awid``     Bit 0 partition, bits 2:1 record class (``sn_class_e``), bit 3 set on
             the sample blocks of a capture and zero otherwise
``awaddr``   ``base + 128 * i`` for ring index i, or the block's buffer address
``awlen``    15
``awsize``   3 (8 bytes)
``awburst``  INCR
``wstrb``    all ones
``wlast``    set on the 16th beat
===========  ===================================================================

Because the base is a multiple of 128 bytes, no burst crosses a 4 KB boundary. Beat w of a burst
carries bits 64w + 63 : 64w of the record. W beats are sent in the order of the accepted AW
transfers, and the first beat of a burst is never sent before its AW transfer is accepted.
``bready`` is always high. Bursts with different IDs may be answered in any order, and the
engine relies on the AXI rule that bursts with the same ID are answered in order.

A read burst has ``arid`` with bit 0 the partition, bits 2:1 equal to 3 (``CLASS_READ``) and bit
3 zero, the request's address and length, ``arsize`` 3 and INCR. At most four read bursts are
open, and all read bursts on the bus belong to one partition, so their R beats share one ID and
arrive in order. ``rready`` is high while the oldest open burst is a burst on the bus.

Rings
-----

A ring holds ``size`` slots of 128 bytes starting at ``base``. The hardware write index is the
slot of the next record to be completed, and the software read index is the slot of the next
record that software will read. The records in slots from the read index up to, but not
including, the write index are valid. A ring therefore holds at most ``size - 1`` records. A
record is dropped when the slot after the one it would take is the read index. Dump, peak and
snapshot rings follow the same rules, each with its own registers.

A ring is checked against the memory window of its partition (``WINDOW_A_*`` or ``WINDOW_B_*``)
in every clock. The settings pass when all of the conditions below hold:

* ``size`` is not zero and ``read_index`` is less than ``size``;
* ``base`` is at or above the window base;
* ``base + 128 * size`` is at or below the window base plus the window size.

The ring registers and the windows are sampled into flops, and the check is registered, so its
result follows the settings by two clocks. A ring becomes active in the first clock in which its
sampled enable bit is set, its settings pass and no write of its partition is outstanding. The
full decision uses the sampled read index, one clock old. Activation sets both indices to 0. A
ring stops being active when its enable bit is cleared or its settings fail. Software must change
``base`` and ``size`` only while the ring is disabled, because an active ring does not restart
when they change.

The engine sets the write index to 0 in the activation clock. The register page sets ``*_RIDX`` to
0 in the first clock in which ``active`` is set, which is the clock after activation. Because that
value reaches the engine a clock later, the engine samples 0 in place of ``read_index`` in the
activation clock and in the clock after it, and the settings check made in the activation clock
leaves the read index out. The full decision and the settings check therefore never use a read
index from before activation. This holds for every cause of activation: the enable bit being set,
the settings passing again (for example after the lock page shrinks the window below the ring and
restores it) and the last outstanding write of the partition completing. A ring that becomes active
again thus takes ``size - 1`` records from slot 0 before it drops one.

The write index advances by one slot, wrapping from ``size - 1`` to 0, in the clock after each
OKAY response of the ring. Since the bursts of one ring share one ID, responses and index updates
follow record order.

Record input
------------

``record_i`` carries dump records and ``peak_i`` peak records, with word w of the record in
``data`` bits 64w + 63 : 64w. The ``part`` field must equal the port's partition and ``cls`` must
be ``CLASS_DUMP`` or ``CLASS_PEAK``. The ``chan`` and ``gen`` fields of a dump record name its
channel and generation. They are not used for peak records.

A queue writes an offered record into its SRAM straight from the port, in eight 128-bit words,
one in every second clock. A write starts in a clock in which the queue has a free slot and no
other write of the queue is under way, and for dumps a waiting time-mark record is written
first. The port is ready in the clock of the last word only, so the record is taken when it has
been written, and the producer holds it unchanged until then, as the valid and ready rule
requires. A record therefore takes 17 clocks from the start of its write to its acceptance at
most, and each class of a partition takes at most one record every 16 clocks. Sample blocks and
capture records enter the snapshot queue from the capture engine by the same rule, and each takes
one slot of it.

Time-mark records
-----------------

When ``tm_enable_i[p]`` is set and a stamp arrives on ``time_mark_i``, a time-mark record is
placed in partition p's dump ring among its dump records. A waiting time-mark record is written
before any dump record whose write has not started. The stamp is copied when its write starts,
and a stamp that arrives while the previous one still waits for that is lost, and the loss is
counted as a drop. The time-mark record is laid out as
listed in the following table. All other bits are zero.

====  =======  ========  ======================================================
Word  Bits     Field     Contents
====  =======  ========  ======================================================
0     3:0      type      2 (``REC_TIME_MARK``)
0     15       part      Partition, 0 for A and 1 for B
0     16       rising    Edge polarity of the stamp
0     47:32    seq       Sequence number of the stamp
1     63:0     tick      Tick of the stamp
2+b   47:0     sample    Sample index of band b at the stamp, b below NB
====  =======  ========  ======================================================

Arbitration and regulation
--------------------------

The head of every queue is judged in the clock before it is issued or dropped. In that clock the
engine looks up the ring's room and, for a dump record, the channel's generation. In the next
clock the head is issued or dropped on that judgement, so a queue issues or drops at most one
record every two clocks. A head is dropped, without using a token, when the ring was not active,
was halted or was full in the judging clock, or when the ring is inactive or halted in the
issuing clock. A dump record is dropped as stale when its generation differed from
``chan_gen_i`` of its channel in the judging clock. In soft reset the head is dropped in every
clock without judgement. A drop never waits for another queue.

A sample block at the head of a snapshot queue is judged against its partition's memory window
instead of the ring. It can be issued when its 128 bytes lie inside the window of two clocks
earlier, and it is dropped and counted as a drop of the snapshot ring otherwise. The ring's room
and state do not apply to it, and it does not move the ring's indices.

A head that can be issued waits for all of the following: the address register is empty, fewer
than eight write bursts are outstanding and its class of its partition has a token. A capture
record also waits until no sample block of its partition is outstanding. The blocks use their
own ID, so their B responses are not ordered with the record's, and this wait makes the record's
write index update follow every block of the capture. Among the
heads that can be issued in one clock, a dump goes before a peak and a peak before a snapshot.
When both partitions can issue in the chosen class, the one that did not issue last in that
class goes first, starting with partition A after core reset.

Every class of every partition has a token bucket, set by the lock page (``sn_regulator_t``). Its
level L counts records in units of 1/65536. In every clock the bucket computes
``F = min(L + rate, burst * 65536)``. The class may issue when L is at least 65536, and L becomes
``F - 65536`` after an issue (0 if F is smaller) and F otherwise. L is 0 after core reset. A new
setting is used from the second clock after it changes. The reset setting (rate 0x1000, burst 8) allows one record every 16 clocks, which is the full rate
of the 64-bit port. A rate of 0 stops the class of that partition once its stored tokens are used.
A burst of 0 stops it whatever the rate, from the clock after the new setting is first used.

Channel occupancy and stale records
-----------------------------------

The engine counts, for each channel c, the dump records of c that it holds with the generation
that ``chan_gen_i[c]`` had when they were counted. A record is counted from the clock after
``record_i`` takes it until the clock after its B response arrives or it is dropped.
``chan_busy_o[c]`` is high while the count is not zero. When ``chan_gen_i[c]`` differs from its
value in the previous clock, the count is cleared, so ``chan_busy_o[c]`` is low from the clock
after the change until a record of the new generation is taken. This bound holds whatever the
state of the rings, the queues and memory, and a halted ring or a stalled memory never keeps a
freed or moved channel busy.

Records of the old generation that are still queued are dropped at the queue head as stale. They
are counted in ``DMA_STALE``, raise ``stale_drop`` and are not counted as ring drops. A record
whose burst was issued before the change is written and exposed as usual, so a ring receives the
old run's records only ahead of the new run's. The channel state store must give a channel a new
generation on free, on an ownership change and when its partition's soft reset starts. Since
generations count modulo 256, a record that stays in the engine across 256 generations of its
channel would count as current again.

Acquisition reads
-----------------

The read engine takes a request into a register when ``acq_rd_ready_o`` is high, which it is
while that register is empty, and checks it in the next clock against the memory windows of two
clocks before. A request is refused when any of the following holds:

* ``addr`` is below the partition's window base;
* ``addr + 8 * (len + 1)`` is above the window base plus the window size;
* the burst crosses a 4 KB boundary or ``addr`` is not a multiple of 8;
* the partition is in soft reset.

A refused request issues no AR transfer and is answered with ``len + 1`` beats, one per clock,
with ``error`` set and ``data`` zero. An accepted request issues one AR transfer and returns its
R beats with ``error`` set on a beat whose response is not OKAY and on every later beat of the
burst. Answers, refused or read, leave ``acq_rd_rsp_o`` in request order, one clock after the
beat is formed, with ``last`` on the final beat. A request of one partition waits while reads of
the other partition are on the bus.

Snapshot capture
----------------

A capture copies ``length`` consecutive words of one band's sample ring into a sample buffer at
the byte address ``buffer``, so that the words lie in memory in ring order and an acquisition job
can read them in place. It starts at word ``start_word``, or when ``next`` is set at the word that
the ring is writing when the request arrives (``ring_widx_i[b] / 128``). The buffer holds
``ceil(length / 2)`` blocks of 128 bytes. Ring word n of the capture (n from 0) is written at
``buffer + 64 * n``, with ring word bits 64w + 63 : 64w in beat w, so sample k of the capture is
in bits ``4(k mod 16) + 3 : 4(k mod 16)`` of the beat at ``buffer + 8 * (k / 16)``. Two words
form one block and one INCR burst of 16 beats. The second half of the last block of an odd count
is written as zeros. Nothing outside the blocks is written. The blank flags are not stored per
word, and the capture record gives their count.

When the last block has been handed to the snapshot queue, the engine hands over one capture
record (records section), which goes to the partition's snapshot ring as any other record. The
record's write index update follows the B responses of every block of the capture, so a capture
record seen by software names a buffer that memory already holds.

A start is refused, and ``refused`` is set, when any of the following holds:

* the partition's capture is busy;
* ``length`` is zero or the band is not below the number of bands;
* ``buffer`` is below the partition's window base, or ``buffer + 128 * ceil(length / 2)`` is
  above the window base plus the window size, with the window of the clock of the request.

Any band can be captured by either partition. Bits 6:0 of ``buffer`` are zero.

The engine reads word w through the band's snapshot slot once the ring has completed it, that is
when w is below the value of ``ring_widx_i[b] / 128`` two clocks before. The ring's answers are
registered, so a word is stored, and counted, in the clock after its answer. It holds one block per
partition, hands it to the snapshot queue when it is full or the capture ends, and only then
reads the next word. When both partitions wait for the same band's slot, they take turns. When
the ring answers with its overrun or error flag, the word is not stored, a block holding one word
is handed over with zeros in its second half, and the capture stops with ``truncated`` set in its
record. A capture whose queue stays full while the ring moves on ends this way once the queue
takes its held block, so an overrun under a DMA stall is always reported.

Each block is checked again against the window when it reaches the queue head (Arbitration and
regulation). A block answered with an error response halts the snapshot ring and raises
``dma_error``, and the capture record is then dropped and counted.

The fields of ``sn_dma_capture_req_t`` and ``sn_dma_capture_status_t`` are listed in the
following table.

============================  ==============  =====  ==========================================
Type                          Field           Width  Meaning
============================  ==============  =====  ==========================================
``sn_dma_capture_req_t``      ``valid``       1      Start, one clock wide
                              ``next``        1      Start at the word being written
                              ``band``        2      Band index
                              ``start_word``  41     First ring word when ``next`` is clear
                              ``length``      20     Number of words
                              ``buffer``      40     Byte address of the buffer, bits 6:0 zero
``sn_dma_capture_status_t``   ``busy``        1      Capture running, or its record not yet
                                                     issued or dropped
                              ``done``        1      Capture record issued or dropped
                              ``truncated``   1      Capture stopped by an overrun
                              ``refused``     1      Last start was refused
                              ``seq``         16     Number of accepted starts since reset
                              ``count``       20     Ring words stored by this capture
============================  ==============  =====  ==========================================

The engine registers a start request twice before it decides, so the outcome of a request in
clock n (``busy``, ``refused``, ``seq`` and the cleared fields) shows in the status from clock
n + 3. An accepted start clears ``done``, ``truncated`` and ``count``. Every start request sets
``refused`` to its own outcome. ``done`` and the ``snapshot_done`` event follow the clock in which
the capture record leaves the queue head, issued or dropped, and ``busy`` falls in the same clock.
Software then waits for the snapshot ring's write index to pass the record before it uses the
buffer.

Errors and drops
----------------

The cases that lose a record or stop a ring are handled as listed in the following table.

=============================================  ==============================================
Case                                           Action
=============================================  ==============================================
Ring full                                      Record dropped, counted, ``dma_ring_full``
Ring disabled, window error or not yet active  Record dropped, counted, ``dma_ring_full``
Ring halted                                    Record dropped, counted, ``dma_ring_full``
Dump record of an old generation               Dropped, counted in ``DMA_STALE``, ``stale_drop``
Time mark while another waits                  Stamp lost, counted, ``dma_ring_full``
Response other than OKAY                       Ring halted, ``dma_error``
Response other than OKAY to a sample block     Snapshot ring halted, ``dma_error``
Sample block outside the window at the head    Block dropped, counted, ``dma_ring_full``
Capture buffer outside the window              Start refused
Read outside the window or across 4 KB         Error beats, no AR transfer
Read answered with an error                    Error beats from the first failing beat
Ring overrun during a capture                  Capture stops, record marked truncated
=============================================  ==============================================

The events are registered and follow their cause by one clock. The ``dma_ring_full`` and
``dma_error`` events of the three rings of a partition are combined into one each. When a ring is
halted, its write index stays at the record whose burst failed. Records of that ring already
issued behind it are written but not exposed, and they are not counted as drops. The halt is
cleared only by the partition's soft reset or by core reset. An error on one ring has no effect
on any other ring.

Soft reset
----------

A partition's soft reset fences its traffic before anything is cleared. While
``soft_reset_i[p]`` is high:

#. no new AW or AR transfer is issued for partition p (a transfer already presented stays until
   accepted);
#. the W beats of every burst already accepted are sent in order;
#. the B responses of partition p are taken and discarded;
#. the R beats of partition p are taken and shown on ``acq_rd_rsp_o``;
#. read requests of p are refused (Acquisition reads);
#. the queue heads of partition p are dropped one record per clock without counting, and
   partially written records are abandoned;
#. records offered on ``record_i[p]`` and ``peak_i[p]`` are taken at once and discarded, so stale
   records never need queue or ring space;
#. the capture of partition p stops, and its status returns to the reset value;
#. the ring state of partition p (indices, drop counts, halts and activity) and ``DMA_STALE`` are
   held at their reset values.

Every beat owed to the acquisition engine is shown on ``acq_rd_rsp_o``, whatever the state of
its partition, because the engine counts its owed beats down and reports the partition idle
only when none is left (acquisition section, Soft Reset). The rule covers three cases. The
beats of a burst in flight when the soft reset starts keep their data and response. A request
held on ``acq_rd_req_i`` when the soft reset starts is taken as usual and then refused. A
request refused because of the soft reset is answered with its ``len + 1`` error beats.

``soft_reset_idle_o[p]`` is high when partition p has no record being written, no waiting time
mark, no queued record, no outstanding write, no open read and no snapshot slot read in flight.
A read, refused or issued, stays open until its last beat is formed, so no beat of p is shown on
``acq_rd_rsp_o`` after the clock in which ``soft_reset_idle_o[p]`` rises. The register unit ends
the soft reset only while it is high. The outstanding-write counters are not cleared by a soft
reset. The other partition keeps issuing throughout, and its reads wait only for the open reads
of p, as at any time.

The time from the start of the soft reset until ``soft_reset_idle_o[p]`` rises is at most

``T = 8 * (A + 16 * W) + L + 4 * (R + 256 * G) + 64`` clocks,

where A is the longest time the memory holds ``awready`` low while ``awvalid`` is high, W is the
longest time between two accepted W beats while ``wvalid`` is high, L is the longest time from the
last W beat of a burst to its B response, R the longest time from an AR transfer to its first R
beat and G the longest gap between R beats of one burst. The factor 8 is the number of write
bursts that can be outstanding, all of which may be ahead of the partition's last burst in the W
order, and the factor 4 the number of open reads, each of up to 256 beats. With a memory that
takes one W beat in four clocks (W = 4), A = 4, L = 64 and no reads, the bound is 672 clocks
(6.8 us).

The whole soft reset of partition p, from the first clock in which ``soft_reset_o[p]`` of the
register unit is high to the first clock in which it is low again, lasts at most ``T + D``
clocks, where D is the drain bound of the acquisition engine (acquisition section, Soft Reset).

Core reset
----------

``record_ready_o``, ``peak_ready_o`` and ``acq_rd_ready_o`` are low while ``rst_ni`` is low, and
the record ports also in the first clock after it rises. Core reset clears the queues, rings,
counts, outstanding counters, regulators, the read engine and the captures. The memory must be
reset with the block, because responses to bursts issued before the reset are not expected.

Concurrent events
-----------------

The outcome of events that meet in one clock is fixed as follows.

* A drop of one queue and an issue of another happen in the same clock.
* A B response of partition p in the clock in which its soft reset starts is discarded.
* A dump record whose write starts in the clock in which a stamp arrives is written before the
  time-mark record.
* A drop and a lost time mark of one partition in the same clock add 2 to its drop count.
* A generation change in the clock in which a record of that channel is taken, dropped or
  answered clears the count, and the event is not counted.
* A dump head judged current is issued and written even when its channel's generation changes
  in the issuing clock.
* An error response that halts a ring in the judging clock of its head drops that head in the
  issuing clock.
