Acquisition Engine
==================

The acquisition engine (``sn_acq``) searches a sample snapshot in host memory for one code over
a grid of code delays and Doppler bins. Each partition has its own job queue. A job first
transforms the code replica and the signal blocks into spectra (the prologue). Each Doppler bin
then shifts the signal spectrum, multiplies it by the conjugate code spectrum and transforms the
product back. The results are summed coherently and noncoherently. Four peaks and a noise sum
are kept for the whole job and written to the partition's peak ring as one peak record. One
radix-2^2 single-path delay feedback FFT does every transform, one point per clock, for sizes
from 1,024 to 16,384 points.

Ports
-----

The ports of ``sn_acq`` are listed in the following table. Index p is the partition (0 for A,
1 for B). All ports are synchronous to ``clk_i``.

==========================  =====  ==============================  ==========================================
Port                        Dir    Type                            Description
==========================  =====  ==============================  ==========================================
``rst_ni``                  in     1                               Core reset, synchronized, active low
``lock_i``                  in     ``sn_lock_cfg_t``               Lock page, of which ``acq_weight`` is read
``soft_reset_i[p]``         in     1                               Soft reset of partition p in progress
``job_valid_i[p]``          in     1                               Job submission, one clock
``job_i[p]``                in     ``sn_acq_job_t``                Job of the submission
``job_accept_o[p]``         out    1                               Job queued, one clock after submission
``job_refuse_o[p]``         out    1                               Job refused, one clock after submission
``refuse_code_o[p]``        out    ``sn_acq_refuse_e``             Reason of the last refusal
``status_o[p]``             out    ``sn_acq_part_status_t``        Queue count, activity and counters
``rd_req_o``                out    ``sn_acq_rd_req_t``             Snapshot read burst, held until ready
``rd_ready_i``              in     1                               Burst taken when valid and ready
``rd_rsp_i``                in     ``sn_acq_rd_rsp_t``             Read beats, always accepted
``code_req_o``              out    ``sn_cs_acq_req_t``             Code SRAM acquisition slot request
``code_rsp_i``              in     ``sn_cs_acq_rsp_t``             Code SRAM acquisition slot response
``peak_o[p]``               out    ``sn_record_t``                 Peak record of partition p
``peak_ready_i[p]``         in     1                               Record taken when valid and ready
``done_o[p]``               out    1                               One clock, the clock after a record is taken
``bin_done_o[p]``           out    1                               One clock when a Doppler bin of p ends
``soft_reset_idle_o[p]``    out    1                               Nothing of partition p left in the engine
==========================  =====  ==============================  ==========================================

The types are defined in ``sn_acq_pkg`` (``rtl/acq/sn_acq_pkg.sv``) and ``sn_cs_pkg``. A peak
record is offered with ``cls`` set to ``CLASS_PEAK``, ``part`` set to p and ``chan`` and ``gen``
zero. It is held with a stable payload until ready, as for the tracking processor's dump records.

Jobs
----

A job carries the fields in the following table. Rates are unsigned fractions of 2^32 unless a
sign is given.

==================  =====  ===================================================================
Field               Bits   Meaning
==================  =====  ===================================================================
tag                 16     Copied into the peak record
snapshot_addr       40     Byte address of the first snapshot beat, bits 2:0 ignored
snapshot_beats      24     Length of the snapshot in 64-bit beats
code_pilot          1      0 data code SRAM, 1 pilot code SRAM
code_addr           13     First code SRAM word of the code
code_length         14     Code length in chips
signal              2      Replica: 0 BPSK, 1 BOC(1,1), 2 CBOC data, 3 CBOC pilot
log2_points         4      Transform size n, 2^n points
carrier_rate        32     Carrier removed, cycles per input sample
resample_rate       32     Transform points per input sample
code_rate           32     Code chips per transform point
doppler_first       14     Doppler offset of the first bin in transform bins, signed
doppler_step        8      Doppler step between bins in transform bins
doppler_bins        10     Number of Doppler bins
coherent            5      Coherent blocks C
noncoherent         5      Noncoherent groups M
threshold           32     Smallest noncoherent value reported as a peak
==================  =====  ===================================================================

