####################
Synthesis and Timing
####################

.. sectnum::

Flow
====

Every unit of the large build is synthesized and timed on its own by ``make synth``, which runs
``make synth-<unit>`` for each unit and then prints the table of section 3. Yosys reads the unit
through read_slang with ``SYNTHESIS`` and ``SN_IHP_SRAM`` defined, so every ``sn_ram_sp`` becomes
IHP SG13G2 single-port SRAM macros with bit masks. The macros stay black boxes with their
slow-corner Liberty views. The netlist is flattened, adders are built as Kogge-Stone carry trees
with the OpenROAD flow's map, and ABC maps the logic onto the SG13G2 standard cells of the slow
corner (1.08 V, 125 °C) with the flow's speed script. OpenROAD then buffers and sizes the netlist
without placement (``repair_design``, ``repair_timing -setup``), and OpenSTA checks setup at the
slow corner. Scripts are ``syn/synth.tcl``, ``syn/sta.tcl`` and
``syn/summary.sh``, and results are written to ``build/synth/large/<unit>/``.

The units and their file lists are given in the following table. The build package and
``rtl/common/common.f`` come first in every run.

=====  ===========  ==============================================================================
Unit   Top          Sources after the build package
=====  ===========  ==============================================================================
fe     sn_fe        ``rtl/fe/fe.f``
im     sn_im        ``rtl/fe/sn_fe_pkg.sv``, ``rtl/im/im.f``
ring   sn_ring      ``rtl/ring/ring.f``, parameter ``BAND`` set to the E5 band (deepest ring)
meas   sn_meas      ``rtl/meas/meas.f``
reg    sn_reg       ``rtl/reg/reg.f``
dma    sn_dma       ``rtl/reg/sn_reg_pkg.sv``, ``rtl/dma/dma.f``
trk    sn_trk       ``rtl/trk/trk.f``
cs     sn_cs        ``rtl/cs/cs.f``
lane   sn_lane      scheduler, context and code packages, ``rtl/lane/lane.f``
sched  sn_sched     ``rtl/cs/sn_cs_pkg.sv``, ``rtl/sched/sched.f``
ctx    sn_ctx       ``rtl/cs/sn_cs_pkg.sv``, ``rtl/sched/sched.f``, ``rtl/ctx/ctx.f``
acq    sn_acq       ``rtl/cs/sn_cs_pkg.sv``, ``rtl/acq/acq.f``
=====  ===========  ==============================================================================

``make breakdown-<unit>`` runs the same synthesis with the module hierarchy kept and prints the
cells of every module, without timing. Its counts differ slightly from the flat run, because no
logic is shared or removed across module boundaries.

``SYNTH_BUILD=small`` selects the small build package instead, with results in
``build/synth/small/``. This is the reduced size used for a unit whose full-size synthesis takes
too long, and the table of section 3 says where it was used.

Constraints
===========

Every unit is timed with ``syn/sn_top.sdc``, the chip constraints, unchanged. Its values are given
in the following table.

=========================  ===============================================================
Constraint                 Value
=========================  ===============================================================
Clock ``core_clk``         10.183 ns (98.208 MHz) on ``clk_i``, ideal before clock tree
Clock uncertainty          0.250 ns
Input delay                4.000 ns maximum, 0.500 ns minimum, every data input
Output delay               4.000 ns maximum, 0.500 ns minimum, every output
``rst_ni``                 false path, because only its synchronized copy is timed
Corner                     slow, 1.08 V, 125 °C, standard cells and SRAM macros
=========================  ===============================================================

A unit port carries the same budget as a chip port, so logic between an input and the first
register must fit in 5.7 ns and a path from an input straight to an output in 1.9 ns. Between two
units where one side is a register this is pessimistic by about 3 ns. It is exact for the band
ports of ``sn_fe``, which are chip ports.

Results
=======

The following table was measured at the slow corner by ``make synth-<unit>``, the per-unit step
of ``make synth``, and for the rows of size small by ``make synth-<unit> SYNTH_BUILD=small``.
Cells and area are the Yosys counts before repair, SRAM macros included. Failing endpoints and
slack are after pre-placement repair. Worst slack covers every path, port paths included, and the
register column covers register (and macro) to register paths only.

