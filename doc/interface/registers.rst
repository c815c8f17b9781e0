Registers
=========

The host reaches the block through three AXI4-Lite subordinate ports: the partition A page, the
partition B page and the lock page. The two partition pages have the same map. Each page serves
its own partition, so an access is checked against what that partition owns. The lock page
decides ownership and holds the settings that neither partition may change on its own. Every port
has its own decoder and response path, so a stalled host on one port never blocks another.

Offsets in this section are byte offsets within a page. The C header ``sw/include/sn_regs.h`` and
the SystemVerilog package ``sn_reg_pkg`` give the same offsets and field positions.

Transfers
---------

A port takes a write when ``awvalid`` and ``wvalid`` are both high, and raises ``awready`` and
``wready`` together for that one clock. It takes a read when ``arvalid`` is high and raises
``arready`` for one clock. A port handles one transfer at a time and takes the next one in the
clock after the response handshake of the previous one. When an idle port sees a write and a read
in the same clock, it takes the kind it did not take last, starting with the write after core
reset.

A transfer that is taken in clock t is performed in clock t + 1, and its response is valid from
clock t + 2 until the host accepts it. A read returns the register values as they stood before any
update made in clock t + 1. Channel block accesses and writes to ``CODE_DATA_HI`` are the
exceptions. Their responses wait for the channel state store (section `Channel block`_) and the
code unit (section `Code window`_).

A band status register shows its unit's status of the perform cycle or of one of the two cycles
before it.

Only aligned 32-bit accesses are defined. A write whose ``wstrb`` is not ``4'hF`` returns SLVERR
and changes nothing. ``awprot``, ``arprot`` and address bits 1:0 are ignored.

Response codes
~~~~~~~~~~~~~~

The response of a partition page access follows the rules below, in the order given.

#. An access to an offset that no register occupies, to a band at or above the number of bands,
   or to a channel at or above the number of channels returns SLVERR.
#. A write with partial strobes returns SLVERR.
#. A write to a register whose resource the partition does not own returns SLVERR. Reads of
   shared registers are always allowed. A write to ``CODE_DATA_HI`` whose code word the partition
   does not own falls under this rule.
#. A channel block access to a channel that is not assigned to the partition returns SLVERR, for
   reads and writes alike, and is not forwarded.
#. A write to a read-only register is ignored and returns OKAY.
#. A forwarded channel block access returns the response of the channel state store, and a code
   word write sent to the code unit returns the response of the code unit.

Every SLVERR that the page decoder returns (rules 1 to 4) changes nothing, increments the page's
``ACCESS_ERRORS`` counter and sets the ``access_error`` bit of the partition's ``IRQ_STATUS``. An
error returned by the channel state store or the code unit is passed through and is not counted
here.

Core reset
~~~~~~~~~~

No port takes a transfer while the synchronized core reset is asserted or in the first clock after
it is released. A transfer presented in that clock is taken in the clock after. Every register
returns to the reset value given in its table.

Partition page
--------------

The partition page is divided into the regions listed in the following table.

=================  =================  ==============================================
Offset             Region             Contents
=================  =================  ==============================================
0x00000 - 0x000FF  Identity           Identification, build, tick counter, ownership
0x00100 - 0x001FF  Control            Interrupts, soft reset, access error count
0x00200 - 0x002FF  Time               Measurement epoch, PPS and time mark
0x00300 - 0x003FF  DMA                Dump ring of the partition
0x00400 - 0x004FF  Ring peek          Snapshot read of one ring word
0x00500 - 0x005FF  Code window        Writes to the code SRAMs
0x00600 - 0x006FF  DMA classes        Peak and snapshot rings, snapshot capture
0x00700 - 0x007FF  Acquisition        Job fields, submission and queue status
0x01000 - 0x013FF  Bands              One 0x100-byte block per band
0x20000 - 0x3FFFF  Channels           One 0x400-byte block per channel
=================  =================  ==============================================

Access types are RO (read only), RW (read and write), W1C (write 1 to clear), WO (write only,
reads as 0), RW/O, which is read and write for the owner of the resource and read only for the
other partition, and WO/O, which is write only for the owner and reads as 0 on both pages.

Split counters
~~~~~~~~~~~~~~

Values wider than 32 bits are read in two words. A read of the low word of a read-only pair (the
``_LO`` registers marked as latching in the tables) captures the high word of the same pair in a
latch of the page. A read of any latching ``_HI`` register returns that latch, so software reads
the low word first and the high word next. Each page has its own latch, so reads on one page never
disturb the other. Writable pairs have no latch, and each half is written and read directly.

