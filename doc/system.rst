=========================
elver-seq system top
=========================

.. contents::
   :local:
   :depth: 1

1. Block diagram
================

``elver_sys_top`` is the sequencer core with its companion blocks attached,
with flat ports. It instantiates ``elver_core`` (the same core as
``elver_top``, never re-wired), attaches the front ends to its command port,
the drain engine to its capture drain port and the HK limit monitor, the
time sync and the memory BIST to its hooks (sequencer specification,
section 17), and puts one APB address decoder in front of the four register
slaves.

::

      SPI host     JTAG adapter                          APB master  AHB slave
       |   ^         |   ^                                     |         ^
   +---v---+---------v---+-------------------------------------v---------+---+
   | elver_sys_top                                                       |   |
   |  +-----------+  +---------+  cmd port  +--------------+  +--------+ |   |
   |  | spi_slave |=>| cmd_arb |===========>|              |  | apb_   | |   |
   |  +-----------+  |         |--abort_o-->| ext_stop_i   |  | dec    | |   |
   |  +-----------+  |         |     OR  +->|              |  +-+-+-+-++ |   |
   |  | jtag_tap  |=>|         |         |  |              |    | | | |  |   |
   |  +-----+-----+  +---------+         |  | elver_core   |  0x0| | | |  |   |
   |        |                            |  |              |     v | | |  |   |
   |        |                            |  | drain port   |<=>drain=+=+==+   |
   |        |                            |  |              |       | | |      |
   |        |                            |  | push_obs     |==>hkmon<+ | |      |
   |        |                            +--|--------------|---stop  0x1 |    |
   |        |                               | tload        |<=>tsync<--+ |    |
   |        |                               |              |       0x2   |    |
   |        +--MBIST start, result------------------------------>mbist<--+    |
   |                                        | mtest_prog,  |<=>  ^    0x3     |
   |                                        | mtest_cap    |     |            |
   |                                        | seq_busy_o   |-----+            |
   |                                        +--------------+                  |
   +--------------------------------------------------------------------------+

Every companion block is its own flat-port top (``elver_drain_top``,
``elver_hkmon_top``, ``elver_tsync_top``, ``elver_mbist_top``), instantiated
once; the numbers are the APB regions of section 5.

2. Ports
========

All outputs are flop outputs, but the APB response pins (PRDATA, PREADY,
PSLVERR), which are an AND-OR of the region slaves' response flops and the
decoder's own (section 5): no path from an input reaches them.

===================================== ============================================
ports                                 as
===================================== ============================================
``clk_i``, ``rst_ni``                 ``elver_top`` (sequencer specification,
                                      section 3)
``spi_*``                             ``elver_top``: SPI slave, mode 0
``jtag_*``                            JTAG TAP: TCK, TMS, TDI, TRST_N in, TDO
                                      and its enable out (JTAG front end
                                      specification, section 2)
``trig_i``, ``adc_*``, ``dac_*``      ``elver_top``: trigger, ADC bus, DAC
``running_o`` ... ``cap_avail_o``     ``elver_top``: status (running, error,
                                      fail, FIFO level non-zero)
``ahb_*``                             drain engine AHB master port (drain engine
                                      specification, section 2)
``apb_*``                             system APB slave port, PADDR[15:0], through
                                      the decoder to the register regions
                                      (section 5)
``irq_o``                             drain engine interrupt
``hk_alarm_o``, ``hk_irq_o``          HK limit monitor alarm and interrupt (HK
                                      monitor page, section 7)
``sync_i``                            time-sync pulse, asynchronous (time-sync
                                      page)
``tsync_irq_o``, ``tsync_desync_o``   time-sync interrupt and desynchronized
                                      status (time-sync page)
``bist_irq_o``                        memory BIST interrupt (memory BIST page)
===================================== ============================================

``TSYNC_NB_SECOND_DESYNC_P`` (default 60) sets the time sync's
NB_SECOND_DESYNC; ``FINE_DIV_P`` reaches the time sync as well as the core.

