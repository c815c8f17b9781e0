Correlator Lane
===============

A correlator lane (``sn_lane``) correlates one 16-sample block per clock for one channel at a
time. A job restores a channel's context, reads up to 2,048 of its band's samples from the ring,
and writes the context back. For every sample the lane forms a carrier phase, wipes off the
carrier, and multiplies the result by the replicas of seven taps: very-early (VE), early (E),
prompt (P), late (L) and very-late (VL) on the pilot code, a data prompt (D) and a noise tap (N).
The products of a block are summed and added to saturating accumulators. When the code reaches a
dump boundary the lane emits a dump for the tracking processor and ends the job after that
block, so the next job of the channel starts exactly on the boundary sample.

The lane holds three contexts. The active context drives the correlator, the next context is
restored while the active job runs, and the retiring context is written back while the next job
is already correlating.

In the formulas below, values are integers, ``>>`` is a shift, ``mod`` gives a result in
``[0, m)``, and ``floor`` rounds towards minus infinity. A phase in "units" is a fixed-point value
with 32 fraction bits (cycles or chips times ``2**32``). Sample indexes are the band's 48-bit
sample indexes.

Ports
-----

The lane takes its lane index as the parameter ``LANE``. Its ports are listed in the following
table. NB is the number of bands of the build.

=======================  =====  ==========================  ===============================================
Port                     Dir    Type or width               Description
=======================  =====  ==========================  ===============================================
``clk_i``                in     1                           Core clock
``rst_ni``               in     1                           Reset, active low, asynchronous assertion
``tick_i``               in     64                          Tick counter of the time base
``job_i``                in     ``sn_job_t``                Job header from the scheduler
``job_ready_o``          out    1                           Job header accepted when valid and ready
``beat_i``               in     ``sn_ctx_beat_t``           Restore beats from the context store
``beat_ready_o``         out    1                           Restore beat accepted when valid and ready
``wb_o``                 out    ``sn_wb_t``                 Write-back header
``wb_ready_i``           in     1                           Write-back header accepted
``wb_beat_o``            out    ``sn_ctx_beat_t``           Write-back beats (``BEAT_LANE``, index 0 to 4)
``wb_beat_ready_i``      in     1                           Write-back beat accepted
``dump_o``               out    ``sn_dump_t``               Dump to the tracking processor
``dump_ready_i``         in     1                           Dump accepted
``ring_req_o``           out    NB x ``sn_ring_rd_req_t``   Ring read request per band
``ring_rsp_i``           in     NB x ``sn_ring_rd_rsp_t``   Ring read response per band
``meas_epoch_i``         in     ``sn_meas_epoch_t``         Current measurement epoch
``cs_req_o``             out    ``sn_cs_lane_req_t``        Advance, restore copy and start to the code engine
``cs_rsp_i``             in     ``sn_cs_lane_rsp_t``        Code windows, readiness and saved beats
=======================  =====  ==========================  ===============================================

Every valid/ready pair follows the usual rule: a transfer takes place in a clock in which both are
high, and valid with its payload is held until then. ``job_ready_o`` is high while the lane holds
no restored job that is waiting to start and the code engine holds no next context, so the
scheduler can issue the next job as soon as the previous one has started. The write-back header
is sent before its first beat, and the five beats follow in index order with ``last`` set on beat
4. Beats 3 and 4 carry the code engine's saved state unchanged.

Configuration Words
-------------------

Channel configuration words 0 to 15 belong to the lane. They are read at every restore, so a
change takes effect at the next job. The tap offsets must not change while the channel is
started. Word 6 of a running channel is changed through a command (channel section,
Configuration Writes), so a new dump interval applies from the first sample of the command's
epoch. The words are listed in the following table.