========  =====  =======  =========  ======  =========  =========  =========  =======
Unit      Size   Cells    Area       SRAM    Failing    Worst      Register   Sizing
                          (mm²)      macros  endpoints  slack      slack
                                                        (ns)       (ns)
========  =====  =======  =========  ======  =========  =========  =========  =======
fe        full    94,533      1.216       0          0      0.722      0.860  done
im        full    41,227      0.472       0          0      0.895      0.895  done
ring      full     4,502      4.498       9          0      0.528      0.528  done
meas      full    21,666      0.376       0          0      0.847      4.144  done
reg       full    65,470      0.898       0          0      0.583      0.833  done
dma       full   169,773      3.268      12      2,842    -52.189    -50.269  skipped
trk       full   140,281      2.737      11      1,724    -70.190    -70.190  skipped
trk_core  full   111,277      1.379       0          0      0.462      0.462  done
sched     full    15,995      0.556       5          0      0.458      0.458  done
lane      full   537,619      5.932       0      5,834    -25.721    -25.721  skipped
cs        small  169,819      3.665       4      1,159     -0.466     -0.466  done
ctx       small   92,864      2.760      14      4,443     -4.722     -2.577  done
acq       full   269,657     11.022      21          0      0.009      0.009  done
========  =====  =======  =========  ======  =========  =========  =========  =======

The trk_core row is the tracking datapath with its loops (``sn_trk_core``), without the mailbox
and the settings copies. It was measured with the scripts, sources and top of
``make synth-trk_core``. Its worst path runs from the prompt power average through the signal
power subtraction into the divider's operand register, 59 cells deep. The multiplier, CORDIC and
microcode paths of the trk rows in section 5 were measured before the loops were added, and in
trk_core they meet timing.

The trk row was measured with the tracking loops. Its worst path runs from a mailbox holding
register (``u_mailbox.hold_q``) through the lane select of the mailbox writer into a queue tail
pointer, 36 cells deep. The select drives every bit of the holding registers, and because the
unit is more than a clock period short, sizing was skipped, so the slack shows that unbuffered
fanout rather than logic depth. The failing-path table below still gives the paths measured
before the loops were added.

The ctx row and its failing paths were measured on the small build before the store was
restructured, so they are out of date. ``make synth-ctx`` at full size was run on the current
store and was stopped after 81 minutes, 47 of them in ABC mapping, on a shared machine under a
load of about 20, where ABC had used less than 5 minutes of processor time. No figure of the
current store is therefore given. Its Yosys statistics before ABC count
142,491 generic cells, 16,050 of them flops, and 28 SRAM macros.

The sched row is one lane's scheduler at full size (64 slots), and it meets its budget of
40,000 cells and the clock. Of its 15,995 cells, 2,961 are flops, 2,181 are buffers and five are
SRAM macros. Its worst path runs from the key table's read data through the first pair compare
of the comparator tree, 25 cells deep.

The lane and cs rows were measured on the RTL that preceded the correlator and code engine of
section 4. ``make synth-lane`` and ``make synth-cs`` were started on the current RTL and were
stopped before they completed, so these two rows are not yet remeasured.

Sizing is skipped for a unit that is short by more than one clock period, because sizing cannot
close it. Without sizing, nets with fanouts in the hundreds or thousands are left unbuffered, so
most of the slack of such a unit is fanout that placement will buffer. The depth of its paths is
the better measure, and section 5 gives it.

The reg row holds both pages with their ring, capture and acquisition job blocks and the lock
page with its regulator block. Its worst path runs from the lock page request port to the lock
page response port.

The im row is one band. The large build places four ``sn_im``, about 165,000 cells, and the
small build two.

The dma row was measured on the engine with peak and snapshot rings, reads, capture and channel
occupancy, with the ring-full and error events registered. Three later changes are not in it:
the ring-open term in the issue decision, the read port's not-ready in core reset, and the
registered read ready, read windows and regulator settings. The ring-full event path is gone from
the list of failing paths. Its worst paths all run through one net, the take enable of a dump
queue's 1,024 staging flops, which the netlist drives from a single unsized NAND3 (31 ns).
Because that puts the unit more than a clock period short, sizing was skipped, so the figures
show fanout rather than logic depth. The worst paths that do not pass through that net are
listed in the failing-path table.

