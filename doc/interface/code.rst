Code Unit
=========

The code unit (``sn_cs``) holds two code SRAMs and one code engine per lane. The data code SRAM
and the pilot code SRAM each hold ``CODE_WORDS`` words of 64 chips (6,144 in the large build and
3,072 in the small). Each code engine has four code generators. A generator produces one primary
code, either from a pair of linear feedback shift registers (LFSRs) or from a memory code in a code
SRAM, and combines it with its own secondary code. All four generators of a channel step on one chip
clock, which is the lane's code NCO. The engine presents a window of 16 chips per generator and moves
it forward by 0 to 8 chips per clock when the lane asks. The engine state of a channel is saved in
and restored from the channel context.

In this section a chip value is a logic bit. The lane maps it to a replica sign. ``P`` is the
primary code length of a generator, ``S`` its secondary code length, ``F = NUM_LANES + 2`` the code
SRAM frame length in clocks (6 in the large build, 3 in the small), and ``x[i]`` is bit i of x.

Configuration Words
-------------------

Channel configuration words 16 to 63 belong to the code unit. Generator g (0 to 3) uses the twelve
words ``16 + 12g`` to ``27 + 12g``. Its fields are listed in the following table, in which word
offsets are relative to the generator's first word. Bits not listed are reserved and must be 0.

======  =======  =============  ==============================================================
Offset  Bits     Field          Meaning
======  =======  =============  ==============================================================
0       1:0      mode           0 off, 1 LFSR pair, 2 memory code, 3 reserved
0       14:8     sec_length     secondary code length S, 0 to 100 (0 is taken as 1)
0       31       interleave     word 16 only: generators 0 and 1 form a CM/CL pair
1       19:0     period         primary code length P in chips
2       26:0     taps_a         feedback taps of register A (LFSR mode)
2       12:0     base           first code SRAM word of the code (memory mode)
3       26:0     start_a        start state of register A
4       26:0     taps_b         feedback taps of register B
5       26:0     start_b        start state of register B
6       19:0     restart_a      chip at which register A restarts, 0 for none
7       19:0     restart_b      chip at which register B restarts, 0 for none
8..11   31:0     sec_bits       secondary chip k is bit k mod 32 of word 8 + k / 32
======  =======  =============  ==============================================================

A generator in mode 0 produces chip 0 with no flags and ignores its other words. The engine reads
the words again at every job, so a change made while the channel runs takes effect at its next job
and continues from the saved state. A change of mode, length or restart position must therefore be
made while the channel is stopped, because a saved position at or beyond a new length has no defined
result.

LFSR Generators
---------------

Each generator has two 27-bit registers, A and B, in Galois form. In every chip step a register s
with taps t moves to ``s' = (s >> 1) ^ (s[0] ? t : 0)``, so the output bit ``s[0]`` leaves at the
low end and the feedback is added into every stage whose tap bit is set. An n-stage register uses
bits n - 1 to 0, has ``t[n-1]`` set and starts from a state with bits 26 to n clear. The primary chip
is ``A[0] ^ B[0]``. A single register (CM and CL) is obtained by setting ``taps_b`` and ``start_b``
to 0, which leaves B at 0.

A register of the signal documents with generator polynomial ``1 + x^k1 + ... + x^n`` has tap bit
``k - 1`` set for every term ``x^k`` with k of 1 or more. Its start state is the one whose first n
output chips equal the first n chips of the code. For GPS C/A, G1 has taps ``0x204`` and start
``0x007``, and the G2 start state sets the code (``0x03C`` for PRN 1 with taps ``0x3A6``).

Position c of a generator counts chips from 0 to P - 1 within the primary period. Both registers
are loaded with their start states at chip 0, and register A (B) is loaded again at chip
``restart_a`` (``restart_b``) when that field is not 0. Loading replaces the step into that chip,
so the chip at the restart position is the first output of the start state. A restart of 0 means
the register runs freely through the period. Every code of the signal documents restarts its
registers at most once within a period, so a restart position equals the short-cycle length (L5 XA
restarts at chip 8,190 of its 10,230-chip code).