A submission is answered one clock later with ``job_accept_o`` or ``job_refuse_o``. A job is
refused with the first code of the following table that applies, and a refused job changes
nothing.

========  =============  =====================================================================
Code      Name           Condition
========  =============  =====================================================================
1         FULL           the partition already holds 4 jobs, queued or in service
2         SIZE           n is below 10 or above 14
3         BLOCKS         C or M is 0 or above 16, or M x 2^n exceeds 16,384
4         RATE           resample_rate is below 2^24, or code_rate is above 2^31
5         BINS           doppler_bins or code_length is 0
6         REGION         the code words ``code_addr`` to ``code_addr + ceil(code_length / 64)
                         - 1`` do not all lie in the partition's region of the code SRAM named
                         by ``code_pilot``
========  =============  =====================================================================

The regions are those of the code unit (code section): partition A owns the words below the lock
page's split of that SRAM (``code_split_data`` or ``code_split_pilot``), and partition B owns the
words from the split to ``CODE_WORDS - 1``. The split is read in the clock of the submission. A
split that moves later does not recall queued jobs, and their code reads are checked again when
they are served (Code Reads).

Software fills the job fields through the ``ACQ_*`` registers of its partition page, and a write
to ``ACQ_SUBMIT`` offers the job (registers section, Acquisition jobs). The answer and the refusal
code can be read in ``ACQ_STATUS``.

A snapshot is captured by the DMA engine into a buffer in the partition's memory window, with
its ring words in order (DMA engine section, Snapshot capture). The job reads it in place, with
the buffer address as ``snapshot_addr`` and 8 beats per captured word as ``snapshot_beats``, and
the read engine checks every burst against that window. The engine reads only memory codes. An
LFSR code is searched by loading its chips into the partition's code SRAM region first, one chip
per bit as for a memory code channel.

Service
-------

Jobs of one partition are served in submission order. The two partitions share the engine by
weighted deficit round robin, counted in Doppler bins. A bin of a job costs M x 2^n / 1,024
units. When a partition's turn starts, 16 x w units are added to its deficit, where w is its
``acq_weight`` on the lock page and a weight of 0 counts as 1. The partition is then served bin
by bin while its deficit covers the next bin, and each bin is charged when it starts. The turn
passes to the other partition when the deficit runs short and the other partition has a job.
Otherwise the turn continues and the quantum is added again. A partition without jobs has its
deficit cleared. When both queues hold jobs of equal bin cost, the bins served to A and B
(``n_A`` and ``n_B``) satisfy ``|n_A x w_B - n_B x w_A| <= 16 x w_A x w_B / cost + w_A + w_B``
at every bin.

The spectra in the engine belong to one job. A job's prologue therefore runs when the job is
first served and again after the other partition has been served. Progress through the bins
and the peak list of each partition's current job are kept across turns.

Arithmetic
----------

Every value below is an integer. A right shift is arithmetic, so it rounds toward minus
infinity, and ``round(x >> s)`` means ``(x + 2^(s-1)) >> s`` for s above 0 and x for s = 0.

Resampling
~~~~~~~~~~

Snapshot sample k is held in bits ``4(k mod 16) + 3`` to ``4(k mod 16)`` of beat ``k / 16``
in the ``sn_q2_sample_t`` order, and its components take the values -3, -1, 1 and 3. The
carrier phase of sample k is ``phi = k x carrier_rate mod 2^32``, and ``a = phi >> 28`` selects
``c = T[a]`` and ``s = T[(a + 12) mod 16]`` from the table ``T = 8, 7, 6, 3, 0, -3, -6, -7,
-8, -7, -6, -3, 0, 3, 6, 7``. The mixed sample is ``(I c + Q s) + j (Q c - I s)``. A 32-bit
accumulator starts at 0 and adds ``resample_rate`` for every sample. The mixed samples are
summed, and a sample whose addition carries out of the accumulator ends a point, so point m is
the sum of the samples between the carries of point m - 1 and point m. Point ``b x 2^n + i`` is
point i of signal block b, and block b belongs to group ``b / C``.