Identity
~~~~~~~~

The identity registers are listed in the following table.

=======  ===============  ======  ============  ==============================================
Offset   Register         Access  Reset         Fields
=======  ===============  ======  ============  ==============================================
0x000    ``ID``           RO      0x534E4753    Block identifier, ASCII "SNGS"
0x004    ``VERSION``      RO      0x00010000    31:16 major, 15:0 minor
0x008    ``BUILD``        RO      build         7:0 channels, 11:8 lanes, 15:12 bands,
                                                16 small build
0x00C    ``PARTITION``    RO      0 or 1        0 partition A page, 1 partition B page
0x010    ``TICK_LO``      RO      latching      Tick counter bits 31:0
0x014    ``TICK_HI``      RO      latching      Tick counter bits 63:32
0x020    ``OWNERSHIP``    RO      lock          0 lock page locked, 1 PPS owned, 2 measurement
                                                owned, 11:8 band b owned at bit 8 + b
=======  ===============  ======  ============  ==============================================

``BUILD`` reads 0x00004480 in the large build and 0x00012130 in the small build. ``OWNERSHIP``
shows the lock page's settings as they apply to the page's own partition. After core reset it
reads 0x00000F06 on page A of the large build, 0x00000306 on page A of the small build and 0 on
page B.

Control
~~~~~~~

The control registers are listed in the following table.

=======  ===================  ======  ======  ==================================================
Offset   Register             Access  Reset   Fields
=======  ===================  ======  ======  ==================================================
0x100    ``IRQ_STATUS``       W1C     0       11:0 event bits (table below)
0x104    ``IRQ_ENABLE``       RW      0       11:0 enable per event bit
0x108    ``IRQ_PENDING``      RO      0       11:0 ``IRQ_STATUS`` AND ``IRQ_ENABLE``
0x110    ``SOFT_RESET``       RW      0       0 start (WO), 1 done (RO)
0x114    ``ACCESS_ERRORS``    RO      0       31:0 SLVERR count, saturating
=======  ===================  ======  ======  ==================================================

The interrupt output of a partition is high while any bit of ``IRQ_PENDING`` is set. It is
registered, so it follows ``IRQ_PENDING`` by one clock. Each status bit is set by a one-clock event
from the unit named in the following table.

===  ===================  ==============================================================
Bit  Event                Source
===  ===================  ==============================================================
11   ``access_error``     SLVERR returned by the page decoder
10   ``cadence_error``    Rising edge of a band's cadence error, sent to the band's owner
9    ``time_mark``        Time mark captured while ``TM_CTRL.enable`` is set
8    ``ring_overrun``     Channel stopped by a sample ring overrun
7    ``deadline_miss``    Lane job finished after its deadline
6    ``command_late``     Channel command refused as late
5    ``stale_drop``       Write-back, dump or record dropped for a stale generation
4    ``dma_ring_full``    DMA record dropped
3    ``dma_error``        AXI error response on the partition's ring
2    ``soft_reset_done``  Soft reset of the partition ended
1    ``acq_done``         Acquisition job finished
0    ``snapshot_done``    Snapshot capture finished
===  ===================  ==============================================================

The bit order is the field order of ``sn_events_t``. Bits 11, 10, 9 and 2 are raised inside the
register unit, and the other events arrive from the units on the ``events_i`` port.

Time
~~~~

The measurement and PPS settings are shared. The measurement settings can be written only from the
page of the partition that the lock page names in ``MEAS_OWNER``, and the PPS settings only from
the page of the ``PPS_OWNER``. Both pages can read all of them. ``TM_CTRL`` belongs to each page.
The time registers are listed in the following table.

