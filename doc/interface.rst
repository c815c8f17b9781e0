##########################################
Snaefell-GNSS Measurement Engine Interface
##########################################

.. sectnum::
   :depth: 3

.. contents::
   :depth: 2

Design
======

Snaefell-GNSS is a GNSS measurement engine in one synchronous clock domain at 98.208 MHz
(10.183 ns, 96 times 1.023 MHz). Every band port delivers 4-bit complex samples at an integer
fraction of the core clock. Each band's samples are requantized to 2 bits and written into a sample
ring. Correlator lanes read the rings at 16 samples per clock under an earliest-deadline-first
scheduler, and the tracking processor turns each correlator dump into a record that the DMA engine
writes into the owning partition's ring in memory. Two host partitions (A and B) each have their
own register page, interrupt and memory rings. A third register page, the lock page, decides which
partition owns each channel, lane and shared resource.

This document specifies everything that is seen at the ports and registers of ``sn_top``. The
arithmetic of every unit that affects a record is given exactly, so that results can be predicted
bit for bit.

Builds
======

One top module, ``sn_top``, is shipped in two builds. The build is chosen by the file list
(``rtl/sn_large.f`` or ``rtl/sn_small.f``), which selects the build package ``sn_build_pkg``.
The sizes of the two builds are given in the following table.

========  ======================  =====  ========  ===========================================
Build     Bands (index order)     Lanes  Channels  Band rates
========  ======================  =====  ========  ===========================================
Large     L1/E1, L2, E5, E6       4      128       24.552 Msps (R = 4), E5 49.104 Msps (R = 2)
Small     L1/E1, L5/E5a           1      48        24.552 Msps (R = 4) on both bands
========  ======================  =====  ========  ===========================================

R is the number of core clocks per sample of a band. A band index in a register or record refers
to the order in the table, starting at 0.

Ports
=====

All ports are synchronous to ``clk_i`` and sampled on its rising edge, except ``rst_ni``, which is
asserted asynchronously, and ``time_mark_i``, which may change at any time. Struct types are
defined in ``sn_pkg`` (``rtl/pkg/sn_pkg.sv``), and their field widths follow below. NB is the
number of bands of the build.

The ports of ``sn_top`` are listed in the following table.

=================  ======  ==============================  ==================================================
Port               Dir     Type or width                   Description
=================  ======  ==============================  ==================================================
``clk_i``          in      1                               Core clock, 98.208 MHz
``rst_ni``         in      1                               Core reset, active low, asynchronous assertion
``band_valid_i``   in      NB                              Sample strobe per band, one clock per sample
``band_sample_i``  in      NB x ``sn_raw_sample_t``        4-bit two's complement I (bits 7:4) and Q (3:0)
``band_gain_o``    out     NB x 8                          Gain word per band, to the front end
``host_a_req_i``   in      ``sn_axil_req_t``               Partition A page, AXI4-Lite requests
``host_a_rsp_o``   out     ``sn_axil_rsp_t``               Partition A page, AXI4-Lite responses
``host_b_req_i``   in      ``sn_axil_req_t``               Partition B page, AXI4-Lite requests
``host_b_rsp_o``   out     ``sn_axil_rsp_t``               Partition B page, AXI4-Lite responses
``lock_req_i``     in      ``sn_axil_req_t``               Lock page, AXI4-Lite requests
``lock_rsp_o``     out     ``sn_axil_rsp_t``               Lock page, AXI4-Lite responses
``mem_req_o``      out     ``sn_axi_req_t``                AXI4 manager to memory, requests
``mem_rsp_i``      in      ``sn_axi_rsp_t``                AXI4 manager to memory, responses
``irq_o``          out     2                               Level interrupt, bit 0 partition A, bit 1 B
``pps_o``          out     1                               Pulse per second
``time_mark_i``    in      1                               Time-mark input, asynchronous
=================  ======  ==============================  ==================================================

The AXI4-Lite pages use an 18-bit byte address and 32-bit data. Only aligned 32-bit accesses are
defined, and ``wstrb`` must be all ones. ``awprot`` and ``arprot`` are ignored. The AXI4 manager
uses a 40-bit address, 64-bit data and 4-bit IDs, issues INCR bursts of 8-byte beats with all byte
strobes set, and never crosses a 4 KB boundary within a burst.

The field order of each struct is the order of declaration, first field in the most significant
bits. A response field is defined only while the valid of its channel is high.

Partitions and Ownership
========================

Every channel, lane, band control, PPS output, measurement epoch setting and code memory region
is owned by partition A, partition B or neither, as the lock page says. A partition page can read
and write only what its partition owns, plus the status that both partitions may read. An access
to anything else is answered with SLVERR, changes nothing, is counted and raises the partition's
access error interrupt. Ownership changes on the lock page take effect at once for access checks.

Resets
======

``rst_ni`` resets the whole block. It is released through a reset synchronizer, so the block leaves
reset on the second rising edge of ``clk_i`` after ``rst_ni`` rises. No port accepts a transfer
while the logic behind it is in reset, band samples that arrive in reset are dropped, and the time
base starts when reset ends. Each partition also has a soft reset, described with the registers.

.. include:: interface/registers.rst

.. include:: interface/sample_path.rst

.. include:: interface/code.rst

.. include:: interface/lane.rst

.. include:: interface/channel.rst

.. include:: interface/tracking.rst

.. include:: interface/acquisition.rst

.. include:: interface/records.rst

.. include:: interface/dma.rst
