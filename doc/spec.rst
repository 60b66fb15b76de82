=====================================
elver-seq programmable test sequencer
=====================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

elver-seq is a small programmable test sequencer. A host loads a program of
up to 64 words over an SPI slave port and starts it; the sequencer then drives
an instrument analog front end with cycle-exact timing: eight science ADC
channels and one housekeeping input sharing a 14-bit bus through active-low
output enables, the ADC sample clock, a serial calibration DAC, and a 32-bit
coarse / 16-bit fine time base. Samples and time stamps are captured into a
64-record FIFO that the host streams back over the same SPI port.

The front-end pin set is the one of the LFR EQM top level (LPP VHDL IP
library): ``ADC_OEB_bar_CH``, ``ADC_OEB_bar_HK``, ``HK_SEL``, ``ADC_smpclk``,
``ADC_data``, ``DAC_SDO``, ``DAC_SCK``, ``DAC_SYNC``, ``DAC_CAL_EN``, and its
49.152 MHz instrument clock.

There is one clock, ``clk_i`` at 49.152 MHz (period 20.345 ns). All numbers in
this document are in cycles of ``clk_i`` unless they carry a unit.

Block diagram
-------------

::

              SPI host                                         trig_i
          sck cs_n mosi | ^ miso                                 |
   +--------------------v-+---------------------------------------v------+
   | elver_top       [sync x2]                                [sync x2]  |
   |  +-----------+  cmd port   +-----------+  run/abort  +------------+ |
   |  | spi_slave |<===========>| host_ctrl |============>| seq_exec   | |
   |  +-----------+             | status    |<============|            | |
   |                            | streaming |  prog port  +-----^------+ |
   |                            |           |=====+             | instr  |
   |                            +--^-----^--+     |       +------+-----+ |
   |                     cap read  |     | time   +------>| seq_fetch  | |
   |  +-----------+================+     |                | prog RAM   | |
   |  | cap_fifo  |<=== cap push ====+   |                +------------+ |
   |  |   RAM     |                  |   |  +-----------+                |
   |  +-----------+                  +---|--| seq_exec  |--> CAL_EN      |
   |                     +-----------+   +--| timebase  |                |
   |                     | timebase  |=====>|           |                |
   |                     +-----------+      +--+-----+--+                |
   |                                   adc cmd |     | dac cmd           |
   |                        +-----------+      |     |   +-----------+   |
   |  ADC_data[13:0] ------>| adc_port  |<-----+     +-->| dac_ser   |   |
   |  OEB_CH[7:0] OEB_HK <--|           |              |           |   |
   |  HK_SEL[1:0] smpclk <--+-----------+              +-----------+   |
   |                                     DAC_SDO DAC_SCK DAC_SYNC      |
   +---------------------------------------------------------------------+

Units
-----

===================== ======================================================
unit                  function
===================== ======================================================
``elver_pkg``         parameters, opcodes, error codes, record tags, status
                      layout, types
``elver_sync``        two-flop synchronizer wrapper (the only one)
``elver_ram_1r1w``    RAM wrapper: one write port, one synchronous read port
``elver_spi_slave``   SPI mode 0 bit engine, byte assembly, MISO shifting,
                      frame start and end, framing error
``elver_host_ctrl``   host command decoder, status and host sticky flags,
                      program word writes and reads, RUN, ABORT, time load and
                      read, capture streaming
``elver_seq_fetch``   PC, program RAM, written-word and ENDLOOP maps,
                      predecode, the two-level loop stack, idle prefetch
``elver_seq_exec``    issue and execution of every instruction, run state,
                      run-scoped flags, CMPW, CAL_EN, record building and the
                      only FIFO push
``elver_adc_port``    output enables with break-before-make, HK_SEL, sample
                      clock, bus capture
``elver_dac_ser``     SYNC-framed DAC serializer
``elver_timebase``    prescaler, fine and coarse counters, atomic load
``elver_cap_fifo``    64-record capture FIFO, drop-newest, speculative take,
                      commit and rewind
``elver_capr_switch`` capture read owner switch: host streamer or drain
                      engine
``elver_core``        every unit above but the SPI slave, wired; command port
                      and drain read port as interface ports
``elver_top``         the SPI slave and the core, flat ports, wiring only
===================== ======================================================

Interfaces between units (SystemVerilog interfaces with modports, one per
file, ``rtl/elver_*_if.sv``):

================== ===================== ===================================
interface          between               carries
================== ===================== ===================================
``elver_cmd_if``   spi_slave, host_ctrl  byte-stream command port: frame
                                         start, tx load and byte, rx byte,
                                         frame end, framing error
``elver_prog_if``  host_ctrl, seq_fetch  program word write, word read
``elver_ctrl_if``  host_ctrl, seq_exec   RUN, ABORT, clear; state, error,
                                         run-scoped flags and counters
``elver_instr_if`` seq_fetch, seq_exec   predecoded instruction, issue,
                                         flush
``elver_adc_if``   seq_exec, adc_port    select and sample requests, safe,
                                         current source, captured sample
``elver_dac_if``   seq_exec, dac_ser     frame start and word, safe, busy
``elver_time_if``  timebase, users       fine, coarse, prescaler; load
``elver_push_if``  seq_exec, cap_fifo    record push, pair first and second
``elver_capr_if``  cap_fifo, owner       head, take, commit, rewind, clear,
                   switch, host_ctrl,    level, overflow, dropped count,
                   drain engine          pending, flush
================== ===================== ===================================

The command port is transport independent: the JTAG front end drives the
same ``elver_cmd_if`` in the system top, through a command-port arbiter that
reports a refused frame on the port's ``refused`` pulse (section 12). The
capture read port reaches the FIFO through the owner switch (section 8); its
drain side is the port of the AHB drain engine and is idle in ``elver_top``.

2. Conventions
==============

*Edge n* is the n-th rising edge of ``clk_i``. *Cycle n* is the clock period
that follows edge n: a flop written on edge n shows its new value during
cycle n. A combinational decision "in cycle n" takes effect on edge n+1.

The sequencer has three pipeline stages, F (address to the program RAM), D
(word out of the RAM, predecoded) and X (execute). An instruction *issues* on
the edge on which it enters X, its *issue edge* E. Its first-cycle pin
effects appear on E: the decision is made in cycle E-1 and the peripheral
output flops take it on E. An instruction that takes N cycles occupies X in
cycles E .. E+N-1 and the next instruction issues on edge E+N.

Latencies from an asynchronous input are counted as core clock edges after
the input changes, up to and including the edge that changes the pin.

3. Pins
=======

All outputs come straight from a flop. The reset value is the safe state.

================== === ===== ========== ============== ======================
port               dir width reset      reference name notes
================== === ===== ========== ============== ======================
``clk_i``          in  1     --         clk49_152MHz   49.152 MHz
``rst_ni``         in  1     --         --             synchronous, active
                                                       low, synchronous to
                                                       clk_i
``spi_sck_i``      in  1     --         --             async, 2-flop sync
``spi_cs_ni``      in  1     --         --             async, 2-flop sync
``spi_mosi_i``     in  1     --         --             async, 2-flop sync
``spi_miso_o``     out 1     0          --             changes on edges
``spi_miso_oe_o``  out 1     0          --             high while CS_n is
                                                       low (synchronized)
``trig_i``         in  1     --         --             async, 2-flop sync
``adc_data_i``     in  14    --         ADC_data       registered once at
                                                       the capture edge