=============  =====================  ======  ========  ===============================================
Offset         Register               Access  Reset     Fields
=============  =====================  ======  ========  ===============================================
0x200          ``MEAS_CTRL``          RW/O    0         0 ``meas_enable``
0x204          ``MEAS_INTERVAL``      RW/O    0         31:0 ``meas_interval``, in ticks
0x208          ``MEAS_TICK_LO``       RW/O    0         ``meas_tick`` bits 31:0
0x20C          ``MEAS_TICK_HI``       RW/O    0         ``meas_tick`` bits 63:32
0x210          ``PPS_CTRL``           RW/O    0         0 ``pps_enable``
0x214          ``PPS_PERIOD``         RW/O    0         31:0 ``pps_period``, in ticks
0x218          ``PPS_WIDTH``          RW/O    0         31:0 ``pps_width``, in ticks
0x21C          ``PPS_TICK_LO``        RW/O    0         ``pps_tick`` bits 31:0
0x220          ``PPS_TICK_HI``        RW/O    0         ``pps_tick`` bits 63:32
0x230          ``TM_LOST``            RO      0         15:0 stamps lost to a full stamp queue
0x240          ``TM_CTRL``            RW      0         0 enable time-mark interrupt and records
0x244          ``TM_STATUS``          RO      0         15:0 sequence, 16 rising edge, 31 captured
0x248          ``TM_TICK_LO``         RO      latching  Tick of the last time mark, bits 31:0
0x24C          ``TM_TICK_HI``         RO      latching  Bits 63:32
0x250 + 8 b    ``TM_SAMPLE_LO(b)``    RO      latching  Sample index of band b, bits 31:0
0x254 + 8 b    ``TM_SAMPLE_HI(b)``    RO      latching  15:0 sample index of band b, bits 47:32
=============  =====================  ======  ========  ===============================================

The time-mark registers hold the last stamp that the measurement unit captured, with bit 31 of
``TM_STATUS`` set once any stamp has been captured since core reset. A page with ``TM_CTRL`` set
gets the ``time_mark`` interrupt event and a time-mark record in its dump ring for every stamp.
Because a 64-bit setting is written in two halves, software clears the enable bit of a setting
before changing its tick.

DMA
~~~

Each page has its own dump ring registers, listed in the following table. The ring is a circular
array of 128-byte records in host memory, described in the DMA section.

=======  =================  ======  ======  ======================================================
Offset   Register           Access  Reset   Fields
=======  =================  ======  ======  ======================================================
0x300    ``DUMP_BASE_LO``   RW      0       31:7 ring base address bits 31:7, 6:0 read as 0
0x304    ``DUMP_BASE_HI``   RW      0       7:0 ring base address bits 39:32
0x308    ``DUMP_SIZE``      RW      0       19:0 ring size in records
0x30C    ``DUMP_CTRL``      RW      0       0 enable
0x310    ``DUMP_WIDX``      RO      0       19:0 hardware write index
0x314    ``DUMP_RIDX``      RW      0       19:0 software read index
0x318    ``DUMP_DROPS``     RO      0       31:0 records dropped, saturating
0x31C    ``DUMP_STATUS``    RO      0       0 active, 1 halted, 2 window error, 3 busy
=======  =================  ======  ======  ======================================================

Software writes ``DUMP_RIDX`` as it reads records. When the ring becomes active (DMA section,
Rings), the page sets ``DUMP_RIDX`` to 0 in the clock after activation, so a read performed from
the second clock after activation returns 0, as ``DUMP_WIDX`` does. A write of ``DUMP_RIDX``
performed in the clock in which the page sets it to 0 is lost, and the register reads 0. A write
performed in any later clock takes effect. ``PEAK_RIDX`` and ``SNAP_RIDX`` follow the same rule
with their own rings.

Peak and snapshot rings
~~~~~~~~~~~~~~~~~~~~~~~

Each page has a peak ring and a snapshot ring with the same register layout as the dump ring, at
the offsets listed in the following table. ``DMA_STALE`` counts the partition's dump records that
the DMA engine dropped because their channel had moved to a new generation.

=============  ====================  ======  ======  ==================================================
Offset         Register              Access  Reset   Fields
=============  ====================  ======  ======  ==================================================
0x600          ``PEAK_BASE_LO``      RW      0       31:7 ring base address bits 31:7, 6:0 read as 0
0x604          ``PEAK_BASE_HI``      RW      0       7:0 ring base address bits 39:32
0x608          ``PEAK_SIZE``         RW      0       19:0 ring size in records
0x60C          ``PEAK_CTRL``         RW      0       0 enable
0x610          ``PEAK_WIDX``         RO      0       19:0 hardware write index
0x614          ``PEAK_RIDX``         RW      0       19:0 software read index
0x618          ``PEAK_DROPS``        RO      0       31:0 records dropped, saturating
0x61C          ``PEAK_STATUS``       RO      0       0 active, 1 halted, 2 window error, 3 busy
0x620 - 0x63C  ``SNAP_*``            RW/RO   0       Snapshot ring, same layout as the peak ring
0x660          ``DMA_STALE``         RO      0       31:0 stale dump records dropped, saturating
=============  ====================  ======  ======  ==================================================

Snapshot capture
~~~~~~~~~~~~~~~~

Software writes the start sample, the length and the buffer address, then writes
``CAPTURE_CTRL`` with bit 0 set, which sends one capture request to the DMA engine in the next
clock. The start word is the start sample divided by 128, so the low seven bits of
``CAPTURE_START_LO`` are ignored. The capture registers are listed in the following table.