====  =======  ====================  ===========================================================
Word  Bits     Field                 Meaning
====  =======  ====================  ===========================================================
0     2:0      ``pilot_mod``         Modulation of the pilot taps (``sn_lane_mod_e``)
0     6:4      ``data_mod``          Modulation of the data tap (``sn_lane_mod_e``)
0     9:8      ``pilot_gen``         Code generator of the pilot taps
0     11:10    ``data_gen``          Code generator of the data tap
0     13:12    ``epoch_gen``         Code generator whose periods define epochs
0     16       ``sec_align``         A secondary-code edge is also a dump boundary
0     17       ``sec_wait``          Secondary codes held until the tracking processor switches them on
1     31:0     ``carr_rate``         Initial carrier rate, cycles per sample in units, signed
2     31:0     ``carr_phase``        Initial carrier phase, cycles in units
3     30:0     ``code_rate``         Initial code rate, chips per sample in units, bit 31 must be 0
4     31:0     ``code_phase``        Initial code fraction, chips in units
5     15:0     ``early_offset``      Offset e of the early and late taps, chips times ``2**16``
5     31:16    ``very_offset``       Offset v of the very-early and very-late taps, chips times ``2**16``
6     11:0     ``dump_periods``      Dump interval N in periods of the epoch generator (0 acts as 1)
7     19:0     ``noise_seed``        Start state of the noise sequence (0 acts as 1)
8-15  all      loop settings         Ignored by the lane, read by the tracking processor
====  =======  ====================  ===========================================================

Bits not named in the table are reserved and ignored. The modulation codes of ``sn_lane_mod_e``
are given in the following table.

====  ======================  ========================================================
Code  Name                    Replica
====  ======================  ========================================================
0     ``MOD_BPSK``            BPSK, the chip value
1     ``MOD_BOC11``           Sine-phased BOC(1,1)
2     ``MOD_CBOC_DATA``       CBOC with the BOC(6,1) term in phase (E1-B)
3     ``MOD_CBOC_PILOT``      CBOC with the BOC(6,1) term in antiphase (E1-C)
4     ``MOD_ALTBOC``          Eight-phase AltBOC sideband pair over generators 0 to 3
5-7   reserved                Treated as ``MOD_BPSK``
====  ======================  ========================================================

The code generators are numbered as in the code engine. Memory codes use generator 0 (data) and
generator 1 (pilot). With CM/CL interleave on, generator 0 carries CM and generator 1 carries CL,
so an L2C channel sets ``data_gen`` = 0, ``pilot_gen`` = 1 and ``epoch_gen`` = 0. An AltBOC channel
loads E5a-I, E5a-Q, E5b-I and E5b-Q into generators 0 to 3. Besides its own words the lane reads
two fields of the code engine's words for the epoch generator: its primary length and its
secondary code length. With ``MOD_ALTBOC`` the generator fields of that tap kind are not used.

Jobs and Blocks
---------------

A job for a channel begins at sample b, the ``start`` of its ``sn_job_t``. It covers the samples
``b <= s < x``, where x is the first of:

* b + 2048 (``JOB_MAX_SAMPLES``);
* the dump boundary sample d of the first dump boundary at or after b (section Epochs and Dumps);
* the first sample of a ring word that was answered with ``overrun`` or ``error``, or b when that
  word holds b.

The job's ``epoch`` names the epoch in progress (the ``next_epoch`` of the channel's previous
write-back) whether or not ``epoch_start`` is set. The command and update of an epoch-start job
are taken as those of its epoch e and of epoch e - 2, without a check of their epoch.

Blocks are aligned to the sample index: block k holds samples 16k to 16k + 15. A job processes
every block that holds one of its samples, and samples of a block that lie outside the job are
masked. Sample s of the job is integrated when it is not held (section Code Jumps) and its blank
flag is clear. Only integrated samples contribute to the accumulators and to the sample count.

Carrier NCO and Wipe-Off
------------------------

The carrier phase is 64 bits wide: whole cycles in bits 63:32 and the fraction in bits 31:0. The
carrier rate R_c is a signed 32-bit word, extended to 64 bits. The phase of sample s of a job is

  ``phi(s) = phi_b + (s - b) * R_c  mod 2**64``

where ``phi_b`` is the phase held in the context for sample b. At the end of a job the context
holds ``phi(x)``. A fresh context starts with ``phi`` = ``carr_phase`` (cycles 0) and ``R_c`` =
``carr_rate``.

