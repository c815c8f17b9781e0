Dump Records
============

A dump record is written for every dump that the tracking processor accepts
and finds current. It is 128 bytes long and consists of 16 little-endian
64-bit words. Word ``w`` is carried in bits ``64*w+63 : 64*w`` of the
``data`` field of ``sn_record_t``, and word 0 is the first beat of the
record's burst. Reserved bits read as zero.

Record Layout
-------------

The words of a dump record are listed in the following table.

====  ===========  ==========================================================
Word  Name         Contents
====  ===========  ==========================================================
0     HEADER       Record type, channel, partition, flags, epoch
1     END          End sample index and measurement sequence number
2     COUNT        Sample count, measurement flag and code chip
3     TAP_VE       Very-early tap
4     TAP_E        Early tap
5     TAP_P        Prompt tap
6     TAP_L        Late tap
7     TAP_VL       Very-late tap
8     TAP_DP       Data prompt tap
9     TAP_N        Noise tap
10    CODE         Measurement code epoch and code fraction
11    CARRIER      Measurement carrier cycles and carrier fraction
12    PROMPT_PWR   Prompt power (open loop), loop rates (closed loop)
13    NOISE_PWR    Noise tap power (open loop), loop state (closed loop)
14    PHASE        Phase discriminator and prompt magnitude
15    DLL          Normalized early-minus-late discriminator and loop errors
====  ===========  ==========================================================

Header and Dump Fields
~~~~~~~~~~~~~~~~~~~~~~

Words 0 to 2 copy the dump as the lane produced it. Their fields are listed
in the following table.

====  =======  ==============  ============================================
Word  Bits     Field           Description
====  =======  ==============  ============================================
0     3:0      type            1 for a dump record
0     14:8     chan            Channel number
0     15       part            Owning partition, 0 for A and 1 for B
0     23:16    gen             Generation of the channel's allocation
0     25:24    lane            Lane that produced the dump
0     26       mode            Loop mode latched at the epoch start, 1 closed
0     27       saturated       An accumulator saturated in the epoch
0     28       deadline_miss   A job of the epoch finished after its deadline
0     29       overrun         A ring read of the epoch overran
0     30       update_null     The update entry written for the dump is null
0     31       sec_on          The lane wiped the secondary codes in the epoch
0     63:32    epoch           Epoch number of the dump
1     47:0     end_sample      Sample index that ends the epoch
1     63:48    meas_seq        Sequence number of the captured measurement
2     23:0     sample_count    Number of samples integrated
2     24       meas_valid      Words 10 and 11 hold a measurement capture
2     25       meas_no_phase   The capture lies in a slewed span and has no phases
2     51:32    code_chip       Captured code chip
====  =======  ==============  ============================================

Taps
~~~~

Words 3 to 9 carry the seven correlator taps in the tap order of the dump.
Bits 31:0 hold the in-phase accumulator and bits 63:32 the quadrature
accumulator, each sign-extended from 24 to 32 bits.

Measurement Capture
~~~~~~~~~~~~~~~~~~~

Word 10 holds the captured code epoch in bits 31:0 and the code fraction in
bits 63:32. Word 11 holds the captured carrier cycles in bits 31:0 and the
carrier fraction in bits 63:32. Both words copy the dump whether or not
``meas_valid`` is set.

A capture without phases has ``meas_no_phase`` set and ``code_chip`` all
ones. Word 10 then holds the number of measurement epochs that it stands for
in bits 31:0, and the rest of words 10 and 11 is zero (see the lane
specification, section Captures in a Slewed Span).

Discriminators
--------------

Words 12 to 15 are computed by the tracking processor from the taps with the
integer arithmetic below. In a record whose ``mode`` is closed loop, words 12
and 13 and bits 63:32 of word 15 carry loop results instead (section `Loop
Results`_). ``Ip`` and ``Qp`` are the prompt tap, ``Ie`` and
``Qe`` the early tap, ``Il`` and ``Ql`` the late tap, and ``In`` and ``Qn``
the noise tap, all as signed 24-bit integers. Every shift to the right is
arithmetic, so it rounds toward minus infinity.

Powers
~~~~~~

Word 12 is the prompt power ``Ip*Ip + Qp*Qp`` and word 13 the noise tap
power ``In*In + Qn*Qn``, both as exact 64-bit unsigned integers. Over a
window of dumps the prompt power is the wideband term of the
narrowband-wideband power ratio, and its narrowband term is formed from the
prompt tap in word 5. The noise tap power estimates the noise floor for the
same estimator.

Vectoring CORDIC
~~~~~~~~~~~~~~~~

The phase and the magnitudes come from a 24-iteration vectoring CORDIC on
32-bit two's complement values. For an input vector ``(X, Y)`` it computes:

1. ``x = X * 16`` and ``y = Y * 16``.
2. If ``x < 0``, then ``x = -x``, ``y = -y`` and ``z = 2^31``. Otherwise
   ``z = 0``.
3. For ``i`` from 0 to 23, with ``a(i) = round(atan(2^-i) * 2^32 / (2*pi))``
   and the shifts taken of the values before the step: if ``y >= 0``, then
   ``x = x + (y >> i)``, ``y = y - (x >> i)`` and ``z = z + a(i)``.
   Otherwise ``x = x - (y >> i)``, ``y = y + (x >> i)`` and
   ``z = z - a(i)``. ``z`` wraps modulo ``2^32``.
4. The angle is ``z`` and the raw magnitude is ``x``.

The table ``a(i)`` starts 536870912, 316933406, 167458907 and ends at 81 for
``i = 23``. The magnitude is corrected for the CORDIC gain by
``M = (x * G) >> 35``, with the 64-bit product and
``G = round(2^31 / K) = 1304065748``, where ``K`` is the product of
``sqrt(1 + 2^(-2i))`` for ``i`` from 0 to 23. For a zero vector the angle is
the sum of the table, which is not a meaningful phase.