=======  =======================  ======  ======  ===================================================
Offset   Register                 Access  Reset   Fields
=======  =======================  ======  ======  ===================================================
0x640    ``CAPTURE_CTRL``         RW      0       0 start (reads 0), 1 next word, 5:4 band
0x644    ``CAPTURE_START_LO``     RW      0       Start sample index bits 31:0
0x648    ``CAPTURE_START_HI``     RW      0       15:0 start sample index bits 47:32
0x64C    ``CAPTURE_LENGTH``       RW      0       19:0 number of ring words
0x650    ``CAPTURE_STATUS``       RO      0       0 busy, 1 done, 2 truncated, 3 refused, 31:16 seq
0x654    ``CAPTURE_COUNT``        RO      0       19:0 ring words stored by the capture
0x658    ``CAPTURE_BUFFER_LO``    RW      0       31:7 buffer address bits 31:7, 6:0 read as 0
0x65C    ``CAPTURE_BUFFER_HI``    RW      0       7:0 buffer address bits 39:32
=======  =======================  ======  ======  ===================================================

The DMA section gives the refusal rules and the meaning of the status bits. Every register of the
block is cleared by core reset and held at its reset value while the partition's soft reset is in
progress. Offsets of the block that are not listed are unmapped.

Acquisition jobs
~~~~~~~~~~~~~~~~

The job registers hold the fields of one ``sn_acq_job_t``. Software writes the fields, then writes
``ACQ_SUBMIT`` with bit 0 set, which offers the job to the acquisition engine of the page's
partition in the next clock. The fields keep their values after a submission, so a second job that
differs in a few fields needs only those writes. The acquisition section gives the meaning of each
field and the refusal rules. The registers are listed in the following table.

=======  ==========================  ======  ======  ===============================================
Offset   Register                    Access  Reset   Fields
=======  ==========================  ======  ======  ===============================================
0x700    ``ACQ_TAG``                 RW      0       15:0 ``tag``
0x704    ``ACQ_SNAPSHOT_LO``         RW      0       31:3 ``snapshot_addr`` bits 31:3, 2:0 read as 0
0x708    ``ACQ_SNAPSHOT_HI``         RW      0       7:0 ``snapshot_addr`` bits 39:32
0x70C    ``ACQ_SNAPSHOT_BEATS``      RW      0       23:0 ``snapshot_beats``
0x710    ``ACQ_CODE``                RW      0       12:0 ``code_addr``, 31 ``code_pilot``
0x714    ``ACQ_CODE_LENGTH``         RW      0       13:0 ``code_length``
0x718    ``ACQ_MODE``                RW      0       1:0 ``signal``, 7:4 ``log2_points``,
                                                     12:8 ``coherent``, 20:16 ``noncoherent``
0x71C    ``ACQ_CARRIER_RATE``        RW      0       31:0 ``carrier_rate``
0x720    ``ACQ_RESAMPLE_RATE``       RW      0       31:0 ``resample_rate``
0x724    ``ACQ_CODE_RATE``           RW      0       31:0 ``code_rate``
0x728    ``ACQ_DOPPLER``             RW      0       13:0 ``doppler_first``, 23:16 ``doppler_step``
0x72C    ``ACQ_BINS``                RW      0       9:0 ``doppler_bins``
0x730    ``ACQ_THRESHOLD``           RW      0       31:0 ``threshold``
0x740    ``ACQ_SUBMIT``              WO      0       0 submit
0x744    ``ACQ_STATUS``              RO      0       2:0 jobs queued, 4 active, 8 pending,
                                                     9 accepted, 10 refused, 14:12 refusal code
0x748    ``ACQ_ACCEPTED``            RO      0       31:0 jobs accepted, saturating
0x74C    ``ACQ_REFUSED``             RO      0       31:0 jobs refused, saturating
0x750    ``ACQ_BINS_SERVED``         RO      0       31:0 ``bins_served`` of the engine
0x754    ``ACQ_JOBS_DONE``           RO      0       31:0 ``jobs_done`` of the engine
=======  ==========================  ======  ======  ===============================================