The carrier table is indexed by the four most significant fraction bits, ``j = phi(s)[31:28]``.
It holds cosine and sine values of ``6 * cos(2*pi*(j + 0.5)/16)`` and ``6 * sin(...)``, rounded to
the nearest integer, as given in the following table.

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
j      0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
cos    6    5    3    1    -1   -3   -5   -6   -6   -5   -3   -1   1    3    5    6
sin    1    3    5    6    6    5    3    1    -1   -3   -5   -6   -6   -5   -3   -1
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

A 2-bit sample has components I = ``(i_sign ? -1 : 1) * (i_mag ? 3 : 1)`` and Q likewise. The
wiped-off sample is the sample multiplied by the conjugate carrier:

  ``u_I = I * cos[j] + Q * sin[j]``,  ``u_Q = Q * cos[j] - I * sin[j]``

A positive carrier rate therefore removes a positive frequency offset. A BPSK(10) main lobe of
AltBOC is tracked as a BPSK channel on one of the E5 codes, with the lobe's offset of -15.345 MHz
(E5a) or +15.345 MHz (E5b) added to the carrier rate. At 49.104 Msps this offset is exactly 5/16
cycle per sample.

Code NCO and Tap Phases
-----------------------

The code phase Psi of the prompt pilot tap is counted in chips with 32 fraction bits from the
first chip of the channel (chip index 0 is the first chip the code engine produces after a
start). The code rate R_p is an unsigned word in chips per sample and must be below ``2**31``
(0.5 chip per sample). The lane keeps bits 30:0 of every code rate it is given, from the
configuration, a command or an update. With CM/CL interleave the lane's chips are the combined
1.023 Mchip/s chips.

Let e and v be the tap offsets of word 5 and ``D0 = max(e, v) * 2**16``. A fresh context starts
with ``Psi = D0 + code_phase``, so the earliest tap begins in chip 0. Within a job,

  ``Psi(s) = Psi_b + (s - b) * R_p``

where ``Psi_b`` is the phase of the context for sample b after any code jump. The tap phases of
sample s are given in the following table.

====  ====================  =================
Tap   Phase                 Generator
====  ====================  =================
VE    ``Psi(s) - v*2**16``  ``pilot_gen``
E     ``Psi(s) - e*2**16``  ``pilot_gen``
P     ``Psi(s)``            ``pilot_gen``
L     ``Psi(s) + e*2**16``  ``pilot_gen``
VL    ``Psi(s) + v*2**16``  ``pilot_gen``
D     ``Psi(s)``            ``data_gen``
N     ``Psi(s)``            ``pilot_gen``
====  ====================  =================

For a tap phase Y, the chip index is ``i = floor(Y / 2**32)`` and the sub-chip phase is
``f = Y mod 2**32``. The chip value ``c_g(i)`` of generator g is +1 for a chip bit of 0, -1 for a
chip bit of 1, and 0 where the code engine marks the chip as a zero slot (CM/CL interleave) or
the generator is off. Chip bits are the engine's primary code XOR secondary code.

Replicas
--------

The replica of a tap is a complex integer ``r = r_I + j*r_Q``. It is formed from the tap's chip
values and two sub-chip indexes, ``h2 = f >> 31`` and ``h12 = (12 * f) >> 32`` (0 to 11), with
``s1 = (-1)**h2`` and ``s6 = (-1)**h12``. The real modulations have ``r_Q = 0`` and ``r_I`` as
given in the following table, where c is the chip value of the tap's generator.

===================  ==============================  =========================
Modulation           ``r_I``                         Levels
===================  ==============================  =========================
``MOD_BPSK``         ``c``                           -1, 0, 1
``MOD_BOC11``        ``c * s1``                      -1, 0, 1
``MOD_CBOC_DATA``    ``c * (19*s1 + 6*s6)``          -25, -13, 0, 13, 25
``MOD_CBOC_PILOT``   ``c * (19*s1 - 6*s6)``          -25, -13, 0, 13, 25
===================  ==============================  =========================

The CBOC weights 19 and 6 approximate P = sqrt(10/11) and Q = sqrt(1/11) of the E1 CBOC
composition (The MBOC Modulation, section E1 & CBOC) to within 0.2% in their ratio. The pilot
replica omits the minus sign of the E1-C term in that composition, so the pilot prompt of an E1
signal lies in antiphase to the data prompt. The BOC(1,1) and BOC(6,1) subcarriers are
sine-phased, positive in the first half period.

