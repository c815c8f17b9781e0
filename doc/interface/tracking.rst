Tracking Processor
==================

The tracking processor (``sn_trk``) takes every dump from the lanes, stores it
in a per-channel mailbox, and queues the channel in its partition's arrival
queue. One sequenced 32-bit datapath then takes the queued dumps one at a time,
alternating between the partitions, computes the discriminators, writes the
update entry for the dump's epoch to the channel state store and hands the
dump record to the DMA engine.

Ports
-----

The ports of ``sn_trk`` are listed in the following table. All are
synchronous to ``clk_i``.

======================  =====  ==============================================================
Port                    Dir    Description
======================  =====  ==============================================================
``rst_ni``              in     Asynchronous reset, active low
``dump_i[l]``           in     Dump of lane ``l`` (``sn_dump_t``), valid in ``valid``
``dump_ready_o[l]``     out    Lane ``l`` dump accepted when valid and ready
``gen_i[c]``            in     Current generation of channel ``c``
``lock_i``              in     Lock page, of which ``chan_assigned`` and ``chan_owner`` are read
``update_o``            out    Update entry (``sn_update_t``), valid in ``valid``
``update_chan_o``       out    Channel of the update entry
``update_ready_i``      in     Update entry taken when valid and ready
``record_o[p]``         out    Dump record of partition ``p`` (``sn_record_t``)
``record_ready_i[p]``   in     Record of partition ``p`` taken when valid and ready
``stale_drop_o[p]``     out    One-clock pulse for every clock with a drop in ``p``
``stale_count_o[p]``    out    Dropped dumps of partition ``p``, 16 bits, saturating
``busy_o``              out    The datapath is working on a dump
======================  =====  ==============================================================

Every valid and ready pair follows the usual rule: valid is held with a stable
payload until ready is seen. ``update_ready_i`` may be tied high when the
store takes every entry on arrival.

Dump Intake
-----------

A lane's dump is accepted when ``dump_ready_o`` is high. Ready is low while the
mailbox entry of the dump's channel and epoch parity (bit 0 of ``epoch``) is
still occupied. It is also low while the lane's holding register still waits
for the mailbox write port, which takes at most ``NUM_LANES + 2`` clocks after
the lane's previous dump. Ready is low during reset and in the first clock
after it.

An accepted dump is checked at once. If its ``gen`` differs from
``gen_i[chan]``, if the channel is not assigned, or if ``chan_owner`` names a
partition other than the dump's ``part``, the dump is dropped and counted to
the partition in its ``part`` field. It then occupies no mailbox entry. A
current dump marks its mailbox entry occupied and waits in the lane's holding
register. The holding registers are written to the mailbox one per clock in
round-robin order of the lanes. The same write appends the pair (channel,
parity) to the arrival queue of the dump's partition.

Mailbox and Arrival Queues
--------------------------

The mailbox holds two entries per channel, at address ``2*chan + parity``, in
a single-port RAM of ``2 * NUM_CHANNELS`` words of one ``sn_dump_t`` each. An
entry is released in the clock in which the datapath reads it, so the lane can
deliver the dump of epoch ``k + 2`` as soon as the dump of epoch ``k`` has been
read.

Each partition has an arrival queue of ``2^ceil(log2(2 * NUM_CHANNELS))``
entries, which holds every mailbox entry at once, so a burst of aligned dumps
on every channel never stalls a lane. Both queues share one single-port RAM.
Dumps of one channel come from one lane in epoch order and pass through one
queue, so their records and update entries leave in epoch order.

Service Order
-------------

The datapath takes the next dump when it is idle and its update entry has been
taken. A partition is eligible when its queue is not empty and its record
output holds no record. If both are eligible, the partition whose turn it is
is served, and the turn then passes to the other partition. Within a
partition, dumps are served in arrival order. A dump of one partition
therefore waits behind at most one dump of the other partition for each dump
of its own partition ahead of it, plus the dump in progress. A partition whose
DMA queue does not take its record holds back only its own dumps.