The following table gives the settings for the shift-register codes of the rated signals. Code and
secondary lengths follow Advanced Global Navigation Satellite System Receiver Design, section 3
(Figure 3-10 and Table 3-4), and The MBOC Modulation, section on the E5 band.

=========================  =======  ===========  ==================  =========
Signal                     Stages   P            Restart             S
=========================  =======  ===========  ==================  =========
GPS L1 C/A                 10, 10   1,023        none                1
GPS L5 I / Q               13, 13   10,230       A at 8,190          10 / 20
GPS L2 CM (interleaved)    27       10,230       none                1
GPS L2 CL (interleaved)    27       767,250      none                1
Galileo E5a-I / E5a-Q      14, 14   10,230       none                20 / 100
Galileo E5b-I / E5b-Q      14, 14   10,230       none                4 / 100
=========================  =======  ===========  ==================  =========

Memory Codes
------------

Memory codes are read from the code SRAMs. Only generator 0 (from the data code SRAM) and generator
1 (from the pilot code SRAM) can run in memory mode. Chip k of a code with base word B is bit
``k mod 64`` of word ``B + k / 64``, so bit 0 of a word is its earliest chip. A code of P chips
takes ``ceil(P / 64)`` words. When P is not a multiple of 64 its last word holds ``P mod 64`` chips
in its low bits, and the remaining bits are ignored. The next period starts again at bit 0 of word
B. E1 codes of 4,092 chips take 64 words and E6 codes of 5,115 chips take 80 words (The MBOC
Modulation, sections on the E1 OS codes and the E6 band).

Each memory-code generator keeps up to four words. It requests the next word of its code in its
lane's slot (see Code SRAM Frame) while it holds fewer than four words and has no request
outstanding. The slot supplies 64 chips every F clocks, more than the 8 chips per clock that the
window can consume.

Secondary Codes
---------------

The secondary index of a generator counts primary periods from 0 to ``S - 1``. It starts at 0 and
advances at every chip 0 of the primary code, returning to 0 after ``S - 1``. Every chip of a primary
period is the primary chip XOR secondary chip ``sec_bits[index]``. With S of 0 or 1 the whole code is
XORed with ``sec_bits[0]``.

The lane can hold the secondary codes of a context and can place their indexes, with the request
fields in the following table. Both are taken with the ``start`` that makes the context active.

===============  =====  ===========================================================================
Field            Bits   Meaning
===============  =====  ===========================================================================
``sec_hold``     1      While this context is active every chip is the primary chip alone
``sec_load``     1      Each active generator g takes ``sec_index[g]`` in place of its restored index
``sec_index``    4 x 7  Index of generator g, below S (0 when S is 0 or 1)
===============  =====  ===========================================================================

A held context still counts its indexes, and its ``primary_start`` and ``secondary_start`` flags
are those of the serial model.

Chip Sequence
-------------

The chip sequence of a generator is defined by the following serial model, which the engine
reproduces exactly. State is (c, index, A, B), and mem(c) is chip c of the memory code.

.. code-block:: text

   chip(state)     = (LFSR ? A[0] ^ B[0] : mem(c)) ^ (sec_hold ? 0 : sec_bits[index])
   primary_start   = (c == 0)
   secondary_start = (c == 0) and (index == 0)

   step(state):
     A = galois(A, taps_a);  B = galois(B, taps_b);  c = c + 1
     if c == P:                          c = 0;  index = (index + 1 >= S) ? 0 : index + 1
     if c == 0:                          A = start_a;  B = start_b
     if restart_a != 0 and c == restart_a:  A = start_a
     if restart_b != 0 and c == restart_b:  B = start_b

A channel starts in the state (0, 0, ``start_a``, ``start_b``).

CM/CL Interleave
----------------

When ``interleave`` is set, generators 0 and 1 form the L2C pair. Generator 0 produces CM and
generator 1 produces CL, each with its own period and secondary code, and both must be in LFSR mode
while generators 2 and 3 are off. The lane's chip clock then counts combined chips at 1.023 Mchip/s.
Combined chip 2k is CM chip k and combined chip 2k + 1 is CL chip k, so a channel starts on a CM
chip. In the window of generator 0 the CL slots have ``zero`` set and chip 0, and in the window of
generator 1 the CM slots do. The flags of a slot belong to the code that owns it.