AltBOC
~~~~~~

AltBOC(15,10) places E5a and E5b on a 15.345 MHz subcarrier below and above the carrier, with a
chip of 10.23 MHz, so one chip holds 1.5 subcarrier periods (The MBOC Modulation, section E5
Band). The lane replicates the E5a and E5b components by their single-sideband subcarriers, which
take eight phases per subcarrier period. The segment of a tap phase is

  ``k = (h12 + 4 * (i mod 2)) mod 8``

so the subcarrier restarts every two chips at even chip indexes. The primary length must be even
and chip index 0 must start a subcarrier period. The sideband table holds
``C[k] = round(13 * cos(pi/8 + k*pi/4))`` and ``S[k] = round(13 * sin(pi/8 + k*pi/4))``, as
given in the following table.

=====  ===  ===  ===  ===  ===  ===  ===  ===
k      0    1    2    3    4    5    6    7
=====  ===  ===  ===  ===  ===  ===  ===  ===
C      12   5    -5   -12  -12  -5   5    12
S      5    12   12   5    -5   -12  -12  -5
=====  ===  ===  ===  ===  ===  ===  ===  ===

With a = ``c_0(i)`` (E5a-I), b = ``c_2(i)`` (E5b-I), p = ``c_1(i)`` (E5a-Q) and q = ``c_3(i)``
(E5b-Q), the E5a component is ``(a + j*p) * (C - j*S)`` and the E5b component
``(b + j*q) * (C + j*S)``. A pilot tap with ``MOD_ALTBOC`` takes the quadrature parts and a data
tap the in-phase parts, as given in the following table (levels -24, -10, 0, 10, 24).

==========  ================  ================
Tap kind    ``r_I``           ``r_Q``
==========  ================  ================
Pilot       ``(p - q) * S``   ``(p + q) * C``
Data        ``(a + b) * C``   ``(b - a) * S``
==========  ================  ================

The lane does not replicate the product terms of the constant-envelope AltBOC signal. They carry
about 15% of the power and appear as a fixed loss.

Noise Tap
~~~~~~~~~

The noise tap uses the prompt pilot replica multiplied by a sign n(s). The sign comes from a
20-bit sequence held in the context, with bits ``y`` and the recurrence
``y[t + 20] = y[t] XOR y[t + 3]`` (polynomial x^20 + x^3 + 1). The state holds ``y[t]`` to
``y[t + 19]`` with ``y[t]`` in bit 19, and one step shifts the state left and inserts the new bit
``y[t + 20]`` in bit 0. The sequence steps once for every sample of a job (integrated or not), and
the new bit of the step gives the sign of that sample, n(s) = -1 for a 1. A fresh context starts
with the state ``noise_seed``.

Correlation and Accumulators
----------------------------

The contribution of an integrated sample to tap t with replica r is the wiped-off sample times
the conjugate replica:

  ``z_I = u_I * r_I + u_Q * r_Q``,  ``z_Q = u_Q * r_I - u_I * r_Q``

The contributions of the integrated samples that one job takes from one block are summed for
each tap and component, and the sum is added to the accumulator once. A block split between two
jobs (by the 2,048-sample limit or a dump boundary) is therefore added in two parts. Accumulators
are ``ACC_W`` = 24 bits, signed. After each block's addition the value is limited to
``[-2**23, 2**23 - 1]``. When the unlimited value lies outside this range, the epoch's saturation
flag is set. The sample count
stops at ``2**24 - 1``. Accumulators, the saturation flag and the sample count carry across jobs in
the context and are cleared after each dump.

Epochs and Dumps
----------------

