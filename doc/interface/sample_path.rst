Sample Path
===========

Each band has an ingress stage (``sn_fe``), an interference stage that requantizes to 2 bits
(``sn_im``) and a sample ring (``sn_ring``). One time base counts core clocks, and ``sn_meas``
derives measurement epochs, PPS and time-mark stamps from it. Every sample carries a 48-bit sample
index, so an epoch, a time mark and a ring read all name samples by the same number.

R is the number of clocks per sample of the band (4 at 24.552 Msps, 2 at 49.104 Msps), D is the
ring depth in words of the band (``2**RING_WORDS_LOG2[b]``, 1024 at R = 4 and 2048 at R = 2), and
"cycle c" is the clock cycle in which the tick counter reads c. Values in formulas are integers,
``>>`` and ``<<`` are shifts, ``>>>`` is an arithmetic (flooring) right shift of a signed value,
and ``clamp(x, lo, hi)`` limits x to the closed range.

Time Base
---------

The tick counter is 64 bits wide. It reads 0 in the first cycle after reset ends and increases by
one every clock, so the tick of a cycle is the number of clock edges since reset ended. It is
output by ``sn_fe`` as ``tick_o``. The ring frame position of a cycle is its tick modulo 8.

A band sample is accepted in every cycle in which its strobe is high and the block is out of
reset. Samples that arrive in reset are dropped. The first accepted sample after reset has index 0,
and every accepted sample has the index of the previous one plus one, modulo ``2**48``. The tick
of a sample is the tick of the cycle in which it is on the port. A sample in cycle c appears on
the ``sn_fe`` stream output in cycle c + 1 with its index.

Strobe Cadence Check
~~~~~~~~~~~~~~~~~~~~

Once started, a band's strobe must be high exactly every R clocks. The check starts (is armed)
with the first accepted sample after reset or after a ``cadence_clear`` command. Let p be the tick
of the most recent accepted sample. While armed, the check detects an error in cycle c when:

* a sample is on the port and c - p < R (an extra strobe), or
* no sample is on the port and c - p = R (a missing strobe).

A late sample (c - p > R) has already been flagged as missing in cycle p + R and raises nothing
more. Every accepted sample becomes the new p, so the check follows the strobe again after an
error. An error sets the sticky ``cadence_error`` status bit at the end of cycle c. When the bit
goes from 0 to 1, ``cadence_error`` is pulsed for one cycle in the events of the partition that
the lock page names as the band's control owner (``band_owner[b]``), in cycle c + 1. A
``cadence_clear`` command in cycle c clears the bit and disarms the check at the end of the cycle,
and an error detected in the same cycle is discarded. A sample accepted in that cycle arms the
check again. Samples are accepted and indexed whether or not the cadence holds.

Histograms
~~~~~~~~~~

Each band keeps a 16-bin histogram of I and one of Q. A 4-bit component value v (two's
complement, -8 to 7) falls in bin v + 8, which is the code with its most significant bit
inverted. The window length is L = ``2**N`` samples with N = clamp(``hist_window_log2``, 4, 23).

A window ends with every sample whose index n satisfies n mod L = L - 1. The counts of all
samples accepted since the previous window end, reset or ``hist_restart`` command, including
sample n, are then published to ``hist_i`` and ``hist_q``, ``hist_seq`` is incremented modulo
``2**16`` and the counts start again from zero. When sample n is on the port in cycle c, the
published histogram and ``hist_seq`` change together in cycle c + 2. They are held until the next
window end, and both partitions can read them. Without a restart or a change of N, every
published histogram of a component sums to L.

A ``hist_restart`` command in cycle c clears the counts at the end of cycle c, and a sample that
would have been counted in that cycle (a sample on the port in cycle c - 1) is neither counted nor
published. The first publication after a restart therefore holds fewer than L samples. A change of
``hist_window_log2`` takes effect with the next sample, and the window then ends at the next index
that is L - 1 modulo the new L.