Code Replica
~~~~~~~~~~~~

Replica point i has the code phase ``i x code_rate``, with chip ``(i x code_rate >> 32) mod
code_length`` and fraction f, the low 32 bits. The chip value x is +1 for a code bit of 0 and
-1 for a bit of 1, where chip k is bit ``k mod 64`` of code word ``code_addr + k / 64``. With
``b1 = 19`` for f below 2^31 and -19 otherwise, and ``b6 = 6`` when ``(12 f) >> 32`` is even and
-6 otherwise, the replica is ``256 x x`` times 25 (BPSK), 25 with the sign of ``b1`` (BOC(1,1)),
``b1 + b6`` (CBOC data) or ``b1 - b6`` (CBOC pilot). Its imaginary part is 0.

Transform
~~~~~~~~~

Each transform takes a frame of 2^n points with 16-bit components and a frame scale L, which
promises that every input component is below 2^L in magnitude. L is 13 for the replica,
``39 - bitlength(resample_rate)`` for signal blocks and the product scale below for inverse
transforms. The transform is the radix-2^2 decimation-in-frequency recursion below, with radix-2
stages numbered 1 to n in processing order.

1. If n is odd, stage 1 is a radix-2 stage. For t below N/2 (N = 2^n) it forms
   ``u(t) = x(t) + x(t + N/2)`` and ``v(t) = (x(t) - x(t + N/2)) W(t)``, and the two halves of
   size N/2 are transformed in turn by the radix-2^2 steps, u first.
2. A radix-2^2 step on a block of size M forms, for t below M/2, the sums ``s(t) = x(t) +
   x(t + M/2)`` and differences ``d(t) = x(t) - x(t + M/2)``. In each of s and d, taken as
   halves ``k1`` = 0 and 1, the upper quarter is multiplied by -j when ``k1`` is 1, and the
   quarters are combined into ``y0 = low + high`` and ``y1 = low - high``. Each result
   ``y_k2`` is multiplied by ``W(t (k1 + 2 k2))`` for t below M/4, and the four results are
   transformed in the order (k1, k2) = (0, 0), (0, 1), (1, 0), (1, 1). A block of size 1 is
   output as it is.
3. Every butterfly of stage k is scaled when ``k + L > 14``. A scaled butterfly output is
   ``(a + b + 1) >> 1`` per component, and an unscaled one is ``a + b``.
4. ``W(e)`` for a block of size M is ``cos(theta) - j sin(theta)`` with ``theta = 2 pi e / M``,
   each coefficient rounded half away from zero to a multiple of 2^-14. Multiplication by W is
   exact, then each component is rounded as ``round(p >> 14)``.
5. The inverse transform uses +j in place of -j and ``cos(theta) + j sin(theta)``.

The output leaves in emission order, where output p holds frequency (or time) index
``bitreverse_n(p)``. The number of scaled stages is the frame exponent, ``n - min(n, 14 - L)``,
and the output is the exact transform divided by 2 to that power, apart from rounding. The
scaling rule is decided per frame from L, not from the data measured in each stage, because
the pipeline streams the whole frame through every stage at once. The rule is chosen so that
magnitudes stay below 2^15 at every stage, and no stage saturates.

Spectra
~~~~~~~

