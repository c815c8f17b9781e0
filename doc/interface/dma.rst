DMA Engine
==========

The DMA engine writes the records of each partition into that partition's dump ring in host
memory through the AXI4 manager port. A record is 128 bytes and is written as one INCR burst of
16 beats of 8 bytes. Each partition has a queue of 32 records in SRAM. Records leave the queues
under a token-bucket regulator, the two partitions take turns, and up to eight bursts are in
flight at once. The write index of a ring advances only when the B response of its next record
arrives, so software never sees a record before memory has accepted it.

This landing carries the dump class only. Peak and snapshot rings, and the read engine used by
acquisition, are not built yet, so the engine issues no AR transfer and holds ``rready`` high.

Ports
-----

The ports of ``sn_dma`` are listed in the following table. Index p is the partition (0 for A,
1 for B).

==========================  =====  ==============================  ========================================
Port                        Dir    Type                            Description
==========================  =====  ==============================  ========================================
``clk_i``                   in     1                               Core clock
``rst_ni``                  in     1                               Core reset, synchronized, active low
``record_i[p]``             in     ``sn_record_t``                 Dump records of partition p
``record_ready_o[p]``       out    1                               Record taken when valid and ready
``time_mark_i``             in     ``sn_time_mark_t``              Time-mark stamp, valid for one clock
``tm_enable_i[p]``          in     1                               ``TM_CTRL.enable`` of partition p
``lock_cfg_i``              in     ``sn_lock_cfg_t``               Memory windows and regulator settings
``ring_cfg_i[p]``           in     ``sn_dma_ring_cfg_t``           Dump ring registers of partition p
``ring_status_o[p]``        out    ``sn_dma_ring_status_t``        Dump ring status of partition p
``soft_reset_i[p]``         in     1                               Soft reset of partition p in progress
``soft_reset_idle_o[p]``    out    1                               Nothing of partition p left in the DMA
``events_o[p]``             out    ``sn_events_t``                 ``dma_ring_full`` and ``dma_error``
``mem_req_o``               out    ``sn_axi_req_t``                AXI4 manager requests
``mem_rsp_i``               in     ``sn_axi_rsp_t``                AXI4 manager responses
==========================  =====  ==============================  ========================================

The ring settings and status types are defined in ``sn_reg_pkg``. Their fields are listed in the
following table and correspond to the ``DUMP_*`` registers.

=========================  ================  =====  ==============================================
Type                       Field             Width  Meaning
=========================  ================  =====  ==============================================
``sn_dma_ring_cfg_t``      ``enable``        1      ``DUMP_CTRL.enable``
                           ``base``          40     Ring base address, bits 6:0 zero
                           ``size``          20     Ring size in records
                           ``read_index``    20     ``DUMP_RIDX``
``sn_dma_ring_status_t``   ``active``        1      Ring accepts records
                           ``halted``        1      Halted by an error response
                           ``window_error``  1      Enabled, but the settings fail the check
                           ``busy``          1      Writes of the partition are outstanding
                           ``write_index``   20     ``DUMP_WIDX``
                           ``drops``         32     ``DUMP_DROPS``, saturating
=========================  ================  =====  ==============================================

Memory transactions
-------------------

Every write burst has the form listed in the following table.

===========  ===================================================================
Field        Value
===========  ===================================================================
``awid``     Bit 0 partition, bits 2:1 traffic class (``sn_class_e``), bit 3 zero
``awaddr``   ``base + 128 * i`` for ring index i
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

Dump ring
---------

A ring holds ``size`` slots of 128 bytes starting at ``base``. The hardware write index is the
slot of the next record to be completed, and the software read index is the slot of the next
record that software will read. The records in slots from the read index up to, but not
including, the write index are valid. A ring therefore holds at most ``size - 1`` records. A
record is dropped when the slot after the one it would take is the read index.

A ring is checked against the memory window of its partition (``WINDOW_A_*`` or ``WINDOW_B_*``)
in every clock. The settings pass when all of the conditions below hold:

* ``size`` is not zero and ``read_index`` is less than ``size``;
* ``base`` is at or above the window base;
* ``base + 128 * size`` is at or below the window base plus the window size.

The check is registered, so the result follows the settings by one clock. A ring becomes active
in the first clock in which it is enabled, its settings pass and no write of its partition is
outstanding. Activation sets both indices to 0. A ring stops being active when its enable bit is
cleared or its settings fail. Software must change ``base`` and ``size`` only while the ring is
disabled, because an active ring does not restart when they change.

The write index advances by one slot, wrapping from ``size - 1`` to 0, in the clock after each
OKAY response of the ring. Since the bursts of one ring share one ID, responses and index updates
follow record order.

Record input
------------