An epoch is the span of samples between two dump boundaries. Let L be the primary length of the
epoch generator in lane chips (twice the engine's length for generator 0 with CM/CL interleave)
and M its secondary code length. With CM/CL interleave the epoch generator must be generator 0
(CM), because the doubled CL length does not fit the chip counter. With ``i(s) = floor(Psi(s) / 2**32)``, sample s enters a new
period when

* ``Psi(s) mod 2**32 < R_p`` and ``i(s) mod L = 0``,
* s is not held, and
* s is not the first sample of its epoch that is not held.

The following events are then marked on sample s (the per-sample masks):

* a period wrap, on every sample that enters a new period;
* a secondary edge, on a period wrap that completes M periods of the secondary code, counted
  from the channel start (every period wrap when M is 0 or 1), or from the secondary index that
  section `Secondary Code Switch`_ places;
* a dump boundary, on a period wrap that completes N periods since the last dump boundary, or on
  a secondary edge when ``sec_align`` is set.

The period count starts at 0 with a fresh context, and a dump boundary restarts it. The three
marks can fall on any sample of a block and can all fall on the same block. At a dump boundary d,
the epoch ends before sample d and the next epoch begins with sample d. The job stops after the
block that holds d, and its write-back names d as the next start with ``next_epoch_start`` = 1.

The dump fields are given in the following table.

============================  =========================================================================
Field                         Value
============================  =========================================================================
``chan``, ``gen``, ``part``   From the job that ends the epoch
``lane``                      ``LANE``
``epoch``                     Number of the epoch that ended
``mode``                      Loop mode latched at the start of that epoch
``saturated``                 Any accumulator saturated in the epoch
``deadline_miss``             A job of the epoch ended while ``tick_i`` was above its ``deadline``
``overrun``                   1 only in the dump of an epoch cut short by a ring overrun or error
``sample_count``              Integrated samples of the epoch
``sec_on``                    ``sec_on`` of the channel at the start of that epoch
``end_sample``                d, the first sample of the next epoch (x of the job on overrun)
``acc[t]``                    Accumulator of tap t, I in bits 47:24 and Q in bits 23:0
``meas``                      Latest measurement capture since the previous dump, or all zero
============================  =========================================================================

The taps are ordered VE, E, P, L, VL, D, N as ``acc[0]`` to ``acc[6]``. Dumps of one lane are
emitted in the order of their epochs' ends. The lane waits while ``dump_ready_i`` is low.

Epoch Start
-----------

A job whose header has ``epoch_start`` set starts epoch e (its ``epoch``), and its restore ends
with the command for epoch e and the update entry of epoch e - 2. They are applied before the
first sample, in this order:

1. The mode of epoch e is the command's ``mode`` when the command is valid for epoch e and has
   ``set_mode``, and otherwise the mode of the previous epoch (open loop in a fresh context).
2. In closed loop, an update that is valid, not null and for epoch e - 2 sets the carrier rate,
   the code rate and the pending jump, and an update that also has ``sec_set`` switches the
   secondary codes on (section `Secondary Code Switch`_). In open loop the update is ignored, so
   at a switch from closed to open loop the host's NCO words win.
3. A command valid for epoch e sets the carrier rate, the code rate and the fraction bits 31:0 of
   the carrier phase where its ``set_`` bits say so, and the pending jump when ``jump`` is set.
   Its values replace those of the update.
4. A ``stop`` retires the job with no samples. The write-back has ``stopped`` = 1, ``next_start``
   = b, ``next_epoch_start`` = 1 and ``next_epoch`` = e.
5. A ``slew`` of N_s samples retires the job with no samples. The carrier phase advances by
   ``N_s * R_c`` (modulo ``2**64``, with the rate of step 3), the code state is unchanged, and the
   write-back has ``next_start`` = b + N_s, ``next_epoch_start`` = 1 and ``next_epoch`` = e. The
   context records that epoch e has yet to begin, together with the pending jump.
6. Otherwise the pending jump is applied and correlation starts.

The job that follows a slew begins epoch e whether or not its header has ``epoch_start`` set. It
skips steps 1 to 5, so a command or update delivered with it is ignored, and applies the pending
jump kept in the context.

A slew job counts as a job of epoch e for ``deadline_miss``. When it ends while ``tick_i`` is above
its ``deadline``, the context keeps the miss and the dump of epoch e carries it, even if every later
job of the epoch is on time. The dump that was in flight when the slew was commanded is not
affected.

Code Jumps
~~~~~~~~~~

A jump J is given in sixteenths of a chip and is clamped to the range -128 to 128. A forward jump (J > 0)
adds ``J * 2**28`` to ``Psi_b``, and the code engine is stepped ahead by the chips skipped. A
backward jump (J < 0) is a code hold of ``H = min(|J| * 2**28, 2047 * R_p)``: ``Psi_b`` is reduced by
H, and every sample with ``(s - b) * R_p < H`` is held. The limit keeps every held sample inside
the job. Held samples are not integrated and enter no period, while the code engine stays on its
chip. Neither kind of jump changes the period count, the secondary code position or the epoch
number.

Secondary Code Switch
---------------------

A channel whose configuration has ``sec_wait`` clear correlates with its secondary codes from the
start, and its context bit ``sec_on`` reads 1. With ``sec_wait`` set a fresh context has
``sec_on`` = 0, and the secondary codes are held until the tracking processor has synchronized
the pilot's secondary code. While they are held, the following applies:

* the chip value of every generator is its primary chip alone, with the secondary chip taken as 0
  (also for a generator whose secondary length is 0 or 1);
* no period wrap is marked as a secondary edge, so ``sec_align`` has no effect and an epoch lasts
  N periods;
* every generator's secondary index counts primary periods as in the code section, so it is
  defined but not used.

The update of epoch e - 2 that step 2 of section `Epoch Start`_ applies carries the secondary
index I (``sec_index``, 0 to 127) with ``sec_set``. Such an update sets ``sec_on`` and places the
secondary codes so that the prompt's first period of epoch e has index I. With ``i_e`` the chip
index of the prompt at the epoch's first sample before any jump (a multiple of the primary length
L), chip i of generator g from then on has the secondary index

  ``(I + floor((i - i_e) / L)) mod S_g``