The code spectrum C(k) is the replica's transform. The signal spectrum of group g is
``S_g(k) = sat(sum over the C blocks of the group)``, saturated to 16 bits after each addition.
A saturation sets the record's ``saturated`` flag. The signal bit count ``B_S`` is the bit length
of the largest component magnitude of every ``S_g``, and ``B_C`` is the same for C. With
``B = B_S + B_C``, the product shift is ``P = max(0, B - 16)`` and the product scale is
``min(14, B + 1)``.

Doppler Bins
~~~~~~~~~~~~

Bin i has the offset ``D = doppler_first + i x doppler_step`` transform bins, which is
``D x rate / 2^n`` above the carrier removed, where rate is the transform point rate. For every
group g the inverse transform is taken of ``clip(round(S_g((k + D) mod 2^n) x conj(C(k)) >> P))``
for k = 0 to 2^n - 1, where clip limits each component to ``+-(2^14 - 1)``. A clipped product
sets the record's ``clipped`` flag. Inverse output p is delay ``bitreverse_n(p)`` in transform
points, the offset of the replica that matches the snapshot start. Its noncoherent value is
``V = sum over g of ((re^2 + im^2) >> 4)``.

Peaks and Noise
~~~~~~~~~~~~~~~

The peak list holds the four largest values V of the job with their delay and bin. Values are
visited bin by bin and within a bin in emission order, and a value enters the list only when it
is larger than the entry it displaces, so the earlier of two equal values is kept. No cell is
excluded for its neighbours, so the four entries can be adjacent cells (in delay, in bin or
both) of one correlation peak. A second signal in the same grid is found by another job, for
example with another code or Doppler range.

The noise sum is the 56-bit sum of ``re^2 + im^2`` over every inverse output of every group and
bin of the job, without the shift by 4. The mean value of V over the job's cells is therefore
close to ``noise / (16 x bins x 2^n)``, and a peak-to-mean ratio is ``16 x V x bins x 2^n /
noise``. The noise sum keeps the bits that the shift drops because a sum of shifted values would
be biased low against the peaks by about half a unit of V per group, which is 3% of a noise cell
of 16 units. The noise sum of a job is below 2^55.

Snapshot Reads
--------------

The engine reads the snapshot from ``snapshot_addr`` onward in bursts of up to 8 beats that
never cross a 4 KB page and never pass ``snapshot_beats``. It has a 16-beat buffer and issues a
burst only when the buffer has room for it and for every beat still owed, so a returned beat is
always taken. A burst is issued with ``part`` set to the job's partition. Reading stops when the
last signal point has been formed, and the beats still owed are taken and dropped.

A beat with ``error`` set ends the prologue. The job then writes a peak record with status 1.
A snapshot that ends before the last point has been formed gives status 2. A record with a
status other than 0 reports no peaks and a noise sum of 0. When a read error and a code error
are seen in the same clock, the status is 1.

Code Reads
----------

The replica reads the code SRAM through the acquisition slot of ``sn_cs``, whose reads are accepted
as the code section states (Code SRAM Frame), at most one in a frame of ``F = NUM_LANES + 2``
clocks. It holds two words: the word of its chip and the word that follows it in the code. Word
``(code_length - 1) / 64`` is followed by word 0, and a code of one word is read once. The replica
requests the first word when the job starts and then the following word whenever it holds fewer
than two and no read is presented or owed. Every word but the last word of the code lasts at least
128 points, because ``code_rate`` is at most 2^31, and a read is answered at most F + 2 clocks
after it is presented. So after the first word of a job, a point can wait for a word only at the
wrap of the code, for word 0, when the last word of the code lasts fewer than F + 4 points, and
then for at most F + 2 clocks. The replica may read one word that the job does not reach.

