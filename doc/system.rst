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
``elver_top``, never re-wired) and attaches the front ends to its command
port and the drain engine to its capture drain port.

::

       SPI host                                 AHB bus          APB bus
   sck cs_n mosi | ^ miso                     (master port)    (slave port)
   +-------------v-+--------------------------------^-------------^-------+
   | elver_sys_top                                  |             |       |
   |  +-----------+  +-----+  +----------------+   |             |       |
   |  | spi_slave |=>| cmd |  |                |   |             |       |
   |  +-----------+  | arb |=>| elver_core     |   |             |       |
   |  +-----------+  |     |  | (sequencer     |  +v-------------v-----+ |
   |  | jtag_tap  |=>|     |  |  units, FIFO,  |  | elver_drain_top    | |
   |  +-----------+  +-----+  |  owner switch) |  | AHB master, APB    | |
   |                          |          drain |=>| regs, burst buffer | |
   |                          |  drain_req_i   |<-| drain_req_o        | |
   |                          |  drain_owner_o |->| drain_owner_i      | |
   |                          |  running_o     |->| seq_running_i      | |
   |                          +-------^----+---+  +---------+----------+ |
   |                     trig, ADC, DAC|    | running, error, | irq     |
   +-----------------------------------+----+-----------------+---------+
         front-end pins (as elver_top)    status pins          irq_o

2. Ports
========

All outputs are flop outputs.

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
``apb_*``                             drain engine APB slave port, PADDR[11:0]
``irq_o``                             drain engine interrupt
===================================== ============================================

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
attaches the drain engine at region 0 and, for now, no slave at regions 1 to
3, whose accesses the decoder completes as for 0x4 to 0xF.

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
memory test         the March BIST controller (program and capture memories)
=================== =============================================================