``ACQ_STATUS.pending`` is set from the clock after the write to ``ACQ_SUBMIT`` until the engine
answers, and ``accepted`` or ``refused`` then shows the answer until the next submission. The
answer arrives two clocks after the write is performed, before the port can take the next
transfer, so a read of ``ACQ_STATUS`` right after the write response always sees the answer.
The refusal code is the engine's ``refuse_code_o`` and keeps the reason of the last refusal.
Queue count, activity and the two engine counters are the engine's ``status_o`` and belong to the
engine, which clears them only on core reset. The other registers of the block are cleared by
core reset and held at their reset value while the partition's soft reset is in progress, and no
job is offered during that time. Offsets of the block that are not listed are unmapped.

Ring peek
~~~~~~~~~

A page reads one word of a band's sample ring through the ring's host read port. Software writes the
word index, then writes ``PEEK_CTRL`` with the band, which starts the read. ``PEEK_STATUS.busy`` is
set until the word arrives, and the word and its flags then stay in the page until the next peek.
The index registers can be written while the peek is busy. The peek reads the word whose index they
held when ``PEEK_CTRL`` was written, and they read back the value last written. Both partitions may
peek at every band. The peek registers are listed in the following table.

============  ===================  ======  ======  ==================================================
Offset        Register             Access  Reset   Fields
============  ===================  ======  ======  ==================================================
0x400         ``PEEK_WORD_LO``     RW      0       Ring word index bits 31:0
0x404         ``PEEK_WORD_HI``     RW      0       8:0 ring word index bits 40:32
0x408         ``PEEK_CTRL``        RW      0       1:0 band, a write starts the read
0x40C         ``PEEK_STATUS``      RO      0       0 busy, 1 valid, 2 overrun, 3 error
0x410         ``PEEK_BLANK``       RO      0       31:0 blank flags of the word
0x440 + 4 k   ``PEEK_DATA(k)``     RO      0       Ring word bits 32k + 31 : 32k, k = 0 to 15
============  ===================  ======  ======  ==================================================

A write to ``PEEK_CTRL`` with a band at or above the number of bands falls under rule 1. A write
to ``PEEK_CTRL`` while the page's peek is busy is treated as a write to an unowned resource (rule
3). Both return SLVERR and start nothing.

Code window
~~~~~~~~~~~

A page writes the two code SRAMs of the code unit one 64-bit word at a time. Software writes the
first word address to ``CODE_ADDR`` and then, for every word, writes ``CODE_DATA_LO`` followed by
``CODE_DATA_HI``. The write to ``CODE_DATA_HI`` sends the word {``CODE_DATA_HI``,
``CODE_DATA_LO``} to the word that ``CODE_ADDR`` selects, and ``CODE_ADDR`` advances by one when
the code unit has written it. A code is therefore loaded with one address write and a stream of
pairs. The code section gives the order of the chips in a word. The window registers are listed in
the following table.

=======  ===================  ======  ======  ==================================================
Offset   Register             Access  Reset   Fields
=======  ===================  ======  ======  ==================================================
0x500    ``CODE_ADDR``        RW      0       31 SRAM (0 data code, 1 pilot code), 12:0 word
0x504    ``CODE_DATA_LO``     RW      0       Word bits 31:0
0x508    ``CODE_DATA_HI``     WO      0       Word bits 63:32, a write sends the word
=======  ===================  ======  ======  ==================================================

Partition A owns the words below the lock page's split (``CODE_SPLIT_DATA`` for the data code SRAM,
``CODE_SPLIT_PILOT`` for the pilot code SRAM), and partition B owns the words from the split to
``CODE_WORDS - 1``. Words at or above ``CODE_WORDS`` do not exist. The page checks the word with the
lock settings of the clock in which the ``CODE_DATA_HI`` write is performed. A word that the
partition does not own is refused under rule 3, so nothing is sent and ``CODE_ADDR`` keeps its
value. A stream that runs past the end of the partition's region is refused at the first word
outside it. ``CODE_ADDR`` itself accepts any value.

A word that passes the check is held on the code unit's host write port as an
``sn_cs_host_req_t`` with ``part`` set to the page's partition until the code unit raises
``ready``. The write response is valid from the clock after ``ready`` and is SLVERR when the code
unit reports ``error``. A word that the code unit refuses is not written and leaves ``CODE_ADDR``
unchanged. The two pages share the one host write port. Only one word is outstanding at a time,
and when both pages wait, they are served in turn, partition A first after core reset. The code
section gives what core reset does to a word that has not been answered.


Band b has a block at 0x01000 + 0x100 b. Its settings can be written only from the page of the
partition that the lock page names as the band's control owner, and both pages can read all of
it. The band registers are listed in the following table.