where S_g is the secondary length of generator g, and the index is 0 when S_g is 0 or 1. The
taps that lie before ``i_e`` at the start of the epoch therefore see index ``(I - 1) mod S_g``.
The count of secondary edges restarts in the same way, so that the period that begins at the
epoch start has index ``I mod M``, M being the secondary length of the epoch generator, and
``sec_align`` marks dump boundaries from that epoch on. An update with ``sec_set`` on a channel
whose ``sec_on`` is already 1 places the codes again by the same rule. An update that the lane
does not apply (open loop at epoch e, a null update) changes nothing. A stop or slew in the same
epoch start does not cancel the switch, and the job that follows a slew keeps it.

The switch places every generator by the epoch generator's period, so on a channel that can
receive ``sec_set`` every generator with a secondary length above 1 must have the primary length
of the epoch generator, CM/CL interleave must be off, and every secondary length must divide the
tracking processor's ``sec_length``.

The restore of a job that switches takes eight clocks more, in which the index is reduced modulo
each secondary length. The lane context holds ``sec_on`` as the value 127 of its secondary edge
count (``sec_index`` of ``sn_lane_ctx_t``), which no secondary length reaches, because the
context has no free bit. The count is 127 while the codes are held, and a fresh context with
``sec_wait`` set starts with it.

Measurement Capture
-------------------

Let m be ``meas_epoch_i.sample[band]`` of the channel's band while ``meas_epoch_i.valid`` is set.
When ``b <= m < x`` for a job, the lane captures the phases of sample m into the context:

* ``seq`` = ``meas_epoch_i.seq``;
* ``code_epoch`` = ``floor(i / L)`` and ``code_chip`` = ``i mod L``, with ``i = floor(Psi(m) / 2**32)``;
* ``code_frac`` = ``Psi(m) mod 2**32``;
* ``carr_cycles`` = ``phi(m)[63:32]`` and ``carr_frac`` = ``phi(m)[31:0]``.

For a held sample m, the code values are those of the epoch start phase before the jump. The
capture is carried by the channel's next dump, in ``meas`` with ``valid`` = 1, and a later capture
before that dump replaces it.

A running channel makes exactly one capture for every epoch whose sample lies at or after its
start, in epoch order. An epoch whose sample a job correlates or holds is captured with phases as
above. An epoch whose sample lies in a slewed span is captured without phases, as described
below. The host can therefore account for every epoch of a channel, either by the capture in a
dump, by the count of a capture without phases, or as a gap in ``meas_seq`` where a later capture
before the same dump replaced it.

Captures in a Slewed Span
~~~~~~~~~~~~~~~~~~~~~~~~~