The SRAM macros account for 4.420 mm² of ring (nine 2048x64), 1.120 mm² of dma (twelve),
0.958 mm² of trk (eleven), 1.970 mm² of cs (four 2048x64), 1.574 mm² of ctx (fourteen),
8.071 mm² of acq (fifteen 2048x64 and six smaller) and 0.252 mm² of sched (five 64x64, three for
the record table and two for the key table).

The acq row was measured with the code region check at submission, the code read error and the
unshifted noise sum. Its worst path is a twiddle partial product of the FFT (16 x 8 bits, 71
cells deep), which meets the clock by 0.009 ns before any wire delay. About half of its cells are
buffers that Yosys leaves in the netlist, and the twiddle tables of the six rotators are logic. A
first run of these changes was 20.372 ns short, so sizing was skipped. Its worst paths ran through
two gates that drove the select and the enable of the 284-bit job register, each with 288 loads
that ``repair_design`` left unbuffered. The job register is now loaded from a registered copy of
the head job under the registered serve decision, and the queue slot write no longer waits for
the submission checks.

The SG13G2 2048x64 macro needs 9.0 ns from clock to read data at the slow corner, and the
1024x64 macro 7.3 ns, so read data must be registered with at most a few gates in front of the
flop. The ring's worst path (0.528 ns) is such a path.

Cell Breakdown
==============

``make breakdown-<unit>`` ranks the modules of a unit. It reads the unit with one module per
instance (``read_slang --keep-hierarchy``), runs ``proc``, ``opt`` and ``wreduce`` with
``syn/breakdown.tcl``, and summarizes ``stat -width`` with ``syn/breakdown.awk`` into
``build/synth/large/<unit>/breakdown_table.txt``. The cells are word-level cells before technology
mapping, so a 13-bit adder counts as one cell. The bit columns weigh them by output width: flop
bits, arithmetic bits (adders, subtractors, comparators and multipliers) and select bits
(multiplexers and shifts). A multiplier costs far more gates per output bit than an adder, and no
logic is removed across module boundaries, so the table ranks modules but does not predict the
cell count of ``make synth-<unit>``.

The breakdown of ``sn_lane`` was measured by ``make breakdown-lane`` and is given in the following
table.

======================  =======  ==========  ===========  ============
Module                    Cells   Flop bits   Arithmetic   Select bits
                                                    bits
======================  =======  ==========  ===========  ============
``sn_lane_corr``          5,483       2,131       24,090        15,768
``sn_lane_replica``      11,116       2,887        7,008         9,280
``sn_lane_mask``          1,117       1,512        5,640         2,129
``sn_lane_nco``             504       3,885        3,610         1,112
``sn_lane_restore``         247       2,648          692         4,222
``sn_lane_retire``          127       2,262            3         3,649
``sn_lane_fetch``           114       1,987          137         2,661
``sn_lane_mul`` (two)        19         166           70           396
======================  =======  ==========  ===========  ============

By arithmetic and select bits the correlator is the largest contributor, while the replica stage
has the most word-level cells, nearly all of them small per-sample replica terms. The correlator
multiplies no sample. Each tap and output adds its
32 wipe-off terms, negated and doubled as the replica says, into one of two sums by the weight
class of the replica value. The class weights (1 for BPSK and BOC(1,1), 25 and 13 for CBOC, 12 and
5 for AltBOC) are applied once per block. Each class sum is one chain of additions, which synthesis builds as a
single carry-save tree. The replica stage selects the code chip of every tap and sample from four
windows. The mask stage holds the tap phases and the twelfth-chip indexes of
BOC(6,1) and AltBOC, and the phase stage (``sn_lane_nco``) the per-sample code and carrier phases.

The breakdown of ``sn_cs`` was measured by ``make breakdown-cs`` and is given in the following
table for the large build, per instance.

====================================  =========  ======  ==========  ===========  ============
Module                                Instances   Cells   Flop bits   Arithmetic   Select bits
                                                                            bits