============  ======================  ======  ========  ==================================================
Offset        Register                Access  Reset     Fields
============  ======================  ======  ========  ==================================================
0x00          ``FE_CTRL``             RW/O    0         4:0 ``hist_window_log2``, 8 ``agc_enable``,
                                                        15:12 ``agc_shift``, 23:16 ``agc_gain_manual``
0x04          ``FE_AGC_TARGET``       RW/O    0         15:0 ``agc_target``
0x08          ``FE_CMD``              WO/O    0         0 ``hist_restart``, 1 ``cadence_clear``
0x0C          ``IM_CTRL``             RW/O    0         2:0 ``rq_threshold``, 4 ``rq_adaptive``,
                                                        12:8 ``rq_window_log2``
0x10          ``IM_TARGET``           RW/O    0         15:0 ``rq_target``
0x14          ``IM_BLANK``            RW/O    0         0 ``blank_enable``, 7:4 ``blank_threshold``,
                                                        10:8 ``blank_pre``, 23:16 ``blank_post``
0x18 + 4 n    ``IM_NOTCH(n)``         RW/O    0         0 ``enable``, 1 ``freeze``, 6:4 ``radius``,
                                                        11:8 ``step``, 31:12 ``start`` of notch n
0x20          ``FE_STATUS``           RO      0         0 started, 1 cadence error, 6:4 requantizer
                                                        threshold in use, 15:8 gain, 31:16
                                                        histogram sequence
0x24          ``SAMPLE_INDEX_LO``     RO      latching  Band sample index bits 31:0
0x28          ``SAMPLE_INDEX_HI``     RO      latching  15:0 bits 47:32
0x2C          ``RING_WIDX_LO``        RO      latching  Ring write index (samples) bits 31:0
0x30          ``RING_WIDX_HI``        RO      latching  15:0 bits 47:32
0x34          ``IM_BLANK_COUNT``      RO      0         31:0 ``blank_count``
0x38 + 4 n    ``IM_NOTCH_STATUS(n)``  RO      0         19:0 ``notch_freq[n]``, 31
                                                        ``notch_converged[n]``
0x40 + 4 k    ``HIST_I(k)``           RO      0         23:0 I histogram bin k, k = 0 to 15
0x80 + 4 k    ``HIST_Q(k)``           RO      0         23:0 Q histogram bin k, k = 0 to 15
============  ======================  ======  ========  ==================================================

The field names are those of ``sn_fe_cfg_t``, ``sn_fe_cmd_t``, ``sn_im_cfg_t``, ``sn_fe_status_t``
and ``sn_im_status_t``. A write of 1 to an ``FE_CMD`` bit drives that command for one clock,
the clock after the write is performed.

Channel block
~~~~~~~~~~~~~

Channel c has a block at 0x20000 + 0x400 c, which holds 256 word registers. The channel section
specifies the words. The page checks that the lock page assigns channel c to its partition, using
the lock settings of the clock in which the access is performed. An access that passes is
forwarded to the channel state store as an ``sn_chan_req_t`` with ``part`` set to the page's
partition, ``chan`` = c and ``addr`` = offset bits 9:2. The request is held until the store raises
``ready``, and the page returns the store's ``error`` (as SLVERR) and ``rdata`` when it raises
``valid``. The two pages share one request port. Only one request is outstanding at a time, and
when both pages wait, they are served in turn, partition A first after core reset. The C header
also gives the fields of the channel's ``RESULT`` word, its result codes (``SN_RESULT_*``) and its
code check statuses (``SN_CODE_CHECK_*``).

Unit ports
----------

The register unit ``sn_reg`` connects to the other units through the ports listed in the
following table. Index p is the partition (0 for A, 1 for B), and NB is the number of bands.