A partition's ``record_i`` carries one record of the dump class, with word w of the record in
``data`` bits 64w + 63 : 64w. The ``part`` field must equal the port's partition and ``cls`` must
be ``CLASS_DUMP``. The ``chan`` and ``gen`` fields are not used. ``record_ready_o`` is high when
the partition's staging register is empty, no time-mark record is waiting for it and the queue
has a free slot. A taken record is staged and written into the queue SRAM in eight 128-bit words
over 16 clocks, so each partition takes at most one record every 17 clocks.

Time-mark records
-----------------

When ``tm_enable_i[p]`` is set and a stamp arrives on ``time_mark_i``, a time-mark record is
placed in partition p's dump ring among its dump records. A waiting time-mark record is staged
before the next dump record. A stamp that arrives while the previous one still waits for the
staging register is lost, and the loss is counted as a drop. The time-mark record is laid out as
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

The queue head of a partition is either issued or dropped. It is dropped, without using a token,
when the partition is in soft reset, when its ring is not active, when the ring is halted or when
the ring is full. A drop takes one clock and never waits for the other partition. A head that can
be issued waits for all of the following: the address register is empty, fewer than eight bursts
are outstanding and the dump class has a token. When both partitions can issue in the same clock,
the one that did not issue last goes first, starting with partition A after core reset.

Each traffic class has a token bucket set by the lock page (``REGULATOR_*``, ``sn_regulator_t``).
Its level L counts records in units of 1/65536. In every clock the bucket computes
``F = min(L + rate, burst * 65536)``. The class may issue when L is at least 65536, and L becomes
``F - 65536`` after an issue (0 if F is smaller) and F otherwise. L is 0 after core reset. The
reset setting (rate 0x1000, burst 8) allows one record every 16 clocks, which is the full rate
of the 64-bit port. A rate of 0 stops the class.

Errors and drops
----------------

The cases that lose a record or stop a ring are handled as listed in the following table.

=============================================  ==============================================
Case                                           Action
=============================================  ==============================================
Ring full                                      Record dropped, counted, ``dma_ring_full``
Ring disabled, window error or not yet active  Record dropped, counted, ``dma_ring_full``
Ring halted                                    Record dropped, counted, ``dma_ring_full``
Time mark while another waits                  Stamp lost, counted, ``dma_ring_full``
Response other than OKAY                       Ring halted, ``dma_error``
=============================================  ==============================================

When a ring is halted, its write index stays at the record whose burst failed. Records of that
ring already issued behind it are written but not exposed, and they are not counted as drops. The
halt is cleared only by the partition's soft reset or by core reset. An error on one partition's
ring has no effect on the other partition.

Soft reset
----------

A partition's soft reset fences its traffic before anything is cleared. While
``soft_reset_i[p]`` is high:

#. no new AW transfer is issued for partition p (an AW already presented stays until accepted);
#. the W beats of every burst already accepted are sent in order;
#. the B responses of partition p are taken and discarded;
#. the queue head of partition p is dropped one record per clock without counting, and a
   partially staged record is abandoned;
#. records offered on ``record_i[p]`` are taken at once and discarded, so stale dumps of the
   partition's channels never need queue or ring space;
#. the ring state of partition p (indices, drop count, halt and activity) is held at its reset
   value.

``soft_reset_idle_o[p]`` is high when partition p has no staged record, no waiting time mark, no
queued record and no outstanding write. The register unit ends the soft reset only while it is
high, so the reset ends only when nothing of the partition remains. The outstanding-write
counters are not cleared by a soft reset. The other partition keeps issuing throughout.

The time from the start of the soft reset until ``soft_reset_idle_o[p]`` rises is at most

``T = 8 * (A + 16 * W) + L + 48`` clocks,

where A is the longest time the memory holds ``awready`` low while ``awvalid`` is high, W is the
longest time between two accepted W beats while ``wvalid`` is high, and L is the longest time
from the last W beat of a burst to its B response. The factor 8 is the number of bursts that can
be outstanding, all of which may be ahead of the partition's last burst in the W order. With a
memory that takes one W beat in four clocks (W = 4), A = 4 and L = 64, the bound is 656 clocks
(6.7 us). The whole soft reset adds the two-clock minimum and the end detection of the register
unit.

Core reset
----------

``record_ready_o`` is low while ``rst_ni`` is low and in the first clock after it rises. Core
reset clears the queues, rings, outstanding counters and regulators. The memory must be reset
with the block, because responses to bursts issued before the reset are not expected.

Concurrent events
-----------------

The outcome of events that meet in one clock is fixed as follows.

* A drop for one partition and an issue for the other happen in the same clock.
* A B response of partition p in the clock in which its soft reset starts is discarded.
* A dump record taken in the clock in which a stamp arrives is staged before the time-mark
  record. From the next clock, ``record_ready_o`` stays low until the time-mark record has been
  staged.
* A drop and a lost time mark of one partition in the same clock add 2 to its drop count.