``adc_oeb_ch_no``  out 8     all 1      ADC_OEB_bar_CH active low, one-hot
``adc_oeb_hk_no``  out 1     1          ADC_OEB_bar_HK active low
``adc_hk_sel_o``   out 2     0          HK_SEL         housekeeping mux
``adc_smpclk_o``   out 1     0          ADC_smpclk     sample clock
``dac_sdo_o``      out 1     0          DAC_SDO        serial data
``dac_sck_o``      out 1     0          DAC_SCK        idle low
``dac_sync_no``    out 1     1          DAC_SYNC       frame, active low
``dac_cal_en_o``   out 1     0          DAC_CAL_EN     calibration enable
``running_o``      out 1     0          --             sequencer running
``error_o``        out 1     0          --             state is ERROR
``fail_o``         out 1     0          --             sticky FAIL flag
``cap_avail_o``    out 1     0          --             FIFO level non-zero
================== === ===== ========== ============== ======================

Input timing: every input but ``adc_data_i`` may change at any time;
``adc_data_i`` must be stable from the sample-clock rising edge plus the
ADC's conversion and output-enable time until the capture edge (section 9).

4. Parameters
=============

Parameters are localparams of ``elver_pkg`` and module parameters of the
units that use them, defaulting to the package values. The top-level tests
run at the defaults and at two other sets: CONV_CYCLES 8, DAC_FRAME_LEN 20,
DAC_DIV 4 (FINE_DIV 750), and DAC_FRAME_LEN 12, FINE_DIV 5 (CONV_CYCLES 16,
DAC_DIV 2). CAP_DEPTH runs at its default only.

================= ======= ================ =================================
parameter         default legal range      meaning
================= ======= ================ =================================
``PROG_DEPTH``    64      64 (fixed)       program words; the ISA's 6-bit
                                           addresses and loop offsets
``PROG_WIDTH``    24      24 (fixed)       program word width
``WAIT_W``        20      20 (fixed)       WAIT and WAIT_TRIG field width
``LOOP_CNT_W``    16      16 (fixed)       loop count width
``CONV_CYCLES``   16      4 .. 64, even    sample-clock edge to capture edge
``CAP_DEPTH``     64      power of 2, 4+   capture records
``DAC_FRAME_LEN`` 16      8 .. 20          DAC frame bits
``DAC_DIV``       2       2 .. 16, even    DAC SCK = clk / DAC_DIV
``FINE_DIV``      750     2 .. 1024        cycles per fine tick
================= ======= ================ =================================

49.152 MHz / 750 = 65,536 fine ticks a second: the fine counter wraps once a
second and carries into the coarse (seconds) counter.

5. Instruction set
==================

Encoding
--------

Words are 24 bits. The major opcode is bits [23:20]; LOOP uses the 2-bit
prefix ``11`` in [23:22] and so takes one quarter of the code space.
Reserved bits (``rsv``) must be zero, else the word is illegal.

====== ========== ============================================ ===============
major  mnemonic   fields                                       X cycles
====== ========== ============================================ ===============
0x0    (illegal)  the all-zero word is illegal                 --
0x1    WAIT n     [19:0] n                                     n + 1
0x2    WAIT_TRIG  [19:0] timeout t, 0 = forever                1 .. t
0x3    WAIT_TIME  [19:16] rsv, [15:0] fine target              1 ..
0x4    SEL        [19:4] rsv, [3:0] source                     1
0x5    SAMPLE     [19:1] rsv, [0] nocap                        CONV_CYCLES+1
0x6    DACW       [19:0] data; bits [19:DAC_FRAME_LEN] rsv     (LEN+2)*DIV
0x7    CMPW       [19:14] rsv, [13:0] low bound                1
0x8    CMPW_HI    [19:14] rsv, [13:0] high bound (operand)     1
0x9    CTRL       [19:3] rsv, [2:0] op                         1 or 2
0xA    ENDLOOP    [19:0] rsv                                   0 (folded)
0xB    (illegal)  reserved major code                          --
0xC-F  LOOP       [21:16] end offset k, [15:0] count n         1
====== ========== ============================================ ===============

CTRL operations ([2:0]): 0 = HALT (1 cycle), 1 = TSTAMP (2 cycles),
2 = CAL off (1), 3 = CAL on (1); 4..7 are illegal.

SEL sources ([3:0]): 0..7 = CH0..CH7, 8..11 = HK0..HK3, 15 = none;
12..14 are illegal.

NOP is WAIT 0 (``0x100000``). HALT is ``0x900000``.

Cycle counts at the default parameters: SAMPLE 17, DACW 36, TSTAMP 2,
CMPW 2 (one per word), every other fixed instruction 1, WAIT n n+1.

Illegal words
-------------

A word is illegal when its major code is 0x0 or 0xB, a reserved bit is set,
a SEL source is 12..14, or a CTRL op is 4..7.

Instruction timing
------------------

E is the issue edge. Pin effects relative to E:

**SEL src** (1 cycle). If src differs from the current source: on E every
OE goes high and, if src is HK0..HK3, HK_SEL takes its index; on E+1 the
OE of the new source goes low (none: all stay high). If src equals the
current source nothing changes. The current source becomes src on E. A SEL
of another source that issues on E+1 overrides the pending OE low
(break-before-make holds for back-to-back SELs), and so does a stop on E+1
(a SEL followed by HALT never enables its source). A SEL of the current
source on E+1 changes nothing: the pending OE low stands. HK_SEL changes
only on a SEL to an HK source.

::

   edge        E-1   E     E+1   E+2
   clk        _/~\__/~\__/~\__/~\__
   OEB old    ______/~~~~~~~~~~~~~~   (old source released on E)
   OEB new    ~~~~~~~~~~~~\________   (new source enabled on E+1)
   HK_SEL     =====X=============     (HK source only, on E)

**SAMPLE [nocap]** (CONV_CYCLES + 1 cycles). Needs a selected source, else
error NO_SOURCE (the SAMPLE does not issue). The sample clock rises on E and
falls on E + CONV_CYCLES/2. ``adc_data_i`` is registered on E + CONV_CYCLES
(the value present in cycle E + CONV_CYCLES - 1). In the last cycle,
E + CONV_CYCLES, the record is pushed (unless nocap) and the last-sample
register used by CMPW takes the sample (with or without nocap).

::

   edge       E     E+8   E+16  E+17
   smpclk   __/~~~~~~\____________
   capture              ^ (bus registered on E+16)
   push                 [cycle E+16]  next issue on E+17

The record's tag is the source, its payload the fine time of cycle E and the
sample (section 8).

**DACW d** ((DAC_FRAME_LEN + 2) * DAC_DIV cycles). With H = DAC_DIV/2 and
L = DAC_FRAME_LEN, bit i (i = 0 is the MSB, d[L-1]):