Word 14 holds in bits 31:0 the angle of ``(Ip, Qp)``, which is
``atan2(Qp, Ip)`` as a signed binary angle with one turn equal to ``2^32``,
and in bits 63:32 the corrected prompt magnitude ``M`` of ``(Ip, Qp)``.

Normalized Early Minus Late
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The corrected magnitudes ``E`` of ``(Ie, Qe)`` and ``L`` of ``(Il, Ql)`` give
``d = E - L`` and ``s = E + L`` as 32-bit integers. Word 15 holds in bits
31:0 the discriminator ``D`` as a signed fixed-point number with 16
fractional bits. It is ``0`` when ``s = 0``. Otherwise, with ``|d|`` the
magnitude of ``d``, it is ``2^31 - 1`` when ``(|d| * 2^16) >> 31`` is not less
than ``s``, and ``floor(|d| * 2^16 / s)`` in all other cases, negated when
``d`` and ``s`` differ in sign. Bits 63:32 are zero in open loop.

Loop Results
------------

A closed-loop record carries the results of the loop steps of the tracking
processor section, as given in the following table. Words 14 and 15 bits 31:0
are as in open loop. The fields of steps 6 to 11 are zero when code lock was
lost in step 5, and the rates are then zero because the update entry is null.

====  =======  ==============  ================================================
Word  Bits     Field           Description
====  =======  ==============  ================================================
12    31:0     carr_rate       Carrier rate of the update entry
12    63:32    code_rate       Code rate of the update entry
13    31:0     snr             SNR of step 4, 16 fraction bits
13    40:32    jump            Jump of the update entry, sixteenths of a chip
13    48       phase_lock      Phase lock of step 3
13    49       code_lock       Code lock after step 5
13    50       pll             The prompt was unambiguous (``pure`` of step 7)
13    51       fll             ``fll`` is 1, the state continued in step 1 and
                               ``phase_lock`` is 0, so ``fa = fe16`` in step 9
13    52       sec_sync        Secondary sync after step 6
13    53       init            The loop state was initialized in step 1
13    54       boc_skip        The BOC check was skipped by the hold-off
13    61:55    sec_index       Secondary index j of the dump (step 6)
13    62       sec_set         The update entry asks the lane for the switch
15    47:32    e16             Carrier phase error of step 7
15    63:48    fe16            FLL error of step 8
====  =======  ==============  ================================================

Bits not named are zero.

Snapshot Records
================

A capture record is written into the snapshot ring of the partition that asked for the capture,
one for each capture, after the sample blocks of the capture have reached memory. The sample
words themselves are in the capture's buffer (DMA engine section, Snapshot capture), so an
acquisition job can name ``buffer`` as its ``snapshot_addr`` and ``8 * words`` as its
``snapshot_beats``. The fields of a capture record are listed in the following table. Words 5 to
15 and bits not named are zero.

====  =======  ==============  ==============================================================
Word  Bits     Field           Description
====  =======  ==============  ==============================================================
0     3:0      type            4 for a capture record
0     15       part            Partition that asked for the capture, 0 for A and 1 for B
0     17:16    band            Band index
0     24       truncated       The ring had overwritten a word, so the capture stopped there
0     63:48    seq             Capture sequence number, ``CAPTURE_STATUS`` bits 31:16
1     47:0     sample          Sample index of the first captured sample (128 times the word)
2     39:0     buffer          Byte address of the buffer
3     19:0     words           Ring words stored in the buffer, from 0 to ``length``
4     24:0     blanked         Blank flags set over the stored words, one per group of four
                               samples
====  =======  ==============  ==============================================================

The samples use the ring's 2-bit format, as the sample path section gives it. A truncated
capture stores the words before the overwritten one. A capture record that is dropped because the
snapshot ring is full, halted or not active is counted in the ring's drop count, and
``CAPTURE_STATUS`` and ``CAPTURE_COUNT`` still describe the capture.

Peak Records
============

A peak record is written for every acquisition job that ends, whether it found peaks or not. It
has the size and word order of a dump record and goes to the partition's peak ring. Reserved
bits read as zero.

The fields of a peak record are listed in the following table.

====  =======  ================  ==============================================================
Word  Bits     Field             Description
====  =======  ================  ==============================================================
0     3:0      type              3 for a peak record
0     15       part              Partition of the job
0     31:16    tag               Tag of the job
0     34:32    status            0 done, 1 read error, 2 snapshot too short, 3 code read error
0     35       saturated         A coherent sum of the signal spectrum saturated
0     38:36    peaks             Number of peaks reported in words 3 to 6
0     39       clipped           A product was clipped before an inverse transform
0     43:40    log2_points       Transform size of the job
1     55:0     noise             Sum of the unshifted cell powers of the job (acquisition section)
2     31:0     cells             Doppler bins searched times 2^n
2     41:32    bins              Doppler bins searched
2     47:44    exponent_fwd      Frame exponent of the last signal block
2     51:48    exponent_inv      Frame exponent of the last inverse transform
2     56:52    product_shift     Product shift P
3-6   31:0     value             Noncoherent value V of the peak
3-6   45:32    delay             Code delay in transform points
3-6   63:48    doppler           Doppler offset D of the peak's bin, signed
====  =======  ================  ==============================================================

Words 3 to 6 hold the entries of the job's peak list in descending order of value, and only
those whose value is at least the job's threshold. The other words of 3 to 6 are zero. A record
with a status other than 0 reports no peaks and a noise sum of 0.