====================================  =========  ======  ==========  ===========  ============
``sn_cs_engine``                              4     302       4,286          420         2,809
``sn_cs_block``                              32     259           0          607         1,393
``sn_cs_generator`` (memory codes)            8     158         363          341           505
``sn_cs_generator`` (LFSR only)               8      47         355            0           466
``sn_cs_fetch``                               8     132         622           66           549
``sn_cs_code_ram``                            2      52          72           78           157
``sn_cs``                                     1      16           5            3           138
====================================  =========  ======  ==========  ===========  ============

The step networks (``sn_cs_block``, two per generator) are the largest contributor. Each computes
the eight chips of its half of the window and the generator state only after the requested step
count and after a full block. The engine itself is mostly the next and active configuration words
and the saved state. Every restore beat is written into its own slice of the next configuration.
The far block's state outputs are unused, so flat synthesis removes them.

The breakdown of ``sn_ctx`` was measured by ``make breakdown-ctx`` and is given in the following
table for the large build, per instance. The fifteen ``sn_ram_sp`` instances hold only their
macros and are left out.

====================  =========  ======  ==========  ===========  =====
Module                Instances   Cells   Flop bits   Arithmetic   Select bits
                                                            bits
====================  =========  ======  ==========  ===========  ============
``sn_ctx_chan``               1  26,594       9,546        5,414        14,491
``sn_ctx`` (top)              1     537         892           23         5,999
``sn_ctx_host``               1     770       2,207        1,390         5,388
``sn_ctx_admit``              1     503         413          115         2,542
``sn_ctx_restore``            4     126         596          101         1,966
``sn_ctx_wb``                 4      47         428           37            13
====================  =========  ======  ==========  ===========  ============

The channel registers (``sn_ctx_chan``) are the largest contributor by far. Their flops are the
per-channel state that every lane and the schedulers see at once (state, generation, started
epoch, command state, entry bits and flags), and their word-level cells are the next-state logic
of 128 channels, each built from one-hot decodes of the events of its cycle. The started epochs
(4,096 flops and a 32-bit increment per channel) are the largest single field. The select bits
of the top level are the write data of the configuration bank, which carries the staged loop words
of a restore as well as host data, and the loop bank read select. Those of the host block are its
status read of the channel arrays, and those of the restore engines their two-beat output queue.
The result words and the committed target epochs are kept in RAM, so no whole-array read of them
is left.
=======
The breakdown of ``sn_sched`` was measured by ``make breakdown-sched`` and is given in the
following table.

==============================  ======  ==========  ===========  ============
Module                           Cells   Flop bits   Arithmetic   Select bits
                                                          bits
==============================  ======  ==========  ===========  ============
``sn_sched``                     6,863       2,863          588         3,921
``sn_sched_tree``                  153         135          124           406
``sn_ram_sp`` (record table)         6           0            0             0
``sn_ram_sp`` (key table)            5           0            0             0
==============================  ======  ==========  ===========  ============

The slot table is the largest contributor. Its 64 slots hold 1,408 of the flop bits, 22 per slot
(12 flag bits, the partition, the channel and the band), with their next-state logic and the
compare of each slot's channel with the registered write-back and update entry. The time base of
the four bands (registered ring word and step tick, 420 bits), the input and record pipeline
registers and the job register hold most of the other flop bits. The select bits are mostly the
slot-indexed reads of a few flags each (candidate, band, partition) and the one-hot selects of
the write-back's slot. The comparator tree is small because it compares one row of four keys per
cycle, and the start, epoch, deadline and key of every slot are held in the record and key tables,
which are SRAM macros.

Failing Paths
=============

Every unit with negative slack is listed in the following table with the worst path into each
failing register group. Depth counts the combinational cells on the path, buffers included.