The drain engine's capture port, owner request and owner status and its
``seq_running_i`` are internal: they connect to the core's drain port,
``drain_req_i``, ``drain_owner_o`` and ``running_o``. The drain port's FIFO
clears are tied low: only the host controller clears the FIFO.

3. Command port
===============

The SPI slave and the JTAG TAP (``elver_jtag_tap``) share the core's
command byte port (``elver_cmd_if``) through the command-port arbiter
(``elver_cmd_arb``). All command-port wiring is in one block of
``rtl/sys/elver_sys_top.sv``. The JTAG front end specification has the TAP,
its CMD frames and the arbiter in full (sections 7 and 9); in short:

* One frame at a time: the first frame to start owns the port until it ends;
  frames are never interleaved.
* A frame started on the other transport while the port is owned, or in the
  cycle in which the owner's frame ends, is refused: its bytes reach no
  command, its end or framing error sets no FRAMING, every byte it sends
  (MISO or TDO) is 0xFF, and the arbiter's ``refused`` pulse makes the host
  controller set the sticky COLLISION flag (status byte 3 bit 7).
* Both starting in the same cycle: SPI wins, the JTAG frame is refused.
* The arbiter is combinational but for its owner register: every command
  latency is that of a lone front end (RUN: first pin action on edge 4 after
  the last SCK or TCK rise of the RUN byte, 5 for a SEL to a channel).
* JTAG STATUS (IR 0x3) reads 0xFF while the SPI slave owns the port.
* Cross-transport ABORT: a refused frame whose command byte (its first
  complete byte) is ABORT (0x31) still stops a running program, so that the
  safety command never depends on which transport is busy. The arbiter
  raises ``abort_o`` in the byte cycle of that byte; it drives the core's
  external stop request (section 6), so the pins reach the safe state on the
  next edge, as for an ABORT on the owning transport, and the state becomes
  STOPPED (sequencer specification, section 17). The rest of the frame is
  refused as any other, 0xFF is sent and COLLISION is set. An ABORT byte
  later in a refused frame is payload, not a command, and stops nothing.

``JTAG_IDCODE_P`` (default 0x1455_3001) sets the IDCODE register. With no
JTAG adapter, tie ``jtag_trst_ni`` low (the TAP stays in Test-Logic-Reset and
never starts a frame), ``jtag_tck_i`` low and ``jtag_tms_i`` and
``jtag_tdi_i`` high.

4. What attaches where
======================

================== ====================== ===================================
block              attaches to            page
================== ====================== ===================================
SPI slave          core command port      sequencer specification, section 12
drain engine       core capture drain     drain engine specification
                   port and owner switch
JTAG TAP, arbiter  core command port      section 3; JTAG front end
                                          specification
HK limit monitor   push observation,      HK monitor page
                   external stop, APB 0x1
time sync          time-load port, APB    time-sync page
                   0x2
memory BIST        memory test ports,     memory BIST page; JTAG front end
                   ``seq_busy_o``, APB    specification (MBIST instruction)
                   0x3, JTAG MBIST
================== ====================== ===================================

A host CLEAR_FIFO, a sequencer stop and the owner switch reach the drain
engine as described in the drain engine specification, section 10.

5. APB address map
==================

The system APB slave port has PADDR[15:0]. The APB decoder
(``elver_apb_dec``, ``rtl/sys/``) routes PSEL by PADDR[15:12] to one 4 KB
region; the region's slave sees PADDR[11:0] and keeps its own register
offsets. Every slave follows the drain engine's APB conventions (drain
engine specification, APB timing): word registers at PADDR[11:2], PREADY
high exactly in the cycle after the setup phase, PSLVERR for an unused
offset or an illegal write, PRDATA zero outside a read.

============ ================= ======================================== ==============
PADDR[15:12] region            slave                                    page
============ ================= ======================================== ==============
0x0          0x0000 - 0x0FFF   drain engine (``elver_drain_regs``)      drain engine
0x1          0x1000 - 0x1FFF   housekeeping limit monitor               HK monitor
0x2          0x2000 - 0x2FFF   external time sync                       time sync
0x3          0x3000 - 0x3FFF   March memory BIST                        memory BIST
0x4 - 0xF    0x4000 - 0xFFFF   none: the decoder completes the access   --
                               itself, PREADY in the cycle after the
                               setup phase with PSLVERR, PRDATA 0