Gain Control
~~~~~~~~~~~~

Every band returns an 8-bit gain word G to its front end on ``gain_o``. A larger gain word means
larger samples. The front end applies the gain word as an amplitude scale of ``2**((G - 128) /
32)``, so 128 is unity gain and 32 steps make a factor of two. The testbench front end scales its
real-valued sample x to a = x * ``2**((G - 128) / 32)`` and outputs the code
clamp(floor(a), -8, 7) on I and on Q, so code v stands for the level v + 1/2. The gain word that
it applies to a sample is the one on ``gain_o`` in the cycle before the sample is on the port.

G is 128 in reset and in the first cycle after it, and ``agc_gain_manual`` resets to 0. While
``agc_enable`` is 0, G follows ``agc_gain_manual`` with one cycle of delay.
While ``agc_enable`` is 1, the loop updates G once per histogram window. At the window that ends
with sample e it computes, from that window's published histograms:

* O = hist_i[0] + hist_i[1] + hist_i[14] + hist_i[15] + hist_q[0] + hist_q[1] + hist_q[14] +
  hist_q[15], the outer-bin occupancy (levels of magnitude 6.5 and 7.5);
* F = O << (15 - N) when N <= 15, and F = O >> (N - 15) when N > 15, the occupancy as a
  fraction of the 2L components in units of ``2**-16`` (65,536 when every component is outer);
* E = F - ``agc_target``, a signed error;
* S = E >>> ``agc_shift``;
* G' = clamp(G - S, 0, 255), where G is the gain word in effect when the window ends.

No step overflows, because every intermediate value is held at full width. G' is driven on
``gain_o`` from the end of the cycle in which sample e + 4 (the sample with index 3 modulo L) is on
the port, so the front end applies it to samples e + 5 onward. Too much outer-bin occupancy lowers
the gain. The histograms count samples at the port, ahead of the blanker, so the loop never sees a
blanked sample, and a pulse counts at its own level. Clearing ``agc_enable`` discards an update that has not yet been applied. The loop starts
from the present gain word when ``agc_enable`` is set.

Interference Stages
-------------------

``sn_im`` passes every band sample through a pulse blanker, two adaptive complex notch filters and
a 2-bit requantizer, in that order. The blanker and each notch can be switched off, and the
requantizer always runs. A stage that is off still delays samples by its full latency, so switching
a stage never reorders, drops or repeats a sample. A stage uses the settings of the cycle in which a
sample enters it, and the stage latencies are given in the following table.

==============  =======================================================================
Stage           A sample that enters in cycle c leaves
==============  =======================================================================
Blanker         in cycle c' + 2, where c' is the cycle in which sample n + 7 enters
Notch 0 and 1   in cycle c + 3 each
Requantizer     in cycle c + 1
==============  =======================================================================

Sample n therefore leaves ``sn_im`` nine cycles after sample n + 7 arrives from ``sn_fe``, which
is ten cycles after sample n + 7 is on the band port. Between the stages a component is a signed
value in sixteenths of a code step (``sn_im_value_t``, 10 bits), so code v enters as 16v + 8, the
level v + 1/2. The requantizer takes the code clamp(y >>> 4, -8, 7) of each component y, which
gives back v when both notches are off.

Pulse Blanker
~~~~~~~~~~~~~

A sample is hot when m(i) + m(q) >= ``blank_threshold`` of the cycle in which it arrives, where m
is the magnitude of the requantizer below (0 to 7 per component, so the sum is 0 to 14). Because the gain loop holds the
noise at its outer-bin target, the code threshold sits at a fixed ratio above the noise.

The blanker holds seven samples, so sample n leaves when sample n + 7 arrives, and samples 0 to 6
after reset leave once samples 7 to 13 arrive. Let P = ``blank_pre`` (0 to 7) and A =
``blank_post`` (0 to 255), both in samples, and let g(n) be the guard count, 0 after reset. With
``blank_enable`` set when sample n + 7 arrives:

* sample n is blanked when any of the samples n to n + P is hot or g(n) > 0;
* g(n + 1) = A when sample n is hot, g(n) - 1 when g(n) > 0, and 0 otherwise.

With ``blank_enable`` clear, no sample is blanked and g(n + 1) = 0. A burst from sample a to
sample b is therefore blanked from a - P to b + A. A blanked sample leaves with its blank flag set
and both components 0, and ``blank_count`` counts blanked samples modulo ``2**32``, each in the
cycle in which it leaves the blanker. Note that the part of a pulse below the threshold and more
than P samples ahead of it is not blanked, and it reaches the notches.

Notch Filters
~~~~~~~~~~~~~

Each notch is a single-pole complex IIR notch H(z) = (1 - z0 z^-1) / (1 - r z0 z^-1) with
z0 = e^(j 2 pi F / 2**20) and r = 1 - 2^-k. F is the 20-bit frequency word in cycles per sample
(two's complement, so words from ``2**19`` are negative frequencies), and k = ``radius`` + 2. The
notch keeps a complex pole state s (two 20-bit signed components, 0 after reset) and, for a sample
with index n and input x, computes the following in integers:

* the table angle p = ((F + 1024) >> 11) mod 512 and the coefficient C = round(1023 cos(2 pi p /
  512)), S = round(1023 sin(2 pi p / 512)), which ``sn_im_sine_pkg`` holds as a quarter-wave table;
* the rotated state w = ((C s.re - S s.im) >>> 10, (C s.im + S s.re) >>> 10);
* the output y = clamp(x - (w >>> k), -512, 511) per component;
* the new state s = clamp(x + w - (w >>> k), -2**19, 2**19 - 1) per component;
* the gradient sign g(n) = sign(y.re w.im - y.im w.re), or 0 for a blanked sample.

The frequency word adapts by a sign-LMS rule on the phase of the notch zero. F(n), the word that
sample n uses, follows F(n + 1) = F(n) - g(n - 3) * ``2**step`` modulo ``2**20``, with g(m) = 0 for
m < 0 after reset. The ``step`` used here is the setting of the cycle before sample n enters,
because it is registered. The gradient is taken three samples late because the recursion closes in two
clocks (the state written in the third cycle of a sample is rotated in the second cycle of the
next), and at two clocks per sample on E5 the sign of sample n is known only when sample n + 3
enters. The pole recursion therefore needs samples at least two cycles apart. Samples closer
together (a cadence error) give notch outputs that are not specified.

While ``freeze`` is set, F(n + 1) = F(n) and the filter runs. While ``enable`` is clear, F is
loaded with ``start`` in every cycle, and a sample that passes gives y = x, s = 0 and g(n) = 0.
Software therefore writes ``start`` with ``enable`` clear and sets ``enable`` afterwards. A notch
enabled before the first sample after reset starts from s = 0 and F = ``start``.

``notch_freq`` shows F after the most recent sample, from the cycle after the sample entered.
``notch_converged`` is judged over windows of 1,024 samples that end with every index n = 1023
modulo 1024. At such a window end it is set when the sum of g over the window lies in [-64, 64]
and the notch was on for the whole window, and cleared otherwise. A sample that passes while the
notch is off clears it. Whether a window is whole depends on its own samples alone, so the first
window after reset is judged, and so is a window that follows one that ended with the notch off. It shows the judgement from cycle c + 5 for a window end sample that
entered in cycle c. Note that the indication is also set on noise alone, where the signs cancel.

Convergence
~~~~~~~~~~~

The bounds below hold for one CW jammer of at least the noise power per sample, a ``step`` of 5 to
7, a ``radius`` of 0 to 4 and no pulses. They apply from 8,192 samples after the jammer appears with
``start`` within 0.1 cycles per sample of it, or after a step of the jammer of up to 0.1 cycles per
sample. They are given in the following table.

=================================================  ===========================================
Quantity                                           Bound
=================================================  ===========================================
Distance of F from the jammer, every sample        8,192 words (0.0078 of the sample rate)
RMS distance of F from the jammer                  2,048 words
Prompt-to-noise loss of a tracked channel          1 dB against the jammer-free input
=================================================  ===========================================

The prompt-to-noise power is the sum of the prompt powers over the sum of the noise tap powers of
the channel's dumps. The loss bound applies to a jammer of 10 dB above the noise power, inside the
main lobe of the channel's signal, with notch 0 on and the requantizer threshold fixed.

Requantizer
~~~~~~~~~~~

Each component value v (4-bit two's complement) is reduced to a sign and a magnitude bit of
``sn_q2_sample_t``. The sign bit is 1 when v < 0. The magnitude m is v for v >= 0 and -1 - v for
v < 0 (0 to 7, the integer part of the level's magnitude), and the magnitude bit is 1 when m >= T,
where T is the threshold (0 to 7) in effect for that sample. The 2-bit sample then stands for
(sign ? -1 : +1) * (mag ? 3 : 1), and it leaves with the same index and its blank flag.

T is 2 in reset and in the first cycle after it, and ``rq_threshold`` resets to 0. While
``rq_adaptive`` is 0, T follows ``rq_threshold`` with one cycle of delay.
While ``rq_adaptive`` is 1, T adapts to the magnitude statistics once per window of L = ``2**W``
samples, W = clamp(``rq_window_log2``, 4, 23). A window ends with every sample whose index n
satisfies n mod L = L - 1. Each sample has a weight in units of ``2**-16`` of a magnitude bit. A
sample that is not blanked weighs ``2**16`` times the number of its magnitude bits set (I and Q
together, 0 to 2). A blanked sample weighs 2 * ``rq_target``, with the ``rq_target`` of the cycle
in which it enters the requantizer, which is the weight of a sample exactly at the target. C is
the sum of the weights of all samples since the previous window end or reset, including sample n.
The sum runs whatever the mode. At the window that ends with sample e:

* F = C >> (W + 1), the fraction of magnitude bits set in units of ``2**-16``;
* d = +1 when F > ``rq_target`` + 4096, d = -1 when F + 4096 < ``rq_target``, and d = 0
  otherwise;
* T' = clamp(T + d, 1, 7).

T' is used for samples e + 5 onward, and samples up to e + 4 (the sample with index 3 modulo L)
use T. The threshold field of ``FE_STATUS`` shows T' from the cycle in which sample e + 4 leaves
the requantizer. The dead band of 4096 (one sixteenth) keeps the threshold from stepping on small
changes of the statistics.

Blanked samples hold the threshold. A window in which every sample is blanked gives F =
``rq_target`` and d = 0, provided ``rq_target`` did not change during it. In a window with a
blanked share b, the blanked samples pull F towards the target, so the threshold adapts on the
other samples with a dead band of 4096 / (1 - b). Without blanked samples, F equals the count of
magnitude bits scaled to ``2**-16`` of the 2L components.

Sample Ring
-----------

Each band has a ring of D words of 128 two-bit samples. Word w holds the samples with index 128w
to 128w + 127 and is stored in row w mod D. Sample k of a word is at data bits 4k + 3 to 4k in the
``sn_q2_sample_t`` order (``i_sign`` in bit 4k + 3, ``q_mag`` in bit 4k). Blank flag j of a word
covers samples 4j to 4j + 3 and is set when any of them carried a blank flag. The D - 1 readable
words (see below) hold 5.33 ms at either rate.

Writes and Write Index
~~~~~~~~~~~~~~~~~~~~~~

Samples are written in groups of eight, aligned to indexes that are multiples of 8. A group is
complete in the cycle after its last sample arrives on the ``sn_im`` stream and is written in the
next writer slot. The write index (``write_index_o``, 48 bits) is 128 times the number of words
whose 128 samples are all written. When sample 128w + 134, the seventh after the last sample of
word w, is on the band port in cycle c, the last group of word w is written in the first cycle
x >= c + 11 whose frame position is 4, and the write index reads 128(w + 1) from cycle x + 1. The
delay from the port cycle of sample 128w + 134 to the write index is therefore 12 to 19 cycles. The write index is published to the schedulers and in ``ring_write_index`` of the
band status.

Read Slots
~~~~~~~~~~

The ring's single-port SRAM runs a fixed frame of 8 cycles, and every access has its own slot.
All rings are in phase. The slots are given in the following table.

==============  ==========================================================
Frame position  Owner
==============  ==========================================================
0 to 3          Lane read port 0 to 3 (the small build uses slot 0 only)
4               Writer
5               Snapshot read port
6               Host read port (register window)
7               Unused
==============  ==========================================================

A read port presents ``sn_ring_rd_req_t`` with ``valid`` and a word index, and must hold both
until the response for that word. The request is taken in the first cycle s of the port's slot in
which ``valid`` is high. The response ``sn_ring_rd_rsp_t`` is valid for exactly cycle s + 2 and
echoes the word index. Each port gets one word per frame, so a lane that keeps a request waiting
reads 16 samples per clock, and no port ever waits on another.

Let W be the write index in words (``write_index_o`` / 128) in cycle s. The response flags are
computed from W and the requested word w as follows:

* ``error`` = 1 when w >= W (the word is not yet fully written);
* ``overrun`` = 1 when w < W and W - w >= D (the word has been or is being overwritten);
* otherwise both are 0 and ``data`` and ``blank`` hold the word.

Only the D - 1 words from W - D + 1 to W - 1 are readable, because the row of word W may already
hold part of it. When either flag is set, ``data`` and ``blank`` are zero.

Measurement Epochs
------------------

A measurement epoch is a tick T on a programmed schedule together with the sample index of each
band that corresponds to it. The sample of band b that corresponds to a tick T is the first
sample whose tick is at or after T. It is computed in a given cycle from the most recent sample
accepted before that cycle, with index q and tick t, as n = q + ((T - t + R - 1) >>> log2(R))
modulo ``2**48``, with T - t taken as a signed value. While the band's cadence holds, this is the
sample ceil((T - t0) / R), where t0 is the tick of sample 0 (0 when T <= t0). A band that has not
accepted a sample before that cycle reports index 0.

While ``meas_enable`` is 0, ``epoch_o.valid`` is 0 from the next cycle on and the schedule is
loaded with T0 = ``meas_tick``. While it is 1, epoch k (k = 0, 1, ...) has tick Tk, and
Tk+1 = Tk + I, where I = max(``meas_interval``, 32768). Epoch k is computed in cycle Tk - 19,
from the samples accepted up to cycle Tk - 20 and with I read in the cycle before, which gives
Tk+1 = Tk + I. It is published in cycle Tk - 16 and then held until epoch k + 1 replaces it, with
``valid`` = 1, ``seq`` = k modulo ``2**16``, ``tick`` = Tk and ``sample[b]`` for every band.
Because a sample takes at least 4 cycles to reach the ring and a lane trails the writer by at most
two job periods, every lane sees epoch k before and while it reads the sample of the epoch. The
minimum interval of 32768 ticks (334 us) keeps an epoch published for longer than that trail.

``meas_tick`` must be at least 32 ticks ahead of the tick counter when ``meas_enable`` is set, and
it must be written at least two cycles before, because the schedule is loaded with the
``meas_tick`` of the previous cycle. An
epoch whose computation cycle has already passed is computed at once and published three cycles
later, with the same tick. The schedule is loaded only while ``meas_enable`` is 0, so the enable
must be 0 when reset ends (``sn_reg`` resets it to 0).

PPS
---

While ``pps_enable`` is 0, ``pps_o`` is low from the next cycle on and the schedule is loaded with
P0 = ``pps_tick``. While it is 1, pulse j rises at tick Pj, and Pj+1 = Pj + max(``pps_period``, 1),
with the period read in cycle Pj - 2 and the width Wj = ``pps_width`` read in cycle Pj - 1. ``pps_o`` is high in every
cycle whose tick lies in [Pj, Pj + Wj) for some j, so a width of 0 gives no pulse and a width of at
least the period keeps the output high. ``pps_o`` is driven by a flop. The PPS settings belong to
the partition named by ``pps_owner`` on the lock page. ``pps_tick`` must be at least 32 ticks ahead
when ``pps_enable`` is set, and a rising tick that has already passed is taken at once. The schedule
is loaded with the ``pps_tick`` of the previous cycle, so ``pps_tick`` must be written at least two
cycles before ``pps_enable`` is set. Like the epoch schedule, the PPS schedule is loaded only while
``pps_enable`` is 0.

Time Marks
----------

``time_mark_i`` passes through a two-flop synchronizer. An edge is stamped with tick c, the first
cycle at whose end the input is sampled at its new level, because the capture subtracts the two
cycles of the synchronizer. An input that changes less than a setup time before a clock edge may
be stamped one tick later. The stamp names, for every band, the first sample whose tick is at or
after c, by the rule of the measurement epochs, computed in cycle c + 2 from the samples accepted
up to cycle c + 1. Edges with c >= 1 are reported, so a level present at reset release is not
reported as an edge.

Each reported edge produces a ``sn_time_mark_t``. ``rising`` is 1 for a rising edge, ``tick`` is
c, and ``seq`` counts every reported edge modulo ``2**16`` from 0 after reset, whether or not it was
recorded, so a lost stamp leaves a gap in ``seq``. Both edges are reported, and edges as close as
one clock apart each produce a stamp.

Stamps leave on ``stamp_o`` through a queue of four, each valid for one cycle and at least 18
cycles after the previous one. The ``time_mark`` event of each partition p whose
``mark_enable_i[p]`` is set is raised in the same cycle. A stamp of an edge stamped c leaves in
cycle c + 5 when the queue is empty and the previous stamp left in cycle c - 13 or earlier.
Otherwise it joins the queue, and the head of the queue leaves 18 cycles after the previous stamp.
A stamp that finds the queue full is lost, and ``mark_lost_o`` counts the lost stamps modulo
``2**16`` from 0 after reset. The spacing of 18 cycles is the time that the DMA engine needs to
stage a time-mark record behind another record, so the DMA engine takes every stamp into a queue
with a free slot.

Edges at least 18 cycles apart are never lost. A burst of up to five edges is never lost either,
provided that no further edge comes before the queue has drained. The time-mark registers hold the
last stamp, and the DMA engine writes a time-mark record for every partition that enables it.

Resets
------

The core reset clears every control flop of the sample path. In reset no sample is accepted, no ring
read is taken or answered, ``gain_o`` is 128, ``pps_o`` is low and no epoch or time mark is
output. After reset the tick counter and sample indexes start from 0, the ring's write index is 0
so every read returns the error flag until data is written, the thresholds and gain words take
their reset values, and all sticky status is clear. A read request in the first cycle after reset
is taken in its first slot. The RAM contents are not cleared and never read as valid data before
they are written again.

A partition's soft reset does not affect the sample path. Bands, rings, epochs, PPS and time-mark
capture keep running, and the settings in the partition's registers are handled by ``sn_reg``.

Settings and Status
-------------------

The band settings ``sn_fe_cfg_t`` and commands ``sn_fe_cmd_t`` are written by the band's control
owner. Their fields are listed in the following table.

=====================  =====  ==============================================================
Field                  Bits   Meaning
=====================  =====  ==============================================================
``hist_window_log2``   5      Histogram and AGC window, ``2**N`` samples, N clamped to 4..23
``agc_enable``         1      1 runs the gain loop, 0 drives ``agc_gain_manual``
``agc_target``         16     Outer-bin occupancy target in units of ``2**-16``
``agc_shift``          4      Loop gain, right shift of the occupancy error
``agc_gain_manual``    8      Gain word while the loop is off
``cadence_clear``      1      Command, clears the cadence error and rearms the check
``hist_restart``       1      Command, clears the accumulating histogram counts
=====================  =====  ==============================================================

The band status ``sn_fe_status_t`` can be read by both partitions. Its fields are listed in the
following table.

=================  =========  ===========================================================
Field              Bits       Meaning
=================  =========  ===========================================================
``started``        1          At least one sample accepted since reset
``cadence_error``  1          Sticky strobe cadence error
``gain``           8          Gain word on ``gain_o``
``sample_index``   48         Number of samples accepted since reset (index of the next)
``hist_seq``       16         Number of histogram publications, modulo ``2**16``
``hist_i``         16 x 24    Published I histogram, bin k in element k
``hist_q``         16 x 24    Published Q histogram
=================  =========  ===========================================================

The interference settings ``sn_im_cfg_t`` and status ``sn_im_status_t`` are listed in the following
table. Every field resets to 0, which switches the blanker and both notches off.

=======================  =====  ==============================================================
Field                    Bits   Meaning
=======================  =====  ==============================================================
``rq_adaptive``          1      1 adapts the threshold, 0 uses ``rq_threshold``
``rq_threshold``         3      Threshold while not adaptive (setting), threshold T (status)
``rq_target``            16     Target fraction of magnitude bits set, units of ``2**-16``
``rq_window_log2``       5      Adaptation window, ``2**W`` samples, W clamped to 4..23
``blank_enable``         1      1 runs the pulse blanker
``blank_threshold``      4      Hot sample threshold on m(i) + m(q)
``blank_pre``            3      Guard before a hot sample, in samples
``blank_post``           8      Guard after a hot sample, in samples
``notch[n].enable``      1      1 runs notch n, 0 passes samples and loads ``start``
``notch[n].freeze``      1      1 holds the frequency word of notch n
``notch[n].radius``      3      Pole radius r = 1 - 2^-(``radius`` + 2)
``notch[n].step``        4      Sign-LMS step, ``2**step`` frequency word units
``notch[n].start``       20     Frequency word loaded while notch n is off
``ring_write_index``     48     Write index of the band's ring (status)
``blank_count``          32     Blanked samples modulo ``2**32`` (status)
``notch_freq[n]``        20     Frequency word F of notch n (status)
``notch_converged[n]``   1      Convergence indication of notch n (status)
=======================  =====  ==============================================================

The measurement settings ``sn_meas_cfg_t`` are written by the partition named by ``meas_owner``
on the lock page, except the PPS fields, which belong to ``pps_owner``. Their fields are listed in
the following table.

==================  =====  ==================================================================
Field               Bits   Meaning
==================  =====  ==================================================================
``meas_enable``     1      Runs the epoch schedule, 0 holds it at ``meas_tick``
``meas_tick``       64     Tick of epoch 0
``meas_interval``   32     Ticks between epochs, at least 32768 is used
``pps_enable``      1      Runs the PPS schedule, 0 holds the output low
``pps_tick``        64     Tick of the first rising edge
``pps_period``      32     Ticks between rising edges, at least 1 is used
``pps_width``       32     High time in ticks
==================  =====  ==================================================================

Unit Ports
----------

``sn_fe`` covers all bands, and one ``sn_im`` and one ``sn_ring`` are placed per band (``sn_ring``
takes the band index as parameter ``BAND``). NB is the number of bands and NL the number of
lanes. Clock and reset (``clk_i``, ``rst_ni``) are common to all and omitted below. The ports of
``sn_fe`` are listed in the following table.

===================  ===  ===========================  ==========================================
Port                 Dir  Type or width                Description
===================  ===  ===========================  ==========================================
``band_valid_i``     in   NB                           Sample strobe per band
``band_sample_i``    in   NB x ``sn_raw_sample_t``     Sample per band
``gain_o``           out  NB x 8                       Gain word per band
``cfg_i``            in   NB x ``sn_fe_cfg_t``         Band settings
``cmd_i``            in   NB x ``sn_fe_cmd_t``         Band commands, one-cycle pulses
``band_owner_i``     in   NB                           ``band_owner`` of the lock page
``status_o``         out  NB x ``sn_fe_status_t``      Band status
``events_o``         out  2 x ``sn_events_t``          Events per partition (``cadence_error``)
``stream_o``         out  NB x ``sn_fe_stream_t``      Indexed samples to ``sn_im``
``tick_o``           out  64                           Tick counter
``last_tick_o``      out  NB x 64                      Tick of the most recent sample per band
``last_index_o``     out  NB x 48                      Index of the most recent sample per band
===================  ===  ===========================  ==========================================

The ports of ``sn_im`` are listed in the following table.

=======================  ===  ====================  =========================================
Port                     Dir  Type or width         Description
=======================  ===  ====================  =========================================
``stream_i``             in   ``sn_fe_stream_t``    Indexed samples from ``sn_fe``
``cfg_i``                in   ``sn_im_cfg_t``       Blanker, notch and requantizer settings
``ring_write_index_i``   in   48                    Ring write index, passed to the status
``status_o``             out  ``sn_im_status_t``    Blanker, notch and requantizer status
``stream_o``             out  ``sn_im_stream_t``    2-bit samples and blank flags to the ring
=======================  ===  ====================  =========================================

The ports of ``sn_ring`` are listed in the following table.

==================  ===  ===============================  ======================================
Port                Dir  Type or width                    Description
==================  ===  ===============================  ======================================
``stream_i``        in   ``sn_im_stream_t``               2-bit samples from ``sn_im``
``lane_req_i``      in   NL x ``sn_ring_rd_req_t``        Lane read requests
``lane_rsp_o``      out  NL x ``sn_ring_rd_rsp_t``        Lane read responses
``snap_req_i``      in   ``sn_ring_rd_req_t``             Snapshot read request
``snap_rsp_o``      out  ``sn_ring_rd_rsp_t``             Snapshot read response
``host_req_i``      in   ``sn_ring_rd_req_t``             Host read request (register window)
``host_rsp_o``      out  ``sn_ring_rd_rsp_t``             Host read response
``write_index_o``   out  48                               Write index in samples
==================  ===  ===============================  ======================================

The ports of ``sn_meas`` are listed in the following table.

====================  ===  ===========================  ========================================
Port                  Dir  Type or width                Description
====================  ===  ===========================  ========================================
``tick_i``            in   64                           Tick counter from ``sn_fe``
``band_started_i``    in   NB                           Band has accepted a sample
``band_tick_i``       in   NB x 64                      Tick of the most recent sample per band
``band_index_i``      in   NB x 48                      Index of the most recent sample per band
``cfg_i``             in   ``sn_meas_cfg_t``            Epoch and PPS settings
``mark_enable_i``     in   2                            Time-mark records enabled, per partition
``time_mark_i``       in   1                            Time-mark input, asynchronous
``epoch_o``           out  ``sn_meas_epoch_t``          Current measurement epoch, to the lanes
``pps_o``             out  1                            PPS output
``stamp_o``           out  ``sn_time_mark_t``           Queued stamps, to registers and DMA
``mark_lost_o``       out  16                           Stamps lost to a full queue
``events_o``          out  2 x ``sn_events_t``          Events per partition (``time_mark``)
====================  ===  ===========================  ========================================

The events fields that these units do not drive are zero.