Processing
----------

Fetching a dump takes four clocks (queue read, mailbox read, load and check).
The check repeats the generation and ownership test of the intake with the
values at that time. A dump that fails it is dropped and counted to its
partition, and no record or update entry is written for it.

A current dump runs the microprogram in the following table. ``acc`` is the
64-bit accumulator of the multiplier, and ``T0`` to ``T15`` are the 32-bit
temporaries. The arithmetic of each result is defined with the record words
in the Dump Records section.

====  ==============================  ==========================================
Step  Operation                       Result
====  ==============================  ==========================================
0-2   ``acc = Ip*Ip + Qp*Qp``         T0, T1: prompt power
3-5   ``acc = In*In + Qn*Qn``         T2, T3: noise tap power
6     CORDIC of ``(Ip, Qp)``          T4: phase, T5: raw prompt magnitude
7     CORDIC of ``(Ie, Qe)``          T12: raw early magnitude
8     CORDIC of ``(Il, Ql)``          T14: raw late magnitude
9-14  ``(raw * G) >> 35``             T5, T6, T7: prompt, early, late magnitude
15    ``T6 - T7``                     T8: early minus late
16    ``T6 + T7``                     T9: early plus late
17    ``T8 / T9`` with 16 fraction    T10: normalized early minus late
18    end                             record and update entry
====  ==============================  ==========================================

The execution units have the latencies below, counted from the clock in which
the step is issued to the clock in which its result is written.

================  =======  =====================================================
Unit              Clocks   Structure
================  =======  =====================================================
Multiplier        4        Signed 32 x 32, three pipeline stages
CORDIC            26       Vectoring, one iteration per clock, 24 iterations
Divider           34       Restoring shift-subtract, one quotient bit per clock
Add, subtract     1        32 bits, written at issue
================  =======  =====================================================

One dump takes 154 clocks from the start of one record to the start of the
next when the queues are backlogged (``make test-trk_burst``, large build, and
``make test-trk_burst_small``). The budget is 400 clocks per dump, which keeps
128 dumps within 0.52 ms.

Update Entries
--------------

An update entry is written for every dump that passes the check, in both loop
modes. ``update_chan_o`` names the channel, ``epoch`` and ``gen`` are copied
from the dump, and the entry applies at the start of epoch ``epoch + 2``. The
loop filters are not yet placed on the datapath, so every entry is null
(``is_null`` set, rates and jump zero) and the record's ``update_null`` flag is
set. The loop mode latched with the dump is carried into the record.

BOC Ambiguity Check
-------------------

The check compares very-early and very-late power with prompt power and, when
the channel sits on a side peak, puts a code jump of half a chip toward the main
peak into the update entry of the dump. The entry of dump k applies at the start
of epoch k + 2, so dump k + 1 was integrated before the correction and would
fail the check in the same way. The check is therefore skipped for dump k + 1
when the entry of dump k carries an ambiguity jump, and its averages and
counters restart from dump k + 2. The check is not built yet, and this rule is
part of its specification.

Reset
-----

Reset clears the occupancy flags, the holding registers, the queue pointers,
the record and update outputs and the drop counters. Dumps in the mailbox or in
flight are lost. Mailbox and queue RAM contents are not reset and are never
read before they are written.

Known Issues
------------

The following limits apply to this version.

* The loops, the BOC ambiguity check, FLL assist, the lock and C/N0 estimators
  and secondary-code sync are not built. Closed-loop update entries are null.
* The tap order is assumed to be very early, early, prompt, late, very late,
  data prompt and noise (index 0 to 6 of ``acc``).
* A stalled DMA queue of one partition leaves that partition's dumps in their
  mailbox entries, so a lane that carries a channel of that partition can
  stall on the channel's next dump of the same parity.