A request is held with an unchanged payload until ``ready`` in every state of the engine, also
when its job is abandoned, and ``rdata`` is taken when ``rvalid`` is set. The answer to a read of
an abandoned or finished job is taken and dropped. The engine neither reports the partition idle
nor starts a job while a read is presented or its answer is owed, so a word of one job cannot
enter the next. The request carries the job's partition, so ``sn_cs`` answers with ``error`` for
a word outside the SRAM or outside the partition's region at the time of the read. Such a word
ends the prologue when the replica's chip reaches it, and the job then writes a peak record with
status 3. An error answer for a word that the chip does not reach is dropped. An error arises
only when the split moved after the job was accepted, because the submission check refuses every
other case.

Timing
------

The figures in the following table hold for a job of C blocks, M groups, B bins and 2^n points
served without a switch of partition. R is the number of snapshot samples read, which is
``C x M x 2^n x 2^32 / resample_rate`` rounded up.

==================================  ===============================================================
Quantity                            Limit in clocks
==================================  ===============================================================
Doppler bin within a turn           ``M x 2^n + 4``
Job from submission to record       ``2^n + 8 (2^n x code_rate / 2^38 + 2) + R + 64 + B (M x 2^n
                                    + 4) + 2 (2^n + 64) + 32``
==================================  ===============================================================

``make test-acq_e1`` measured 16,385 clocks per bin (limit 16,388) and 426,023 clocks for a job
of 16,384 points and 17 bins (limit 426,700). ``make test-acq_share`` measured a largest
imbalance of 48 against the sharing limit of 52 for weights 3 and 1 and a bin cost of 1.

Memories
--------

The engine's arrays are listed in the following table. Every array of more than 64 points is a
set of SG13G2 single-port macros behind ``sn_ram_sp``, two points to a 64-bit word.

=============================  ===============  ==============================================
Array                          Size             Macros
=============================  ===============  ==============================================
FFT delay lines, 64 and more   16,320 points    2048x64 (3), 1024x64, 512x64, 256x64 (2),
                                                64x64 (2)
FFT delay lines, below 64      63 points        flops
Signal spectra                 16,384 points    2048x64 (4)
Code spectrum                  16,384 points    2048x64 (4)
Noncoherent sums               16,384 cells     2048x64 (4)
=============================  ===============  ==============================================

With 32 bits per point or cell the arrays hold about 2.1 Mbit. A delay line reads one word and
writes one word every two points, so each single-port macro sees one access per clock.

Soft Reset
----------

While ``soft_reset_i[p]`` is high, partition p's submissions are ignored and its queue is
emptied. The engine samples the soft reset once, so from the next clock on the partition's
deficit and peak list are cleared and a job of p in service is abandoned. A peak record of p can
still be taken in the first clock of the soft reset. The engine stops the snapshot reads, takes
the owed beats, lets the transform drain and writes no record for the abandoned job.
``soft_reset_idle_o[p]`` is high when no job of p is queued or in service.

The DMA engine delivers every beat owed to the engine on ``rd_rsp_i``, whatever the state of the
partition (DMA engine section, Soft reset), and the engine counts each one down and drops it.
This holds for the beats of a burst in flight when the soft reset starts, for a request that the
engine holds on ``rd_req_o`` when it starts, which the DMA engine takes and refuses, and for a
request refused because of the soft reset. Their error beats end no prologue and write no
record. The abandoned job leaves service only when no beat is owed and the transform has
drained.

With n and M those of the job of p in service when the soft reset starts, the drain bound is
``D = M x 2^n + 2^(n+1) + 64`` clocks, and D is 64 when no job of p is in service.
``soft_reset_idle_o[p]`` rises at most D clocks after the first clock of the soft reset, or in
the second clock after the last owed beat if that is later. A code read that is presented or
owed when the soft reset starts is answered, and no longer holds the engine, at most F + 7
clocks after the first clock of the soft reset, where F is the frame of the code SRAM slots
(code unit section, Code SRAM Frame). This wait runs alongside the drain and lies within the
64 clocks of D for both builds. The other partition's jobs are not disturbed, apart from the
wait for the owed beats and the drain.

Core reset empties both queues. No port accepts a transfer while ``rst_ni`` is low.