============ ================= ======================================== ==============

The decoder gives each region its own PSEL and shares PENABLE, PWRITE,
PADDR[11:0] and PWDATA. It notes, on the edge that ends a setup phase, which
region took the access, and passes that region's PRDATA, PREADY and PSLVERR
to the master until the access completes (PREADY high in an access phase),
so a slave may add wait states; the other regions' responses never reach
the master. The response pins are an AND-OR of flops: the slaves' response
flops gated by the decoder's region flops, and the decoder's own
flop for an access no slave takes; nothing runs from an input to them.
``REGION_PRESENT_P`` marks the regions that have a slave; the system top
attaches a slave at each of regions 0 to 3 (the table above). A region
whose bit is clear is completed by the decoder as 0x4 to 0xF are.

An access to region 0x5 (no slave), setup phase in cycle s::

   cycle      s        s+1      s+2
   PSEL       1        1        0
   PENABLE    0        1        0
   PADDR      0x5xxx   0x5xxx   --
   PREADY     0        1        0        the decoder's flop, edge s+1
   PSLVERR    0        1        0
   PRDATA     0        0        0

6. Core hooks
=============

The sequencer specification, section 17, defines the four hooks of
``elver_core``; here they connect as follows.

=================== =============================================================
hook                connected to
=================== =============================================================
push observation    the HK limit monitor's record input
external stop       OR of the HK monitor's stop request and the command-port
                    arbiter's cross-transport ABORT (section 3)
time load           the time-sync block
memory test         the March BIST controller (program and capture memories); the
                    BIST's ``seq_running_i`` is the core's ``seq_busy_o``, so that a
                    RUN accepted in the cycle of a BIST start refuses the start
=================== =============================================================

7. Synthesis
============

``make synth BLOCK=elver_sys_top`` (OpenROAD flow to floorplan on IHP
SG13G2, slow corner, 20.345 ns, on every port an I/O delay of 20% of the
period maximum and 0 ns minimum, the SRAM macros of the sequencer
specification, section 15), run on 19 December 2026 on the tree of the last
``elver_top`` layout (README):

================================ ============================================
figure                           ``make synth BLOCK=elver_sys_top``
================================ ============================================
cells                            28,702: 28,699 standard cells and 3 SRAM
                                 macros
cell area                        524,210 um2 (131,389 um2 of it macros)
worst setup slack, slow corner   +9.289 ns
worst path                       program RAM read data (B_DOUT) through the
                                 fetch unit's predecode to the written flag
                                 of the word in flight: the no-bubble fetch
                                 path of the sequencer, 10.837 ns
================================ ============================================

Every block alone, from ``make synth BLOCK=<top>`` on an earlier tree
(before the minimum port delays, which do not change setup; not run again):

================= ======= =========== ========== ==================================
block             cells   area (um2)  WNS (ns)   worst path
================= ======= =========== ========== ==================================
elver_drain_top   6,741   109,717     +10.972    AHB response to the written count
elver_hkmon_top   7,104   92,375      +12.353    sample input to a violation counter
elver_tsync_top   5,252   64,447      +8.942     fine time input to the load value
elver_mbist_top   2,397   33,646      +13.373    capture read data to the test port
elver_jtag_top    437     7,092       +14.868    instruction register to tx_load
================= ======= =========== ========== ==================================

No path needs pipelining at this clock: the worst slack of the system top is
that of the sequencer alone (its routed figures are in the README), and
every companion block's worst path has more than 8 ns of slack before
placement. The system top has not been placed and routed
(``make pnr BLOCK=elver_sys_top`` exists, with a 1120 x 860 um core for
54% utilization, but was not run), so no routed figure is claimed for it.
The flow synthesizes without ABC, which leaves more cells than an optimized
mapping would (see the README).