* SYNC falls on E and SDO takes bit 0 on E; SCK is low.
* SCK rises on E + (2i+1)H and falls on E + (2i+2)H, for i = 0 .. L-1.
* SDO takes bit i on E + (2i+1)H for i = 1 .. L-1 (on SCK's rising edge).
* The DAC samples SDO on SCK's falling edge (SPI mode 1: CPOL 0, CPHA 1).
* SYNC rises and SDO goes low on E + (2L+1)H. The instruction ends in cycle
  E + (2L+4)H - 1, so SYNC stays high at least 3H cycles between frames.

::

   DAC_DIV=2, L=16:  E    E+1  E+2  E+3  E+4       E+32 E+33      E+36
   SYNC      ~~~~~~~~\___________________________________/~~~~~~~~~~~\__
   SCK       ___________/~~~\___/~~~\___ ... __/~~~\____________________
   SDO       ========X b15     X b14     X ...  b0     X 0
   sample                  ^         ^               ^ (falling edges)

**CAL on / CAL off** (1 cycle). CAL_EN takes the value on E.

::

   edge       E-1   E     E+1
   CAL_EN   ______/~~~~~~~~~~~   (CAL on; CAL off falls on E)
   next                  ^ next instruction issues on E+1

**WAIT n** (n + 1 cycles). No pin effect.

::

   edge       E     E+1  ...  E+n   E+n+1
   X          [WAIT n.............] next issues on E+n+1

**WAIT_TRIG t**. The trigger is ``trig_i`` through a two-flop synchronizer;
a rising edge is *detected* in cycle c when the synchronized trigger is high
in cycle c and was low in cycle c-1. WAIT_TRIG ends in the first cycle
c >= E with a detected rising edge and the next instruction issues on c+1.
With t > 0 and no rising edge detected in cycles E .. E+t-1 it ends in cycle
E+t-1 and sets the sticky TRIG_TIMEOUT flag on E+t. t = 0 waits forever
(until ABORT).

::

   edge        1     2     3           (counted from the trig_i rise)
   trig_i   _/~~~~~~~~~~~~~~~~~~~
   sync 1     ___/~~~~~~~~~~~~~~~   first synchronizer flop, edge 1
   sync 2     _________/~~~~~~~~~   second flop, edge 2: rise detected in
                                    cycle 2
   next pin   _______________/~~~   next instruction's first pin effect on
                                    edge 3 (4 for a SEL's OE)

**WAIT_TIME f**. Let fine(c) be the fine time in cycle c. A target is
*reached* in cycle c when (fine(c) - f) mod 2^16 < 2^15. In cycle E: if
fine(E) = f, or fine(E) is reached and not equal (LATE: the sticky LATE
flag is set on E+1), the instruction ends in cycle E. Otherwise it ends in
the first later cycle c in which f is reached, and the next instruction
issues on c+1: one edge after the edge on which the fine counter takes the
value f. A target across the 0xFFFF to 0x0000 wrap is in the future and
completes after the coarse increment. A host LOAD_TIME while waiting is
covered by the same rule (the wait ends in the first cycle the loaded time
has reached the target; it is not LATE); a load through the time-load port
that jumps past the target is LATE (section 17).

::

   edge       T     T+1               (fine counter takes f on edge T)
   fine     ==X f    X====
   X        [WAIT_TIME..] next issues on T+1

**LOOP n, k** (1 cycle). No pin effect; see section 6.

::

   cycle      E      E+1    ...
   X          [LOOP] body word (n >= 1) or the word after ENDLOOP (n = 0)

**ENDLOOP** (0 cycles). Never enters X.

**TSTAMP** (2 cycles). Coarse, fine and prescaler of cycle E are latched
together. A coarse record is pushed in cycle E and a fine record in cycle
E+1, as one atomic pair (section 8).

::

   cycle      E              E+1             E+2
   X          [TSTAMP ...........]           next instruction issues
   push       coarse(E)      fine(E), presc(E)

**CMPW lo / CMPW_HI hi** (2 cycles, one per word). The first word issues on E
and latches lo; the operand word issues on E+1 and in cycle E+1 compares the
last-sample register s: fail when s < lo or s > hi (lo > hi always fails).
On a fail, on edge E+2: the sticky FAIL flag and ``fail_o`` are set, the
fail count increments (saturating at 0xFFFF), and if no fail was recorded
since the flags were last cleared the first-fail PC takes the address of the
CMPW word. The last-sample register is cleared to 0 by RUN.

::

   cycle      E          E+1          E+2
   X          [CMPW lo]  [CMPW_HI hi] next instruction issues
   compare               s vs lo, hi
   fail_o                             rises on E+2 on a fail

**HALT**. On its issue edge E the pins go to the safe state, ``running_o``
falls and the state becomes DONE.

::

   edge        E-1   E
   running_o  ~~~~~~~\______    pins safe and state DONE on E
   OEs, CAL   ==X====X safe

6. Zero-overhead loops
======================

``LOOP n, k`` at address p opens a loop whose body is p+1 .. p+k-1 and whose
ENDLOOP is the word at p+k. The body runs n times. The fetch unit resolves
loops from counts alone, so it never speculates.

* At predecode of LOOP the fetch unit pushes (start p+1, end p+k, count n)
  onto a two-entry loop stack (n >= 1 and k >= 2).
* The next-address logic compares the next fetch address with the innermost
  active loop end. At the end, the fetch redirects to the loop start while
  iterations remain, else pops the loop and continues at end+1, which is
  compared with the outer loop end in the same cycle: two ENDLOOPs in a row
  cost nothing.
* ENDLOOP words are never fetched at a loop end; they cost zero cycles at
  either level.
* LOOP with n = 0 skips its body in LOOP's own cycle: the next instruction is
  the one after its ENDLOOP (again compared with an outer end).
* An empty body (k = 1) costs nothing: LOOP takes its one cycle and the next
  instruction is at p+2, whatever n.
* LOOP itself takes one X cycle; no instruction ever waits on fetch.

Loop errors (each rides with the LOOP word or the offending word):

================================================ ================
condition                                        error
================================================ ================
a LOOP predecoded while two loops are active     LOOP_DEPTH
the word at p+k is not ENDLOOP, or p+k > 63      STRUCT
an inner loop end not before the outer loop end  STRUCT
an ENDLOOP word fetched (not at an active end)   STRUCT
================================================ ================

The fetch unit keeps a map of which words are ENDLOOP (written with the
program) so that a LOOP's end is checked at LOOP predecode, even when n = 0.
Only the legal ENDLOOP word ``0xA00000`` counts: an ENDLOOP code with reserved
bits set at p+k makes the LOOP a STRUCT error.

"Follows" for CMPW and CMPW_HI means fetch order: a CMPW as the last body
word of a loop whose last iteration falls through to a CMPW_HI after the
ENDLOOP is a valid pair; on an iteration that redirects to the loop start it
is a STRUCT error.

Example: a 2 x 3 nest with two ENDLOOPs in a row takes exactly
1 + 2 * (1 + 3 * 1) = 9 cycles for ``LOOP 2; LOOP 3; NOP; ENDLOOP;
ENDLOOP``.

7. Predecode errors, run and stop
=================================

Errors found in predecode ride with the word and take effect only when that
word would issue: a HALT followed by garbage halts cleanly. A word that
carries an error has no effect on the loop stack or the next fetch address.

=========== ==== ============================================================
error       code raised when the word that would issue ...
=========== ==== ============================================================
NONE        0x0  --
ILLEGAL     0x1  is an illegal word (section 5)
LOOP_DEPTH  0x2  is a LOOP at a third nesting level
STRUCT      0x3  breaks the loop structure (section 6), is a CMPW_HI that
                 does not follow a CMPW, or follows a CMPW and is not a
                 CMPW_HI
UNWRITTEN   0x4  was never written since reset
PC_OVERFLOW 0x5  lies past the last word (address 64)
NO_SOURCE   0x6  is a SAMPLE with no source selected (found at issue)
=========== ==== ============================================================

Priority when several apply: PC_OVERFLOW, UNWRITTEN, ILLEGAL, STRUCT,
LOOP_DEPTH, NO_SOURCE. A RUN whose instruction 0 is faulty goes straight to
ERROR (a HALT at 0: to DONE) on the edge after the RUN byte cycle;
``running_o`` does not rise. The error PC is the address of the faulting word
(64 for PC_OVERFLOW).

Error halt: the faulting word does not issue. On the edge on which it would
have issued the pins go to the safe state, ``running_o`` falls, ``error_o``
rises, the state becomes ERROR and the error code and PC are recorded.

Run states
----------

::

           reset            RUN accepted            HALT
   +-------+  +------+  ------------------> +---------+ ------> +------+
   | reset |->| IDLE |                      | RUNNING |         | DONE |
   +-------+  +------+  <----------+        +---------+ ------> +------+
                                   |           | | |   error   | ERROR |
                 RUN from DONE, ERROR,         | | +---------> +-------+
                 ABORTED, STOPPED starts       | |  ABORT      |ABORTED|
                 again at 0                    | +-----------> +-------+
                                               |  external     |STOPPED|
                                               +-------------> +-------+
                                                  stop request

========= ==== ==========================================================
state     code meaning
========= ==== ==========================================================
IDLE      0    after reset
RUNNING   1    a program runs
DONE      2    stopped by HALT
ERROR     3    stopped by an error
ABORTED   4    stopped by ABORT
STOPPED   5    stopped by the external stop request (section 17): a
               companion block's stop, or an ABORT sent on a transport
               that a command-port arbiter refused
========= ==== ==========================================================

Idle prefetch: while not running the fetch unit holds word 0 in D and its
successor in flight, refreshed after every program write or read and after
every stop, so that instruction 0 issues on the edge after the cycle in which
RUN is decoded. The refresh completes in the cycle after a stop edge; RUN is
therefore refused with BUSY while RUNNING and in the one cycle after the edge
on which the sequencer stops.

RUN clears FAIL, LATE, TRIG_TIMEOUT, the error code and PC, the fail count,
the first-fail PC and the last-sample register, selects no source, and
keeps the FIFO and the host flags.

Safe state
----------

Every OE high, sample clock low, SYNC high, DAC SCK low, SDO low, CAL_EN
low, no source selected. HK_SEL keeps its value (it changes no enable). It is
the reset state and the state after every stop.

* Reset: on the first edge on which ``rst_ni`` is sampled low.
* ABORT: on the edge after the cycle in which the ABORT byte is complete
  (edge 4 after the last SCK rising edge of the byte, section 12). ABORT
  while not running changes nothing. A DAC frame cut by ABORT before its last
  SCK falling edge is left incomplete with SYNC high; the DAC ignores it. A
  stop after the last falling edge only raises SYNC early: the word is
  complete (a stop on the edge of the last fall leaves it undefined). A SAMPLE cut by ABORT
  pushes no record.
* External stop request (section 17): on the edge after a cycle in which
  the request is high while RUNNING, with the same rules as ABORT (state
  STOPPED).
* HALT, error: on the edge on which HALT or the faulting word issues.

ABORT decoded in cycle A: everything of cycle A takes effect as usual
(pushes, flags, counters); from edge A+1 the sequencer is stopped: no issue,
no capture on edge A+1 or later, no push and no flag. One exception keeps a
TSTAMP pair atomic: if its coarse record was pushed in cycle A, its fine
record is still pushed in cycle A+1. ABORT wins over a HALT or an error halt
decided in the same cycle (state ABORTED; the error code and PC are not
recorded). The external stop request acts as ABORT in every respect but the
state it leaves (STOPPED); an ABORT decoded in the same cycle wins
(ABORTED).

8. Capture records and FIFO
===========================

Record format
-------------

A record is 40 bits, sent as 5 bytes, byte 0 first, each MSB first.

============ ======== ======================================================
bits         field    value
============ ======== ======================================================
[39:36]      tag      0..7 CH0..CH7, 8..11 HK0..HK3, 12 TS_COARSE,
                      13 TS_FINE, 14..15 reserved
[35]         VALID    1 for every record from the FIFO
[34]         DROPPED  records were dropped just before this one
[33:32]      rsv      0
[31:0]       payload  see below
============ ======== ======================================================

============ ===============================================================
record       payload
============ ===============================================================
sample       [31:16] fine time of the issue cycle E, [15:14] 0,
             [13:0] sample
TS_COARSE    [31:0] coarse time
TS_FINE      [31:16] fine time, [15:10] 0, [9:0] prescaler
============ ===============================================================

When the FIFO is empty the streamed record is all zero (VALID clear).

FIFO
----

* CAP_DEPTH = 64 records. The *level* is the committed occupancy: records
  pushed and not yet committed (a record being sent counts).
* One push per cycle at most, always from ``elver_seq_exec``.
* A push is accepted when level - c < CAP_DEPTH, where c = 1 if a commit
  happens in the same cycle. Otherwise the record is dropped: the sticky
  OVERFLOW flag is set and the dropped count (16 bits, saturating) grows by
  one. The next accepted record carries DROPPED.
* A TSTAMP pair is accepted at its first push when level - c <= CAP_DEPTH-2;
  otherwise both its records are dropped, even if space frees before the
  second push: OVERFLOW is set and the dropped count grows by 2 in the cycle
  of the coarse push. DROPPED is carried by the coarse record.
* A clear in the cycle of a coarse push discards both records of the pair
  (not counted as dropped); a clear in the cycle of the fine push discards the
  fine record with the rest of the FIFO.
* A record pushed in cycle c can be taken from cycle c+2 on (the head of the
  FIFO is first-word-fall-through from a synchronous RAM).
* Owner switch: the read side belongs to the host streamer (after reset) or
  to a drain engine, on the request of a register of the drain engine. The
  owner changes on an edge after a cycle in which no record is taken and
  uncommitted (``pending`` low) and the owner does not take. The reader that
  does not own the FIFO sees it empty (head not valid, record zero), so host
  streaming then sends all-zero records; its take, commit and rewind are
  ignored. Level, overflow, dropped count and ``flush`` (a CLEAR_FIFO or a
  cycle of memory test, section 17: every taken record is gone) reach both
  readers; CLEAR_FIFO and CLEAR_FLAGS come from the host controller only.
  In ``elver_top`` the host always owns the FIFO.
* Read side: *take* reads the head and advances a speculative read pointer;
  *commit* removes the oldest taken record; *rewind* returns the read
  pointer to the oldest uncommitted record; *clear* empties the FIFO (a push
  in the same cycle is discarded) and clears the pending DROPPED mark.

Sustainable rates
-----------------

Streaming sends one record per 40 SCK cycles. At SCK = clk/4 = 12.288 MHz
that is 160 core cycles per record, 307,200 records per second.

============================== ============= ==========================
capture pattern                record period no overflow?
============================== ============= ==========================
continuous, period >= 160      >= 160 cycles yes, indefinitely
SAMPLE + WAIT 142 in a loop    160 cycles    yes (307,200 records/s)
burst of B records, any rate   P             yes at every stream phase
                                             if B - D <= 64, D below;
                                             70 records at P = 17
SAMPLE back to back            17 cycles     no: 2.89 M records/s
TSTAMP back to back            2 cycles      no
============================== ============= ==========================

Arithmetic: with a period P >= 160 the host commits one record every 160
cycles while at most one record arrives, so the level never grows past 2
(the record being sent plus one waiting).

A burst of B records at period P < 160 into an empty FIFO, the host
streaming without a break: by the FIFO rules above the first record can be
taken from two cycles after its push, at the next record boundary, so up to
161 cycles after the push; it is committed 160 cycles after its take, and
from then on one record is committed every 160 cycles. The last push comes
(B-1)*P cycles after the first, and at least

::

   D = max(0, floor(((B-1)*P - 161) / 160))

records are committed up to and including its cycle, whatever the phase of
the stream (a commit in the cycle of a push frees its slot). The burst fits
at every phase of the stream if B - D <= 64. At the maximum SAMPLE rate
(P = 17) that is 70 records: 70 - floor((69*17 - 161)/160) = 70 - 6 = 64.
A burst of 71 drops its last record at 91 of the 160 phases of the stream.
With a stream of R cycles a record instead of 160 (JTAG page) the same
rules give D = max(0, floor(((B-1)*P - R - 1) / R)). The ``make test`` case
``overflow_drain`` measures the drain rate.

9. ADC port
===========

* One-hot active-low enables for CH0..CH7 and HK; never two low. The pins
  leave the safe state only through SEL.
* Break-before-make: the old enable rises on SEL's issue edge, the new one
  falls one edge later.
* The sample clock is high for CONV_CYCLES/2 cycles from SAMPLE's issue edge.
* ``adc_data_i`` is registered once, CONV_CYCLES edges after the sample-clock
  rising edge. It is not synchronized: the ADC protocol guarantees that the
  enabled source drives a stable conversion result by then.

What the block assumes of the ADC: the enabled source drives the bus within
CONV_CYCLES - 1 cycles of the sample-clock rising edge (or of its enable,
whichever is later) and holds it while enabled.

10. DAC serializer
==================

A SYNC-framed word of DAC_FRAME_LEN bits, MSB first, SCK = clk / DAC_DIV,
idle low, data changing on SCK's rising edge and sampled by the DAC on its
falling edge (section 5 gives the waveform). SYNC rises half an SCK period
after the last falling edge. ABORT and reset return SYNC high, SCK low and
SDO low on their edge, leaving the frame incomplete.

11. Time base
=============

* A prescaler counts 0 .. FINE_DIV-1. In a cycle in which it holds
  FINE_DIV-1, on the next edge it returns to 0 and the fine counter
  increments; when the fine counter wraps from 0xFFFF to 0, the coarse
  counter increments on the same edge.
* Reset: all zero. The time base runs whether or not a program runs.
* A load in a cycle in which a tick is due wins: the tick is lost.
* Two load sources: the host's LOAD_TIME and the time-load port of
  section 17 (a companion block, ``elver_top`` ties it off). Priority on one
  edge: host LOAD_TIME, then the time-load port, then the tick. At most one
  of them acts on an edge; the losers are lost, and the port's
  ``host_load`` tells the companion that its load of that cycle was lost.
* Load (host LOAD_TIME): on the edge after the cycle in which the command's
  last byte is complete, coarse and fine take the loaded value and the
  prescaler restarts at 0. The first fine increment follows FINE_DIV edges
  later.
* Read (host READ_TIME) returns coarse and fine as they are in the cycle in
  which the command byte is complete.

12. Host command port
=====================

SPI
---

Mode 0 (CPOL 0, CPHA 0), MSB first, full duplex, one command per CS-low
frame. ``spi_sck_i``, ``spi_cs_ni`` and ``spi_mosi_i`` pass through two-flop
synchronizers of the same depth, so that MOSI stays aligned with SCK. In
the cycle in which the synchronized SCK is high and was low the previous
cycle (a *detected rising edge*), with the synchronized CS_n low:

* the synchronized MOSI bit is shifted in;
* after the eighth bit the received byte is complete: it is presented to the
  host controller in the next cycle (the *byte cycle*);
* MISO advances on the same edge: to the next bit of the current byte, or,
  after the eighth bit, to the MSB of the next byte to send.

The synchronizer and edge-detect flops reset to SCK 0, CS_n 1 (no frame)
and MOSI 0; the trigger's to 0, so a trigger held high through reset is a
rising edge two cycles after reset.

An SCK rise detected in the same cycle as the CS_n fall breaks the CS setup
time; the design does not count it as a bit (undefined for the host).

A detected CS_n fall starts a frame: the bit count clears and MISO takes the
MSB of the first byte. A detected CS_n rise ends it: at a byte boundary it is
a frame end, mid-byte it is a framing error. ``spi_miso_oe_o`` rises with
the first MISO bit, on the edge after the cycle in which the CS_n fall is
detected, and falls on the edge after the cycle in which the CS_n rise is
detected; MISO goes low on that edge and stays low outside a frame.

Timing requirements on the host (T = 20.345 ns):

======================================= ========== =========
requirement                             cycles     ns
======================================= ========== =========
SCK period                              >= 4       >= 81.4
SCK high time, SCK low time             >= 2       >= 40.7
MOSI setup before SCK rise              >= 1       >= 20.3
MOSI hold after SCK rise                >= 2       >= 40.7
CS_n fall to first SCK rise (setup)     >= 4       >= 81.4
last SCK fall to CS_n rise (hold)       >= 1       >= 20.3
CS_n high time between frames           >= 4       >= 81.4
host samples MISO at SCK rise; MISO     <= 3 after <= 61.0
changes after an SCK rise               the rise
======================================= ========== =========

At SCK = clk/4 MISO is valid at least one cycle before the host samples it.
The bit shifted in is MOSI as the first synchronizer flop caught it on the
edge on which that flop first caught SCK high. An SCK rise in that flop's
aperture can resolve late, so that SCK is caught one edge later, and MOSI
must still hold then: hence a hold of two cycles. A mode-0 host that changes
MOSI at the SCK fall meets it through the SCK high time.

Frame layout
------------

Byte 0 is the command. MISO sends the *status summary* in bytes 0 and 1
(byte 1 is the turnaround while the command is decoded). Response data starts
at byte 2, or at byte 3 for responses that depend on a payload byte. MISO
bytes not listed are 0x00. Extra MOSI bytes after a complete command are
ignored.

Status summary byte:

===== =======================================================
bits  meaning
===== =======================================================
[7:5] state (IDLE 0, RUNNING 1, DONE 2, ERROR 3, ABORTED 4, STOPPED 5)
[4]   CAP_AVAIL: FIFO level non-zero
[3]   FAIL
[2]   OVERFLOW
[1]   LATE or TRIG_TIMEOUT
[0]   FRAMING, BUSY, BAD_CMD or COLLISION
===== =======================================================

The summary is sampled in the cycle in which its byte is loaded for sending.

Commands
--------

=========== ==== ============================ ========================= =======
command     code MOSI after byte 0            MISO from byte 2          acts
=========== ==== ============================ ========================= =======
NOP         0x00 --                           --                        --
READ_ID     0x01 --                           0x45 0x53 0x01 0x00       --
WRITE_WORD  0x10 addr, w[23:16], w[15:8],     --                        byte 4
                 w[7:0]
READ_WORD   0x11 addr                         0x00, w[23:16], w[15:8],  byte 1
                                              w[7:0]
READ_STATUS 0x20 --                           status bytes 0..9         byte 0
READ_TIME   0x21 --                           coarse [31:24] .. [7:0],  byte 0
                                              fine [15:8], [7:0]
RUN         0x30 --                           --                        byte 0
ABORT       0x31 --                           --                        byte 0
LOAD_TIME   0x40 coarse 4 bytes, fine 2 bytes --                        byte 6
                 (MSB first)
STREAM      0x50 --                           records, 5 bytes each     byte 0
CLEAR_FLAGS 0x60 --                           --                        byte 0
CLEAR_FIFO  0x61 --                           --                        byte 0
=========== ==== ============================ ========================= =======

A command acts in the byte cycle of the byte in the "acts" column; its
effect appears on the next edge. In detail:

* While the memory test port owns the memories (section 17), RUN,
  WRITE_WORD and READ_WORD are refused with BUSY exactly as while RUNNING.
* **WRITE_WORD**: refused while RUNNING (memory unchanged, sticky BUSY set;
  BUSY only, whatever the address); otherwise an address of 64 or more is
  refused with BAD_CMD. Otherwise the word is
  written and marked written.
* **READ_WORD**: refused while RUNNING (data 0, BUSY set, whatever the
  address); otherwise an address of 64 or more returns 0 and sets BAD_CMD; a word never written since reset reads
  as 0 (the RAM itself is not reset).
* **READ_STATUS**, **READ_TIME**: a coherent snapshot of the byte cycle.
* **RUN**: refused with BUSY while RUNNING and in the cycle after a stop
  edge (section 7); otherwise instruction 0 issues on the next edge, which is
  edge 4 after the last SCK rising edge of the RUN byte.
* **ABORT**: stops a running program (safe state, state ABORTED) on the next
  edge; no effect when not running.
* **LOAD_TIME**: section 11. Allowed at any time.
* **STREAM**: see below.
* **CLEAR_FLAGS**: clears the sticky FAIL, LATE, TRIG_TIMEOUT, OVERFLOW,
  FRAMING, BUSY, BAD_CMD and COLLISION flags, the dropped count, the fail count and the
  first-fail PC. The state and the error code stay.
* **CLEAR_FIFO**: empties the FIFO (section 8). Allowed at any time.
* Unknown code: the sticky BAD_CMD flag is set; the frame is ignored.

A frame that ends at a byte boundary before its command acts (WRITE_WORD
before byte 4, READ_WORD before byte 1, LOAD_TIME before byte 6) is
discarded and sets FRAMING. A CS release mid-byte discards any command not
yet acted on and sets FRAMING.

A frame with no complete byte that ends at a byte boundary is ignored.

COLLISION is set in the cycle after a ``refused`` pulse on the command port:
a command-port arbiter refused a frame started on a second transport while
another frame owned the port. A lone front end (``elver_top``) never
refuses, so there the flag stays clear.

Flag updates: a flag set by an event in the same cycle as a clear stays set;
a counter cleared in the cycle of an event becomes the event's increment (1;
2 for a dropped TSTAMP pair): clear first, then the event.

Status register (READ_STATUS bytes)
-----------------------------------

===== ====================================================================
byte  content
===== ====================================================================
0     [2:0] state
1     [3:0] error code
2     [6:0] error PC
3     sticky flags: [0] FAIL, [1] LATE, [2] TRIG_TIMEOUT, [3] OVERFLOW,
      [4] FRAMING, [5] BUSY, [6] BAD_CMD, [7] COLLISION
4     [6:0] FIFO level
5, 6  dropped count [15:8], [7:0]
7, 8  fail count [15:8], [7:0]
9     [7] first fail recorded, [5:0] first-fail PC
===== ====================================================================

Streaming
---------

After a STREAM command byte, records follow from byte 2 back to back, five
bytes each, with no gap, as long as CS_n stays low.

* When the first byte of a record is loaded for sending, the FIFO head is
  taken if there is one (the whole record is latched); else the record is
  sent all zero and nothing is taken.
* A taken record is committed when its last bit has been shifted: in the
  cycle in which the first byte of the next record is loaded (the same cycle
  may take the next record).
* A frame that ends (at any point) with a taken record not committed rewinds
  it: the record is sent again in the next stream. A STREAM frame that ends
  right after byte 1 has already loaded byte 2, so it takes the head and
  rewinds it: the FIFO is left as it was. A frame that ends right after a
  record's last byte has committed it and taken (then rewinds) the next.
* A flush (``flush`` high: a CLEAR_FIFO, or a cycle of memory test, section
  17) removes the taken record with the rest of the FIFO: it is neither
  committed nor rewound later, and a take in the flush cycle holds nothing.
  The bytes already latched still go out, so the record in progress is sent
  whole; the next record is the head at its first byte, or all zero.

``cap_avail_o`` is high when the FIFO level is non-zero; it follows the level
on the same edge.

13. Latency budgets
===================

========================== ========================================= ======
event                      count                                     target
========================== ========================================= ======
RUN to first pin action    2 (sync) + 1 (byte cycle) + 1 (issue) = 4 <= 6
                           edges after the last SCK rise of the RUN
                           byte; 5 when the first instruction is a
                           SEL to a channel (OE falls after break)
WAIT_TRIG to first action  2 (sync) + 1 (issue) = 3; 4 with a SEL    <= 4
ABORT to safe state        1 edge after the byte cycle; 4 after the  <= 2
                           last SCK rise                             after
                                                                     byte
reset to safe state        1 (the first edge sampling rst_ni low)    <= 2
========================== ========================================= ======

Every instruction's first pin action: ``running_o`` rises on instruction 0's
issue edge (a faulty instruction 0, such as a SAMPLE before any SEL, raises
``error_o`` on that edge instead); SEL's OE falls on E+1; SAMPLE's sample clock, DACW's SYNC and
CAL's CAL_EN change on E. The paths from the synchronized inputs to the issue
edge are combinational by design and are timed by the flow.

``make test`` measures each figure (test ``latency``).

14. Integration
===============

* ``rst_ni`` must be synchronous to ``clk_i``: the integrator provides the
  reset synchronizer (asynchronous assert allowed outside the block, release
  synchronized).
* The SPI pins and ``trig_i`` may be asynchronous; the block synchronizes
  them. ``trig_i`` pulses must be high and low for at least 2 cycles each.
* ``adc_data_i`` is not synchronized (section 9).
* All outputs are flop outputs; output delays are those of the flop and pad.
* Memories: both sit behind ``elver_ram_1r1w`` (1,536 and 2,560 bits at the
  default parameters): a behavioral array in simulation, the PDK's two-port
  SRAM macros in the IHP SG13G2 implementation (section 15). Their contents
  are not reset, and a read of the address written on the same edge is
  undefined.

15. Implementation
==================

IHP SG13G2 through the stock OpenROAD flow (``make pnr``, settings in
``flow/``): one 20.345 ns clock; on every port an input or output delay of
20% of the period (4.069 ns) as maximum, for setup, and 0 ns as minimum, for
hold: an input may change on the clock edge itself (``rst_ni`` comes from the
integrator's synchronizer on ``clk_i``, section 14), so hold is repaired and
checked on every port path, the reset gate in front of each flop included;
slow (1.08 V, 125 C) and fast (1.32 V; -40 C cells, -55 C macros) corners.
The figures of this section come from one run, that of the README's layout
figures: ``make pnr`` on ``elver_top`` at the tree "Shared SDC: minimum
delay of 0 ns on every input and output", 19 December 2026, 6 cores, 39 min
50 s wall time.

Memories
--------

The flow defines ``ELVER_SRAM_MACROS`` (``VERILOG_DEFINES``) and
``elver_ram_1r1w`` then instantiates the PDK's two-port SRAM macros, port A
writing and port B reading, for every 64-word instance; a smaller one (the
drain engine's eight-record burst buffer) stays a flop array. Without it (simulation, lint, ``make elab``) the
wrapper is a behavioral array with the same ports and the same one-cycle
read.

======== ======= ============================ =============== ============
memory   words   macros                       size (LEF, um)  area (total)
======== ======= ============================ =============== ============
program  64 x 24 one RM_IHPSG13_2P_64x32_c2   702.83 x 74.87  52,621 um2
capture  64 x 40 two RM_IHPSG13_2P_64x22_c2   526.03 x 74.87  78,768 um2
                                              each
======== ======= ============================ =============== ============

Two 64x22 (44 bits) take less area than a 64x32 beside a 64x22
(92,004 um2). The padding bits (8 of the program memory, 4 of the capture
memory) are written as 0 and never read.

========= ========================= ==========================================
pin       port A (write)            port B (read)
========= ========================= ==========================================
CLK       ``clk_i``                 ``clk_i``
MEN       ``we_i``                  1: reads every cycle, as the array does
WEN       ``we_i``                  0
REN       0                         1
ADDR      ``waddr_i``               ``raddr_i``
DIN       ``wdata_i``, padding 0    0
DLY       1 (datasheet: tie high)   1
DOUT      unread (REN low)          ``rdata_o``
========= ========================= ==========================================

A port with MEN low does nothing, so the write port is idle but on a write.
The macros have no conflict handling: a read of the address written on the
same edge returns an undefined word. The behavioral array returns an unknown
word there (X; a random value under Verilator's ``--x-assign unique``), so a
user relying on it fails its tests.

Timing arcs of the macros at the slow corner (``.lib``), as ranges over the
tables' input and clock slews (8 to 595 ps) and loads:

=============================== ================= =================
arc                             64x32             64x22
=============================== ================= =================
clock to B_DOUT                 5.10 .. 5.52 ns   4.98 .. 5.40 ns
A_ADDR, B_ADDR setup            -1.27 .. -0.07 ns -1.27 .. -0.07 ns
A_ADDR, B_ADDR hold             0.17 .. 1.38 ns   0.17 .. 1.38 ns
A_DIN setup                     -1.05 .. -0.29 ns -0.89 .. -0.14 ns
A_DIN hold                      0.40 .. 1.16 ns   0.24 .. 1.01 ns
A_MEN, A_WEN setup              -0.22 .. 0.97 ns  -0.22 .. 0.97 ns
A_MEN, A_WEN hold               -0.17 .. 0.91 ns  -0.17 .. 0.91 ns
=============================== ================= =================

The no-bubble fetch (section 6) keeps its path in one cycle: program RAM
read data (B_DOUT), predecode and loop compare, next read address (B_ADDR).
``make pnr`` times it at the slow corner with the extracted parasitics and
the propagated clock:

=============================================== ==========
figure (slow corner)                            ``make pnr``
=============================================== ==========
B_ADDR data arrival: clock tree, clock to       11.867 ns
B_DOUT, predecode, next address
B_ADDR required: period and clock latency less  21.088 ns
address setup
slack                                           +9.221 ns
=============================================== ==========

Layout
------

==================== ========================================================
item                 value
==================== ========================================================
die, core            1160 x 400 um, core 20 um inside
macros               capture macros side by side along the top edge of the
                     core, pins down; program macro centred at the bottom,
                     mirrored, pins up; the logic between them
halo                 10 um (no rows, no cells)
power                platform grid (TopMetal1/TopMetal2 ring and stripes,
                     Metal1 rails) plus Metal5 stripes over each macro that
                     join its VDD!, VDDARRAY! (both to VDD) and VSS! rails on
                     Metal4 to the TopMetal1 stripes
hold repair          to 0.3 ns above zero before detailed routing, port
                     paths included: 903 hold buffers; the extracted
                     parasitics of the routed design leave the worst hold
                     slack at +0.215 ns (fast corner, a capture macro's
                     read address), from +0.306 ns after global routing
==================== ========================================================

16. Test plan
=============

``make coverage`` builds the top-level bench and every unit bench
(``tests/unit/*.f``) with Verilator line and user coverage of the RTL and
its bound checkers (the benches are not instrumented) and runs every
directed case, the first 100 random programs of each named seed and every
unit bench, with random initial state and the bound checkers on. It merges
the data files with ``verilator_coverage`` and prints, for every file of
every file list under ``rtl/`` (checkers excluded), the lines and the
branches reached: every if and else arm, every case item and both arms of
every ternary operator. It fails when

* fewer than 90% of the lines or 90% of the branches of the RTL as a whole
  are reached;
* a file with logic has no coverage point: no bench reaches it, or its
  logic lies in package functions, where Verilator places none;
* a cover point of the table below is never hit;
* a directed case or a unit bench fails, or fewer than 98% of the random
  programs match the model;
* an exclusion matches no coverage point.

Exclusions live in ``tests/coverage/exclusions.txt``, one a line with its
reason; only unreachable defensive code is excluded.

The cover points are ``cover property`` statements of the bound checker
``elver_cover_chk``, counted from the merged coverage data. The test named is
a directed case (``tests/cases/``) that reaches the point; many points are
reached by other cases and by random programs too.

==================================== ============================================ ===========================
cover point                          reached when                                 test
==================================== ============================================ ===========================
``cov_loop_count_0``                 LOOP with count 0 issues (body skipped)      ``loop_zero``
``cov_loop_count_1``                 LOOP with count 1 issues                     ``corner_loop_cmpw``
``cov_loop_count_max``               LOOP with count 0xFFFF issues                ``corner_loop_cmpw``
``cov_endloop_pair_outer_again``     two ENDLOOPs in a row: the inner loop is     ``loop_nested``
                                     done, the outer one runs again
``cov_endloop_pair_both_end``        two ENDLOOPs in a row: both loops are done   ``loop_nested``
``cov_loop_skip_onto_end``           a LOOP-0 skip lands on an active loop end    ``loop_zero``
``cov_wait_time_on_time_at_issue``   WAIT_TIME with fine(E) = f                   ``cov_wait_time_edges``
``cov_wait_time_on_time_after_wait`` WAIT_TIME ends as fine takes f               ``cov_wait_time_edges``
``cov_wait_time_one_tick_late``      WAIT_TIME with fine(E) = f + 1 (LATE)        ``cov_wait_time_edges``
``cov_wait_time_across_wrap``        WAIT_TIME reaches f after the fine wrap      ``cov_wait_time_edges``
``cov_wait_trig_last_cycle``         trigger detected in the last timeout cycle   ``corner_wait_trig``
``cov_wait_trig_timeout``            WAIT_TRIG times out                          ``wait_trig``
``cov_fifo_full_commit_push``        FIFO full, a commit and a push in one cycle: ``corner_fifo_full_commit``
                                     the push is accepted
``cov_fifo_full_drop``               FIFO full, a record is dropped               ``overflow_drain``
``cov_tstamp_pair_dropped``          a TSTAMP pair is dropped whole               ``corner_fifo_pair``
``cov_abort_<kind>``                 ABORT decided while X holds WAIT, WAIT_TRIG, ``cov_abort_kinds``
                                     WAIT_TIME, SEL, SAMPLE, DACW, CMPW, CMPW_HI,
                                     TSTAMP (coarse and fine cycle), CAL off, CAL
                                     on or LOOP (13 points)
``cov_abort_on_halt``                ABORT in the stop cycle of a HALT (ABORT     ``cov_abort_kinds``
                                     wins)
``cov_abort_on_fault``               ABORT in the stop cycle of a faulty word     ``cov_abort_kinds``
                                     (ABORT wins)
``cov_err_illegal``                  error halt with ILLEGAL                      ``illegal``
``cov_err_loop_depth``               error halt with LOOP_DEPTH                   ``loop_depth``
``cov_err_struct``                   error halt with STRUCT                       ``loop_struct``
``cov_err_unwritten``                error halt with UNWRITTEN                    ``unwritten``
``cov_err_pc_overflow``              error halt with PC_OVERFLOW                  ``pc_overflow``
``cov_err_no_source``                error halt with NO_SOURCE                    ``no_source``
``cov_busy_run_running``             RUN refused with BUSY while RUNNING          ``busy``
``cov_busy_run_after_stop``          RUN refused with BUSY in the cycle after a   ``corner_run_after_stop``
                                     stop edge
``cov_busy_write_word``              WRITE_WORD refused with BUSY while RUNNING   ``busy``
``cov_busy_read_word``               READ_WORD refused with BUSY while RUNNING    ``busy``
``cov_release_cmd_byte``             CS_n released mid-byte in byte 0             ``cov_cs_release``
``cov_release_<command>_<k>``        CS_n released mid-byte in byte k of READ_ID  ``cov_cs_release``
                                     (k = 1..5), WRITE_WORD (1..4), READ_WORD
                                     (1..5), READ_STATUS (1..11), READ_TIME
                                     (1..7), LOAD_TIME (1..6): 38 points
``cov_release_stream_byte_1``        CS_n released mid-byte in STREAM byte 1      ``cov_cs_release``
``cov_release_stream_record_<p>``    CS_n released mid-byte in STREAM record byte ``cov_cs_release``
                                     p = 0..4 (5 points)
``cov_rewind_mid_byte_<p>``          a taken record rewinds, the frame ending     ``cov_stream_rewind``
                                     mid-byte in record byte p = 0..4 (5 points)
``cov_rewind_boundary_<p>``          a taken record rewinds, the frame ending at  ``cov_stream_rewind``
                                     the boundary before record byte p = 0..4 (5
                                     points)
==================================== ============================================ ===========================

NOP, RUN, ABORT, CLEAR_FLAGS, CLEAR_FIFO and unknown codes are one byte long,
so byte 0 is their only byte. RUN, WRITE_WORD and READ_WORD are the commands
that can be refused with BUSY. ENDLOOP never enters X.

17. Companion hooks
===================

Four hooks of ``elver_core`` (five ports) let companion blocks attach without changing
the sequencer. ``elver_top`` ties every one off, and then the block behaves
exactly as sections 1 to 16 say. The system top (system page) connects them.

=================== ==================== ================================= =============
hook                port of the core     direction and use                 tie-off
=================== ==================== ================================= =============
push observation    ``push_obs``         out: every capture push           unconnected
                    (``elver_push_if``)
external stop       ``ext_stop_i``       in: stop a running program        0
time load           ``tload``            in: load coarse and fine; out:    load 0
                    (``elver_tload_if``) time registers, host load
memory test         ``mtest_prog``,      memory test port of the           test mode 0
                    ``mtest_cap``        program and capture memories
                    (``elver_mtest_if``)
                    ``seq_busy_o``       out: RUNNING, or a RUN accepted   unconnected
                                         in this cycle
=================== ==================== ================================= =============

Push observation
----------------

``push_obs`` carries exec's push (``push``, ``pair_first``, ``pair_second``,
``tag``, ``payload``) in the cycle of the push, whether the FIFO accepts or
drops it (section 8). The record is as pushed: no VALID or DROPPED flag. An
observer can neither stall nor alter a push. Housekeeping samples are the
pushes with a tag of 8 to 11 (HK0..HK3), the sample in payload bits [13:0];
a SAMPLE with nocap pushes nothing and is not observed.

External stop request
---------------------

``ext_stop_i`` is sampled in every cycle. In a cycle in which it is high and
the state is RUNNING, the sequencer stops as for an ABORT decoded in that
cycle (section 7, safe state): safe state on the next edge, state STOPPED,
``running_o`` low, every rule of ABORT on pushes, flags and a TSTAMP pair.
An ABORT decoded in the same cycle wins (ABORTED). High while not running: no
effect, and that includes the cycle in which a RUN is accepted (the state
is not yet RUNNING): the program starts, and a request in the next cycle
stops it. A request held high stops every program one edge after its first
issue edge, so a companion pulses it for one cycle.

::

   cycle       c-1   c     c+1   c+2
   ext_stop_i  __/‾‾‾‾‾\_________        (from a companion's flop, edge c)
   state       RUN   RUN   STOPPED
   OEs, SYNC   ...   ...   safe          (edge c+1: within two cycles)
   running_o   ‾‾‾‾‾‾‾‾‾‾‾‾\______

Time load
---------

The companion raises ``tload.load`` for one cycle with ``load_coarse`` and
``load_fine``; on the next edge coarse and fine take them and the prescaler
restarts at 0, unless a host LOAD_TIME acts in the same cycle
(``tload.host_load`` high), which wins (section 11). ``coarse``, ``fine``
and ``presc`` are the time base's registers in the cycle.

The sequencer across a load applied on edge L (either source):

* The loaded time is the time of cycle L and later: an instruction that
  issues on L records (SAMPLE, TSTAMP) the loaded time; one that issued on
  L-1 or earlier recorded the time of its issue cycle.
* WAIT_TIME in X across L: the wait ends in the first cycle in which the
  target is reached (section 5), so a jump back waits for the new match and a
  jump onto the target ends on time. A load through the time-load port that
  jumps past the target (fine(L) reached and not equal) ends the wait in
  cycle L and sets LATE on L+1: the host did not ask for the jump. A host
  LOAD_TIME that jumps past the target ends the wait without LATE, as in
  release 1.0 (section 5).
* A load on a fine-tick boundary: the tick is lost (section 11).

Memory test port
----------------

``mtest_prog`` (``AW`` 6, ``DW`` = ``PROG_PHYS_W`` = 32) and ``mtest_cap``
(``AW`` 6, ``DW`` = ``CAP_PHYS_W`` = 44) reach the test port of the
program and capture memories' ``elver_ram_1r1w`` through
``elver_seq_fetch`` and ``elver_cap_fifo``. The physical width is that of
the SRAM macro tiling (section 15), padding bits included; the behavioral
array of simulation has the same width, its padding written 0 by the
functional port, so a memory test sees the same word in both.

In a cycle in which a memory's ``test_mode`` is high, its write enable,
write address, write data and read address come from the test port, and
``rdata`` is the physical word read at the address of the previous cycle.
With ``test_mode`` low the test port is ignored and the memory's timing is
that of sections 6 and 8. ``elver_core`` sees *memory test* while either
``test_mode`` is high, and then:

* RUN, WRITE_WORD and READ_WORD are refused with BUSY (section 12); RUN is
  also refused in the two cycles after memory test ends (the first cycle with
  both ``test_mode`` low and the next one), while the idle prefetch
  refreshes: one cycle more than after a stop, because the read of word 0
  can start only once the test port has left the program RAM's read port.
* The fetch unit holds its written-word and ENDLOOP maps clear and its idle
  prefetch flushed, so after the test every word counts as unwritten: a RUN
  without a reload halts with UNWRITTEN at PC 0.
* The capture FIFO is held empty as by a CLEAR_FIFO in every cycle
  (``flush`` high, OVERFLOW and the dropped count kept) and takes no push.
* A memory test controller starts only in a cycle in which ``seq_busy_o``
  is low, and decides its start in the cycle before its ``test_mode``
  rises. ``seq_busy_o`` is high while RUNNING and in the cycle in which a
  RUN is accepted (whose instruction 0 issues on the edge on which the test
  mode would rise), so a RUN and a test start in the same cycle cannot both
  go ahead: the test is refused. From the cycle after, the memory test
  refuses RUN (above).
* A program write whose RAM write falls in the first cycle of memory test is
  lost with the rest of the memory, and a program read whose RAM read falls
  in it returns 0.

A read of the address written on the same edge is undefined on the test port
as on the functional one (section 15); a controller never does it.