==========================  ===  ===============================  ===================================
Port                        Dir  Type                             Description
==========================  ===  ===============================  ===================================
``page_req_i[p]``           in   ``sn_axil_req_t``                Partition page requests
``page_rsp_o[p]``           out  ``sn_axil_rsp_t``                Partition page responses
``lock_req_i``              in   ``sn_axil_req_t``                Lock page requests
``lock_rsp_o``              out  ``sn_axil_rsp_t``                Lock page responses
``irq_o[p]``                out  1                                Interrupt of partition p
``lock_cfg_o``              out  ``sn_lock_cfg_t``                Lock page settings
``fe_cfg_o[b]``             out  ``sn_fe_cfg_t``                  Band settings, NB entries
``fe_cmd_o[b]``             out  ``sn_fe_cmd_t``                  Band commands, one clock each
``fe_status_i[b]``          in   ``sn_fe_status_t``               Band status
``im_cfg_o[b]``             out  ``sn_im_cfg_t``                  Mitigation settings
``im_status_i[b]``          in   ``sn_im_status_t``               Mitigation status
``meas_cfg_o``              out  ``sn_meas_cfg_t``                Measurement and PPS settings
``tick_i``                  in   64                               Tick counter
``time_mark_i``             in   ``sn_time_mark_t``               Captured time-mark stamps
``snap_req_o[b]``           out  ``sn_ring_rd_req_t``             Ring host read port requests
``snap_rsp_i[b]``           in   ``sn_ring_rd_rsp_t``             Ring host read port responses
``chan_req_o``              out  ``sn_chan_req_t``                Channel block requests
``chan_rsp_i``              in   ``sn_chan_rsp_t``                Channel block responses
``code_req_o``              out  ``sn_cs_host_req_t``             Code word writes to the code unit
``code_rsp_i``              in   ``sn_cs_host_rsp_t``             Code word write responses
``events_i[p]``             in   ``sn_events_t``                  Event pulses of the units
``soft_reset_o[p]``         out  1                                Soft reset in progress
``soft_reset_idle_i[p]``    in   1                                Every unit idle for partition p
``dma_cfg_o[p]``            out  ``sn_dma_ring_cfg_t``            Dump ring registers
``dma_status_i[p]``         in   ``sn_dma_ring_status_t``         Dump ring status
``tm_enable_o[p]``          out  1                                ``TM_CTRL.enable``
``class_cfg_o[p][r]``       out  ``sn_dma_ring_cfg_t``            Peak (r = 0) and snapshot (r = 1) ring registers
``class_status_i[p][r]``    in   ``sn_dma_ring_status_t``         Peak and snapshot ring status
``capture_req_o[p]``        out  ``sn_dma_capture_req_t``         Snapshot capture start
``capture_status_i[p]``     in   ``sn_dma_capture_status_t``      Snapshot capture status
``stale_drops_i[p]``        in   32                               ``DMA_STALE``
``regulator_o[p][k]``       out  ``sn_regulator_t``               Token bucket setting of class k of partition p
``acq_job_valid_o[p]``      out  1                                Job submission, one clock
``acq_job_o[p]``            out  ``sn_acq_job_t``                 Job fields of partition p
``acq_job_accept_i[p]``     in   1                                Job queued
``acq_job_refuse_i[p]``     in   1                                Job refused
``acq_refuse_code_i[p]``    in   ``sn_acq_refuse_e``              Reason of the last refusal
``acq_status_i[p]``         in   ``sn_acq_part_status_t``         Queue count, activity and counters
==========================  ===  ===============================  ===================================

The event inputs of the units are combined by OR before ``events_i``. ``soft_reset_idle_i[p]`` is
the AND of the idle outputs of every unit that holds state of partition p.

Interrupts
----------

A status bit is set in every clock in which its event is high and cleared by a write of 1 to it.
When a write of 1 and a new event meet on one bit in the same clock, the event wins and the bit
stays set. Events are not counted, so several events between two reads set the bit once.

Soft reset
----------

A write of 1 to ``SOFT_RESET.start`` starts the soft reset of the page's partition in the next
clock. The write itself completes with OKAY. While the soft reset is in progress, the partition's
page takes no transfer (``awready``, ``wready`` and ``arready`` stay low), and the lock page and the
other partition's page keep working. A transfer that the page took before the reset started still
gets its response.

The soft reset lasts at least two clocks. It ends in the first later clock in which every unit
reports the partition idle on ``soft_reset_idle_i``. The DMA section gives the bound on its
length. When it ends, ``SOFT_RESET.done`` is set, the ``soft_reset_done`` event is raised and the
page takes transfers again. ``SOFT_RESET.done`` is cleared by core reset and by the next start.

The soft reset holds the registers listed below at their reset values while it is in progress:
``IRQ_STATUS``, ``ACCESS_ERRORS``, ``TM_CTRL``, ``DUMP_BASE_LO``, ``DUMP_BASE_HI``, ``DUMP_SIZE``,
``DUMP_CTRL`` and ``DUMP_RIDX``. Events of the partition that arrive during it are lost.
``IRQ_ENABLE``, the peek registers, ``CODE_ADDR``, ``CODE_DATA_LO``, the shared band,
measurement and PPS settings and the lock page keep their values.

Lock page
---------

The lock page holds the ownership and regulator settings, which it drives to every unit as
``sn_lock_cfg_t``. A change takes effect for access checks from the clock after the write is
performed. Once ``LOCK_CTRL.locked`` is set, every write to the lock page returns SLVERR and
changes nothing until core reset. The lock page registers are listed in the following table.