A slew of N_s samples at b leaves the samples b to b + N_s - 1 without a code or carrier phase.
No dump falls inside the span, so the latest epoch of the span replaces the earlier ones, and its
capture stands for all of them. It has the values given in the following table.

=============================================  =================================================================
Field                                          Value
=============================================  =================================================================
``valid``                                      1
``seq``                                        Sequence number of the latest epoch whose sample lies in the span
``code_chip``                                  ``0xFFFFF``, which no capture with phases can have
``code_epoch``                                 Number of epochs whose sample lies in the span, at least 1
``code_frac``, ``carr_cycles``, ``carr_frac``  0
=============================================  =================================================================

The slew job captures the epoch that is published when its restore ends, if its sample lies in
the span. The job that follows the slew captures the epochs published while the channel waited,
and its capture replaces that of the slew job. Both rely on the rule of the sample path that an
epoch stays published until every lane has read its sample, and they hold while the epoch
schedule runs without being reloaded. A capture with phases made later in the same epoch replaces
the capture without phases like any other capture.

Ring Reads and Overrun
----------------------

The lane reads the ring of the job's band (``sn_job_t.band``) one word at a time, in increasing
word order, from the word that holds b. It reads a job's first words while the previous job is
still correlating, and it can read up to two words past a dump boundary, which it discards. A response with ``overrun`` or ``error`` set ends the job
at that word. The write-back then has ``overrun`` = 1, ``stopped`` = 1, ``next_start`` = b,
``next_epoch_start`` = 0 and ``next_epoch`` = e. The lane emits a dump of the current epoch with
``overrun`` = 1 and the samples integrated before that word, and the channel must be started
again. A start in a fresh context is the only defined
way to resume.

Write-Back
----------

Every job writes back, including jobs that retire with no samples. A job that ends at a dump
boundary offers its write-back header only after its dump has been taken, so that the channel's
``busy`` bit, which clears with the write-back, overlaps the tracking processor's ``trk_busy``,
which starts at the take. The header fields are given in the following table.

======================  ================================================================
Field                   Value
======================  ================================================================
``chan``, ``gen``       From the job
``lane``                ``LANE``
``next_start``          x for a correlating job, b + N_s after a slew, b after a stop
``next_epoch_start``    1 when the job ended at a dump boundary, after a slew or stop
``next_epoch``          e + 1 after a dump, otherwise the epoch in progress
``overrun``             Ring overrun or error in the job
``stopped``             Stop command or overrun
======================  ================================================================

The lane's part of the context (beats 0 to 2) holds the NCOs, counters, accumulators, noise state
and measurement capture in the layout of ``sn_lane_ctx_t`` in ``sn_lane_pkg``. Its contents are
defined after a job that ends normally. A context of all zeros with the configuration words is a
fresh context.

Reset
-----

The lane has only the core reset. While ``rst_ni`` is low the lane accepts no job or beat and
offers no dump, write-back, ring read, advance or start. ``job_ready_o`` rises one clock after
reset ends. Jobs, restores, dumps and write-backs in flight when reset is asserted are lost,
and every channel must be started again from a fresh context.

Throughput
----------

A lane correlates one block per clock whenever a block of the active job is buffered. A job
reads each of its ring words in the lane's slot, one word per 8-clock frame, so a job of 2,048
samples that starts inside a word needs 17 frames (136 clocks). Between jobs the code engine
restarts on the new channel, which leaves the correlator idle for 6 clocks, while the next job's
words are already being read.

The figures below were measured by the ``lane_rate`` test (``make test``) with six channels at
24.552 Msps and 1.023 Mchip/s on two bands, dumps every code period, and no dump backpressure.

=====================================================  ========  ===========
Quantity                                               Measured  Target
=====================================================  ========  ===========
Samples per clock while a block is buffered            16.00     16
Clocks per job beyond its samples' 16 per clock, mean  8.13      at most 16
Same, largest for a job ending at 2,048 samples        12.0
Same, largest for a job ending at a dump boundary      11.25
=====================================================  ========  ===========

Jobs much shorter than 2,048 samples cost more, because the next job's restore and first ring
word no longer fit inside the running job. With every job ending at a dump boundary after about
500 samples (the ``lane_masks`` test, with epochs far shorter than the 1 ms minimum), the mean is
33.2 clocks per job.