Only generator 0 (CM) can be the epoch generator of an interleaved channel (``epoch_gen`` of the
lane configuration), because the lane counts the doubled period of its epoch generator and the CL
period would not fit. A configuration with interleave set and generator 1 as epoch generator is
not supported, and the start checks must refuse it.

Window and Advance
------------------

The lane drives ``advance`` (0 to 8 chips) in every clock and reads one window per generator. Chip
i of a window (i = 0 to 15) is chip ``C + i`` of the generator's sequence, where C is the channel's
position in chips (combined chips with interleave). The window presented in clock t + 3 has C equal
to the position at start plus the sum of the advances presented in clocks up to and including t.
Each window chip carries the flags in the following table.

================  ==============================================================================
Flag              Set when
================  ==============================================================================
chip              chip value of the sequence, 0 in a zero slot
zero              the slot belongs to the other code of a CM/CL pair
primary_start     the chip is chip 0 of a primary period
secondary_start   the chip is chip 0 of a primary period with secondary index 0
================  ==============================================================================

A forward code jump of d chips is d chips of advance. It changes no chip, flag or index rule, and the
lane does not use the chips it skips. A backward jump never reaches the engine. The window is valid
while ``ready`` is high, and ``advance`` must be 0 while ``ready`` is low. Once high, ``ready`` stays
high until the next ``start``.

Context Save and Restore
------------------------

The engine keeps a copy of the next context beside the active one. It takes configuration words 16
to 63 from restore beats ``BEAT_CFG`` 2 to 7 and its state from restore beats ``BEAT_LANE`` 3 and 4,
counting beats in stream order, and it never stalls the restore stream. The ``BEAT_CMD`` beat sets
``next_loaded``, and a new restore may begin only once ``start`` has taken that context. A ``start``
pulse makes the next context active and captures the state of the retiring one, which is presented
on ``save`` (beats 3 and 4) from the following clock until the next ``start``. Every advance of the
retiring job must be presented before ``start``. A ``start`` while ``next_loaded`` is low only
retires the active context: its state is saved in the same way, and the engine then holds no active
context, with ``ready`` low and every generator off, until the next ``start``. A ``start`` with no
active context sets ``save_valid`` low.

The state is saved as one 128-bit record per generator. Generator g occupies bits
``128 (g mod 2) + 127`` to ``128 (g mod 2)`` of lane context beat ``3 + g / 2``, with the fields
in the following table. A generator in mode 0 saves zeros.

=========  =============  ===================================================================
Bits       Field          Meaning
=========  =============  ===================================================================
0          started        1 in every saved record of an active generator
1          slot           generator 0 with interleave: the next combined chip is a CL chip
14:8       sec_index      secondary index
35:16      chip           position c within the primary period
90:64      reg_a          register A (0 in memory mode)
122:96     reg_b          register B (0 in memory mode)
=========  =============  ===================================================================

A record with ``started`` clear restores the start state (0, 0, ``start_a``, ``start_b``) with
slot 0, so a context of all zeros is a valid start. The reserved bits are saved as 0 and ignored
on restore.

After ``start``, ``ready`` rises in the third clock when no generator uses a memory code. A
memory-code generator also needs three code words in its buffer. The engine prefetches the first
three words of the next context in slots that the active context does not need, from the first clock
in which ``next_loaded`` is set. When that prefetch is complete at ``start``, ``ready`` rises in the
third clock, and otherwise it rises no later than clock ``3F + 4`` after ``start`` (22 in the large
build and 13 in the small).

Refusal Rules
-------------

The context store refuses a start or commit whose code configuration breaks a rule of the following
table and reports the status code. Generators are checked from 0 to 3 and rules in table order, and
the first failure is reported. Generators in mode 0 are not checked.

======  =========  =====================================================================
Code    Status     Refused when
======  =========  =====================================================================
1       MODE       mode 3, memory mode on generator 2 or 3, or with interleave a
                   generator 0 or 1 not in LFSR mode or a generator 2 or 3 not off