=============  =========================  ======  ==========  ===============================================
Offset         Register                   Access  Reset       Fields
=============  =========================  ======  ==========  ===============================================
0x000          ``LOCK_CTRL``              RW      0           0 locked (writing 0 has no effect)
0x004          ``LOCK_ERRORS``            RO      0           31:0 SLVERR count, saturating
0x010          ``BAND_OWNER``             RW      0           Bit b owner of band b (0 A, 1 B)
0x014          ``PPS_OWNER``              RW      0           0 owner of PPS (0 A, 1 B)
0x018          ``MEAS_OWNER``             RW      0           0 owner of the measurement epoch (0 A, 1 B)
0x020          ``CODE_SPLIT_DATA``        RW      half        12:0 first data code word of partition B
0x024          ``CODE_SPLIT_PILOT``       RW      half        12:0 first pilot code word of partition B
0x028          ``ACQ_WEIGHT``             RW      0x00000101  3:0 weight of A, 11:8 weight of B
0x030          ``WINDOW_A_BASE_LO``       RW      0           Window A base address bits 31:0
0x034          ``WINDOW_A_BASE_HI``       RW      0           7:0 bits 39:32
0x038          ``WINDOW_A_SIZE_LO``       RW      0           Window A size in bytes, bits 31:0
0x03C          ``WINDOW_A_SIZE_HI``       RW      0           7:0 bits 39:32
0x040 - 0x04C  ``WINDOW_B_*``             RW      0           Window B, same layout as window A
0x050          ``REGULATOR_DUMP``         RW      0x10000008  Partition A dumps, 31:16 rate, 15:0 burst
0x054          ``REGULATOR_PEAK``         RW      0x10000008  Partition A peaks, same fields
0x058          ``REGULATOR_SNAPSHOT``     RW      0x10000008  Partition A snapshots, same fields
0x060          ``REGULATOR_B_DUMP``       RW      0x10000008  Partition B dumps, same fields
0x064          ``REGULATOR_B_PEAK``       RW      0x10000008  Partition B peaks, same fields
0x068          ``REGULATOR_B_SNAPSHOT``   RW      0x10000008  Partition B snapshots, same fields
0x100 + 4 l    ``LANE_OWNER(l)``          RW      3           1:0 owner of lane l (``sn_lane_owner_e``)
0x140 + 4 l    ``LANE_SHARE(l)``          RW      0           10:0 share of A, 26:16 share of B, load units
0x400 + 4 c    ``CHAN_ASSIGN(c)``         RW      0           0 assigned, 1 owner (0 A, 1 B)
=============  =========================  ======  ==========  ===============================================

"Half" is CODE_WORDS / 2, that is 3072 in the large build and 1536 in the small build. Code words
below the split belong to partition A and the others to partition B. The regulator fields are
those of ``sn_regulator_t``, whose meaning the DMA section gives. Lanes at or above the number of
lanes and channels at or above the number of channels are unmapped. A change of
``CHAN_ASSIGN(c)`` frees channel c, and its new owner reads every word of its channel block as 0
until it allocates the channel (channel section, Register Block). The lock page answers its
unmapped offsets and writes after locking with SLVERR and counts them in ``LOCK_ERRORS``. It has no
interrupt.

Concurrent requests
-------------------

The outcome of requests that meet on one register or resource is fixed as follows.

* No register can be written from both partition pages, because each writable register has
  exactly one owner at a time. When the two pages perform writes to different shared registers in
  one clock, both take effect.
* When the lock page changes an owner in the same clock in which a partition page performs an
  access to the affected resource, the partition access is checked against the old owner and
  completes as that owner allowed. The new owner applies from the next clock. A channel access
  that is already forwarded is checked again by the channel state store.
* When a write of 1 to an ``IRQ_STATUS`` bit meets a new event of that bit, the event wins.
* Channel block accesses and ring peeks from the two pages are served one at a time, in turn when
  both wait.
* Code word writes from the two pages are served one at a time, in turn when both wait. The two
  partitions' regions never overlap, so the order in which two words of different pages reach the
  code SRAMs is free and both are written.
* When the lock page moves a code split in the clock in which a page performs a ``CODE_DATA_HI``
  write, the page checks the word against the old split. A word that has been sent is checked
  again by the code unit when it is served, and its refusal is returned as SLVERR.
* An event, a time mark or a counter update in the clock in which a read is performed is not seen
  by that read.
* A soft reset start takes effect in the clock after its write, so a transfer that the other
  port performs in that clock is unaffected.