.. list-table::
   :header-rows: 1
   :widths: 8 40 10 8 34

   * - Unit
     - Worst path (start to end)
     - Slack (ns)
     - Depth
     - Cause
   * - dma
     - ``soft_reset_i`` to a dump queue's staging flops
     - -52.189
     - 9
     - take enable of 1,024 flops driven by one unsized NAND3, sizing skipped
   * - dma
     - ``lock_cfg_i`` (window) to ``acq_rd_ready_o``
     - -4.482
     - 56
     - window check combinational from input to output. Ready now comes from flops only (not
       timed yet)
   * - dma
     - ``regulator_i`` to a token bucket level
     - -1.740
     - 67
     - 32-bit fill and compare behind an input port. The setting is now registered (not timed
       yet)
   * - dma
     - ``ring_cfg_i`` to the ring settings check
     - -0.910
     - 57
     - window compare behind an input port, before sizing
   * - dma
     - occupancy event register to a channel count
     - -0.842
     - 54
     - generation lookup, compare and count update in one clock, before sizing
   * - trk
     - ``dump_i`` to ``dump_ready_o``
     - -1.534
     - 29
     - ready depends on the offered dump's channel
   * - trk
     - multiplier operand to partial product
     - -1.422
     - 72
     - 17x17 signed product in one clock
   * - trk
     - CORDIC iteration count to magnitude
     - -0.574
     - 73
     - barrel shift and add in one clock
   * - trk
     - micro-code counter to temporaries
     - -0.510
     - 72
     - ROM decode, operand select and arithmetic in one clock
   * - lane
     - ``meas_epoch_i`` to the job end state in retire
     - -11.552
     - 148
     - measurement latch and end state combinational from the mask stage into retire
   * - lane
     - correlator flags to the accumulators
     - -8.933
     - 95
     - slot select, add and saturation compares of every tap in one clock
   * - lane
     - fetch read pointer to the queue head
     - -21.704
     - 59
     - pointer-indexed read of the fetch buffer, unbuffered select
   * - cs
     - code SRAM read data to the fetch register
     - -0.466
     - 10
     - 9.0 ns macro access followed by the wrapper's bank mux
   * - cs
     - generator distance to the next distance
     - -0.264
     - 37
     - distance compared with every chip offset, then selected by the step count
   * - cs
     - ``lock_i`` to ``host_rsp_o``
     - -0.228
     - 16
     - combinational from an input to an output
   * - ctx
     - ``job_i`` to the channel state
     - -4.722
     - 73
     - channel decode, indexed reads and state update behind an input port
   * - ctx
     - loop bank read data to ``loop_rsp_o``
     - -1.331
     - 0
     - 7.3 ns macro access straight to an output port
   * - ctx
     - generator select to the code interval
     - -2.018
     - 79
     - settings select and interval arithmetic in one clock

These are missed targets and are fixed in the RTL, not in the constraints. The lane and cs rows
were measured on the earlier RTL. The current lane runs the job-end and capture arithmetic one
clock after the mask stage, detects accumulator overflow from the two top bits of a one-bit-wider
sum, and keeps the oldest ring word in entry 0 of the fetch buffer. The code unit registers code
words on arrival behind a one-hot bank select in ``sn_ram_sp``. The current store takes jobs,
update entries and loop bank writes into flops one clock after their handshake and checks their
generation there against the generation of the handshake cycle, keeps the result words and
committed target epochs in RAM, claims a command from a one-bit next-epoch flag instead of a
32-bit compare, and reads the loop bank from eight 256-word macros (5.2 ns access) through a
registered one-hot select. None of these paths has been timed again yet.

Not Run
=======

The following checks were not run.

* Placement and routing (``make pnr``). No wire load is modelled, so every slack above is
  optimistic by the wire delay that placement adds.
* Hold analysis and the fast corner. The clocks are ideal before clock-tree synthesis, so hold
  cannot be judged yet.
* Synthesis of the whole ``sn_top``, and of the small build except for the two units below.
* Gate-level simulation of the netlists.
* Minimum input and output delays, which only matter for hold.
* ``make synth-lane`` and ``make synth-cs`` on the current lane and code unit. Both were started
  at full size and stopped before they completed, so no cell count or slack of the current RTL is
  given. Only the word-level breakdown of section 4 was measured.
* ``sn_cs`` and ``sn_ctx`` at full size. Their Yosys runs took more than 15 minutes, so both
  were synthesized with the small build package (48 channels, one lane). Full-size runs of the
  earlier ``sn_ctx`` were stopped in ABC after 68 and 24 minutes, and of the current one after
  47 minutes in ABC. On a shared machine the full-size ``sn_lane`` took 52 minutes and
  ``sn_sched`` 10 to 25 minutes.
* The other three rings. Only the E5 ring (``BAND`` = 2) was synthesized.