2       LENGTH     P below 64, or in memory mode P below 1,024 or P mod 64 from 1 to 15
3       RESTART    in LFSR mode a restart that is not 0 lies below 16 or above P - 16
4       SECONDARY  S above 100
5       REGION     in memory mode the words B to ``B + ceil(P / 64) - 1`` lie outside the
                   channel partition's region of that code SRAM
6       RATE       the code rate exceeds 0.5 chip per sample (8 chips per 16-sample clock)
======  =========  =====================================================================

The context store also refuses a START with CODE and status MODE when ``interleave`` is set and
the channel's ``epoch_gen`` is 1, because the lane takes the epochs of a CM/CL pair from
generator 0 only. ``sn_cs_check`` does not see ``epoch_gen``, so this rule is checked by the store
alone. The store refuses a secondary-code switch setup that the lane cannot place with
status 7 (SWITCH) in the same way (channel section, Secondary-Code Switch Setup).

Partition A owns the words below the lock page's split (``code_split_data`` for the data code
SRAM, ``code_split_pilot`` for the pilot code SRAM) and partition B owns the words from the split
to ``CODE_WORDS - 1``. The checks are the package functions ``sn_cs_check`` and ``sn_cs_rate_ok``.
The engine itself does not repeat them.

Code SRAM Frame
---------------

Each code SRAM runs a fixed frame of F slots, one per clock, and both SRAMs are in step. The slot
counter is 0 in the first clock after reset and counts modulo F. Slot l (0 to ``NUM_LANES - 1``)
belongs to lane l, slot ``NUM_LANES`` to host writes and slot ``NUM_LANES + 1`` to acquisition
reads. A lane's engine reads at most one word of each SRAM in its slot, and so every lane is
guaranteed one word per code SRAM per frame. A write and a read of one word take effect in slot
order, so a read in a later slot returns the written word.

The host write port carries the fields in the following table. A request is held until ``ready``,
which is set for one clock in the host slot. A request is served in the first host slot after it
has been present for one clock, and its region is checked against the code split of the clock
before that slot. ``error`` is valid with ``ready``. An erroneous request writes nothing.

=======  ======  ====================================================================
Field    Width   Meaning
=======  ======  ====================================================================
valid    1       request present
pilot    1       0 data code SRAM, 1 pilot code SRAM
part     1       requesting partition
addr     13      word address
data     64      word, chip k of the word in bit k
=======  ======  ====================================================================

The host and acquisition ports each serve at most one request per frame, for either code SRAM.
The acquisition read port has the same ``valid``, ``pilot``, ``part`` and ``addr`` fields and is
accepted with ``ready`` in the acquisition slot. Like a host write, a read is accepted in the first
acquisition slot after it has been present for one clock, and its region is checked against the
code split of the clock before that slot. ``rvalid`` is set for one clock, two clocks after
acceptance, with ``rdata`` and ``error``, and ``rdata`` is valid only in that clock. A request errs
when the address is not below ``CODE_WORDS`` or lies outside the region of its partition, and an
erroneous read returns zeros.

Reset
-----

In ``sn_top`` the code unit is reset by a copy of the core reset whose assertion is clocked
(``rst_clocked_no`` of ``sn_rst_sync``). The copy is asserted on the second or third rising edge of
``clk_i`` after ``rst_ni`` falls and is released on the same edge as the core reset. The code window
registers of both pages and the arbiter of the host write port take the same copy. Every flop that
drives an enable, write enable, address, data or mask input of a code SRAM is cleared by this copy
or has no reset, so these inputs change only just after a clock edge when core reset is asserted.
``rst_ni`` must be held low for at least three rising edges of ``clk_i``, with the clock running,
so that the copy is asserted at all.

While the unit's reset is asserted no port accepts a request, ``ready``, ``next_loaded`` and
``save_valid`` are low, and no word is read or written. Reset clears every engine, so the first job
after reset needs a full restore, and it starts the frame again at slot 0 in the first clock after
reset. The code SRAM contents are kept.

A word on the host write port when core reset is asserted is either written whole at its address,
in a host slot that ends before the copy is asserted, or not written at all. Every other word keeps
its value. The page does not answer the write in either case, so software writes every unanswered
word again after the reset.
