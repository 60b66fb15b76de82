=============================================
elver-seq JTAG front end and command arbiter
=============================================

.. contents::
   :local:
   :depth: 2

1. Overview
===========

The JTAG front end is a second transport to the sequencer's host command
port. A JTAG adapter reaches every host command of the elver-seq
specification (section 12, Host command port) through one data register,
CMD: one Shift-DR visit carries one command frame, with the same commands,
the same status summary, the same responses and the same capture streaming
as an SPI frame. Bytes go LSB first, as JTAG shifts.

::

        TCK TMS TDI TRST_N        TDO TDO_OE
          |   |   |   |             ^   ^
   +------v---v---v---v-------------+---+-------------------------------+
   | elver_jtag_tap   [sync x4]                                         |
   |  +--------------+   state   +-----------+   +------------------+   |
   |  | elver_jtag_  |---------->| IR (4)    |   | DRs: BYPASS (1)  |   |
   |  | tap_ctrl     |           | IDCODE at |-->|  IDCODE (32)     |   |
   |  | 16 states    |           | reset     |   |  STATUS (8)      |   |
   |  +--------------+           +-----------+   |  CMD (8 per byte)|   |
   |                                             |  MBIST (32)      |   |
   |                                             +--------+---------+   |
   +------------------------------------------------------|-------------+
                                                          | elver_cmd_if
                                                          v  (front)

In the system top the SPI slave and the JTAG front end share one command
port through the command-port arbiter (section 9):

::

   spi_slave ===cmd===+
                      +==> elver_cmd_arb ===cmd===> elver_core (host_ctrl)
   jtag_tap  ===cmd===+    (one frame at a time)

Units (``rtl/jtag/``, file list ``rtl/jtag/jtag.f``):

======================= ===================================================
unit                    function
======================= ===================================================
``elver_jtag_pkg``      IR length and codes, TAP state codes, IDCODE
                        default
``elver_jtag_tap_ctrl`` the sixteen-state TAP controller
``elver_jtag_tap``      pin synchronizers, TCK edge detection, IR, data
                        registers, TDO, command port (modport ``front``)
``elver_jtag_top``      flat-port top: the TAP with the command port as
                        flat ports (wiring only)
``elver_cmd_arb``       command-port arbiter between two front ends
======================= ===================================================

Not built: boundary scan. There is no boundary-scan register and no EXTEST,
SAMPLE or PRELOAD; this TAP is a debug port of the sequencer, not a
chip-level IEEE 1149.1 boundary-scan TAP. Codes that such a TAP would use
select BYPASS here.

2. Pins and parameters
======================

================= === ===== ================================================
port              dir reset meaning
================= === ===== ================================================
``jtag_tck_i``    in  --    test clock, asynchronous, sampled by ``clk_i``
``jtag_tms_i``    in  --    test mode select, sampled at the detected TCK
                            rise
``jtag_tdi_i``    in  --    test data in, sampled at the detected TCK rise
``jtag_trst_ni``  in  --    test reset, active low, asynchronous
``jtag_tdo_o``    out 0     test data out; changes after the detected TCK
                            fall; 0 while not driven
``jtag_tdo_oe_o`` out 0     TDO output enable: high only in Shift-IR and
                            Shift-DR (from the TCK fall after entering to
                            the TCK fall after leaving)
================= === ===== ================================================

``elver_jtag_top`` adds ``clk_i``, ``rst_ni`` and the command port as flat
ports: ``cmd_frame_start_o``, ``cmd_tx_load_o``, ``cmd_tx_byte_i[7:0]``,
``cmd_rx_valid_o``, ``cmd_rx_byte_o[7:0]``, ``cmd_frame_end_o``,
``cmd_frame_error_o`` and ``cmd_refused_o`` (always 0), with the timing of
``elver_cmd_if``. These are on-chip signals for a host controller, not pads:
``cmd_frame_start_o``, ``cmd_tx_load_o``, ``cmd_frame_end_o`` and
``cmd_frame_error_o`` are decoded from flops within their cycle, exactly as
the SPI slave's, because the port takes ``tx_byte`` in the cycle of
``tx_load``. ``cmd_rx_valid_o`` and ``cmd_rx_byte_o`` are flop outputs.

========== ============ ==================================================
parameter  default      meaning
========== ============ ==================================================
IDCODE_P   0x1455_3001  IDCODE register value; bit 0 must be 1 (an IDCODE
                        with bit 0 clear stops elaboration)
========== ============ ==================================================

Default IDCODE fields: version [31:28] = 0x1, part number [27:12] = 0x4553
("ES", the first two READ_ID bytes), manufacturer [11:1] = 0x000 (a
placeholder: the integrator sets the JEDEC manufacturer code), [0] = 1.
In ``elver_sys_top`` the same parameter is ``JTAG_IDCODE_P``.

3. Synchronization and edges
============================

TCK, TMS, TDI and TRST_N pass through one ``elver_sync`` instance of one
depth (two flops), so TMS and TDI stay aligned with the TCK edge that samples
them. In the core clock domain:

* a *detected TCK rise* is a cycle in which the synchronized TCK is 1 and
  was 0 in the previous cycle; a *detected TCK fall* the reverse;
* the synchronized TRST_N low is the *test reset*; it overrides every TCK
  edge (section 8).

On a detected rise the TAP controller takes its next state (from the
synchronized TMS) on the next core edge, and the selected shift register
shifts in the synchronized TDI. On a detected fall TDO and its enable take
their new values on the next core edge, and the IR takes its new
instruction in Update-IR. The synchronizer flops reset to TCK 0, TMS 1,
TDI 1 and TRST_N 0 (test reset for the first two cycles after ``rst_ni``);
the edge-detect flop resets to TCK 0, so a TCK held high through reset is a
rising edge two cycles after ``rst_ni`` rises. Keep TCK low at reset release.

4. TAP controller
=================

Sixteen states; the state changes only on a detected TCK rise, to the
successor chosen by TMS. Five detected rises with TMS high reach
Test-Logic-Reset from any state; so does the test reset, at once.

::

        1 +--------------------+
      +-->| Test-Logic-Reset F |<------------------------------------+
      +---+--------------------+                                     |
                  | 0                                                | 1
                  v                                                  |
      0 +--------------------+  1  +-------------+  1  +-------------+
      +-| Run-Test/Idle    C |---->| Select-DR 7 |---->| Select-IR 4 |
      +>+--------------------+     +-------------+     +-------------+
                  ^  ^                  | 0                  | 0
                  |  |                  v                    v
                  |  |          Capture-DR 6  ..  Capture-IR E
                  |  |          Shift-DR   2  ..  Shift-IR   A
                  |  |          Exit1-DR   1  ..  Exit1-IR   9
                  |  |          Pause-DR   3  ..  Pause-IR   B
                  |  |          Exit2-DR   0  ..  Exit2-IR   8
                  |  +--- 0 --- Update-DR  5      Update-IR  D --- 0 ---+
                  +-------------------------------------------------------+
        (Update-DR and Update-IR go to Select-DR with TMS 1)

The table is the definition (state code = value of the state register):

============= ==== ============ ============ ==================================
state         code next, TMS 0  next, TMS 1  on the detected TCK rise in state
============= ==== ============ ============ ==================================
Test-Logic-   0xF  Run-Test/    Test-Logic-  --
Reset              Idle         Reset
Run-Test/Idle 0xC  Run-Test/    Select-DR    --
                   Idle
Select-DR     0x7  Capture-DR   Select-IR    --
Capture-DR    0x6  Shift-DR     Exit1-DR     selected DR captures; CMD: frame
                                             start (section 7)
Shift-DR      0x2  Shift-DR     Exit1-DR     selected DR shifts one bit
Exit1-DR      0x1  Pause-DR     Update-DR    CMD, TMS 1: frame end or error
Pause-DR      0x3  Pause-DR     Exit2-DR     --
Exit2-DR      0x0  Shift-DR     Update-DR    CMD, TMS 1: frame end or error
Update-DR     0x5  Run-Test/    Select-DR    --
                   Idle
Select-IR     0x4  Capture-IR   Test-Logic-  --
                                Reset
Capture-IR    0xE  Shift-IR     Exit1-IR     IR shifter captures 0b0001
Shift-IR      0xA  Shift-IR     Exit1-IR     IR shifter shifts one bit
Exit1-IR      0x9  Pause-IR     Update-IR    --
Pause-IR      0xB  Pause-IR     Exit2-IR     --
Exit2-IR      0x8  Shift-IR     Update-IR    --
Update-IR     0xD  Run-Test/    Select-DR    --
                   Idle
============= ==== ============ ============ ==================================

On a detected TCK fall:

* in Update-IR the instruction takes the IR shifter's value;
* in Test-Logic-Reset (in every cycle there, not only on a fall) the
  instruction is IDCODE;
* TDO enable becomes 1 if the state is Shift-IR or Shift-DR, else 0; TDO
  becomes bit 0 of the IR shifter (Shift-IR), bit 0 of the selected DR
  (Shift-DR), or 0.

Shifting is the standard one: TDI enters at the top of the register, bit 0
leaves on TDO. The bit shifted on the rise that leaves Shift-xR (TMS 1)
counts: a scan of L bits has L detected rises in Shift-xR.

5. Instructions
===============

The IR is 4 bits. It captures 0b0001 (bits [1:0] = 01 as IEEE 1149.1
requires) and holds IDCODE after reset, test reset and in
Test-Logic-Reset.

====== ========= ============== ============================================
code   name      DR (length)    Capture-DR loads
====== ========= ============== ============================================
0x1    IDCODE    IDCODE (32)    IDCODE_P
0x2    CMD       CMD (8 a byte) the first byte to send (status summary);
                                starts a command frame
0x3    STATUS    STATUS (8)     the command port's next byte to send: the
                                status summary outside a frame
0x4    MBIST     MBIST (32)     the memory BIST's result vector; the
                                entry into Run-Test/Idle after Update-IR
                                starts a memory test (section 11)
0xF    BYPASS    BYPASS (1)     0
others BYPASS    BYPASS (1)     0 (0x0, 0x5 to 0xE)
====== ========= ============== ============================================

Update-DR changes nothing in IDCODE, STATUS, MBIST and BYPASS. In the system top
STATUS reads 0xFF while the SPI slave owns the command port (section 9),
which tells the adapter that a CMD frame now would be refused.

6. Data register layouts
========================

Bit 0 is shifted out first in every register.

::

   BYPASS   [0]      captures 0

   IDCODE   [31:28] version  [27:12] part number  [11:1] manufacturer  [0] 1

   MBIST    [31:0] the memory BIST's result vector (memory BIST
            specification, section 8)

   STATUS   [7:5] state  [4] CAP_AVAIL  [3] FAIL  [2] OVERFLOW
            [1] LATE or TRIG_TIMEOUT  [0] FRAMING, BUSY, BAD_CMD or COLLISION
            (the status summary byte of the elver-seq specification,
            section 12, Frame layout)

   CMD      byte 0 (bits 0..7), byte 1 (bits 8..15), ... byte n-1
            each byte LSB first; TDI byte n is host byte n (byte 0 = command),
            TDO byte n is response byte n (bytes 0 and 1 = status summary)

A CMD scan of 8n bits is an n-byte frame. For example READ_STATUS is a
96-bit scan: TDI 0x20 then eleven don't-care bytes; TDO summary, summary,
status bytes 0 to 9. STREAM is 16 + 40 k bits for k records, and each record
is its five bytes in the order of the specification, each byte LSB first.

7. CMD frames
=============

One Shift-DR visit with CMD selected is one frame. The front end drives the
command port as the SPI slave does (detected TCK rise = "detected SCK rise"):

====================================== =====================================
TAP event (detected TCK rise unless    command port
noted)
====================================== =====================================
rise in Capture-DR                     ``frame_start`` and ``tx_load`` in
                                       this cycle; the DR takes ``tx_byte``
                                       (the status summary); bit count 0
rise in Shift-DR, eighth bit of a byte ``tx_load`` in this cycle: the DR
                                       takes the next byte to send;
                                       ``rx_valid`` with ``rx_byte`` (the
                                       eight TDI bits, first one in bit 0) in
                                       the next cycle
rise in Shift-DR, other bits           bit count + 1, no port event
Pause-DR, Exit2-DR, Exit1-DR to        nothing: the frame pauses, bit count
Pause-DR                               and DR hold (also mid-byte)
rise in Exit1-DR or Exit2-DR with      ``frame_end`` in this cycle
TMS 1 (enters Update-DR), bit count 0
the same, bit count not 0              ``frame_error`` in this cycle: the
                                       host controller discards the frame
                                       and sets FRAMING, as for a CS_n
                                       release mid-byte
test reset during a frame              ``frame_error`` in the first cycle of
                                       test reset
====================================== =====================================

A frame is active from its Capture-DR rise to the cycle of its end or error.
The only ways out of the DR column are through Update-DR or the test reset
(Test-Logic-Reset by TMS needs Update-DR first), so every frame ends with
exactly one ``frame_end`` or ``frame_error``. A frame with no complete byte
(Capture-DR, Exit1-DR, Update-DR) ends at a byte boundary and the host
controller ignores it. Bytes follow back to back with no gap bits: byte n+1's
first bit is on TDO after the fall that follows byte n's eighth rise.
Everything the specification says of frames (acting bytes, discarded
incomplete commands, streaming commit and rewind) applies unchanged.

CMD scan at the TCK level, a one-byte RUN frame from Run-Test/Idle (each
column one TCK period, the rise at its left edge):

::

   TCK period   1     2     3     4     5   ..  10    11    12    13
   state        RTI   SelDR CapDR ShDR  ShDR  ..  ShDR  ShDR  Ex1DR UpDR
   TMS at rise  1     0     0     0     0   ..  0     1     1     0
   TDI at rise  -     -     -     b0    b1  ..  b6    b7    -     -
   TDO at rise  -     -     -     s0    s1  ..  s6    s7    -     -
   TDO_OE       0     0     0/1   1     1   ..  1     1/0   0     0
   port event               start                   byte  end
                            tx_load                 done
   next state   SelDR CapDR ShDR  ShDR  ShDR  ..  ShDR  Ex1DR UpDR  RTI

   b0..b7: RUN = 0x30, LSB first: 0 0 0 0 1 1 0 0
   s0..s7: status summary, LSB first. TDO changes after each fall and the
   adapter samples it at the next rise; TDO_OE rises after the fall of
   period 3 and falls after the fall of period 11.

The same frame in core cycles around rise 11, with TCK at clk/8 (four
cycles high, four low) and the pin rising just after edge 0. Each column is
one core cycle; the value shown is the one after that edge:

::

   edge          0    1    2    3    4    5    6    7    8
   TCK pin       /-------------------\________________________
   TCK sync      __________/-------------------\______________
   TCK rise det  __________/----\_____________________________
   TAP state     ShDR           Ex1DR
   rx_valid      _______________/----\________________________
   running_o     ____________________/------------------------
   TCK fall det  ______________________________/----\_________
   TDO_OE        -----------------------------------\_________

* Byte done: cycle 2 (two synchronizer edges after the rise).
* ``rx_valid``: cycle 3; RUN is decoded and the run request is
  combinational, so instruction 0 issues on edge 4.
* The TCK fall in cycle 4 is detected in cycle 6; TDO and TDO_OE change on
  edge 7: three edges after the fall.

8. Reset
========

============================= ============================================
event                         effect (next edge)
============================= ============================================
``rst_ni`` low                TAP in Test-Logic-Reset, instruction IDCODE,
                              shifters 0, TDO 0, TDO_OE 0, no frame, bit
                              count 0; synchronizers to TCK 0, TMS 1, TDI
                              1, TRST_N 0
test reset (synchronized      every cycle it lasts: Test-Logic-Reset,
TRST_N low)                   instruction IDCODE, TDO 0, TDO_OE 0 at once
                              (not waiting for a fall), TCK edges ignored;
                              an active frame ends with ``frame_error`` in
                              the first such cycle
five TCK rises with TMS high  Test-Logic-Reset; the instruction becomes
                              IDCODE on the edge after the first cycle there
============================= ============================================

``rst_ni`` resets the host controller too, so a frame cut by ``rst_ni`` needs
no ``frame_error``. The test reset never resets the sequencer.

9. Command-port arbiter
=======================

``elver_cmd_arb`` joins two front ends (port ``spi``, port ``jtag``, both
``elver_cmd_if.host``) to the host controller (port ``core``,
``elver_cmd_if.front``). The first frame to start owns the command port until
it ends (``frame_end`` or ``frame_error``); frames are never interleaved.

Owner: NONE, SPI or JTAG, a register reset to NONE. It takes the winner on
the edge after the granted ``frame_start`` and returns to NONE on the edge
after the owner's ``frame_end`` or ``frame_error``. The arbiter is
combinational between its ports besides that register: it adds no cycle to
any command-port event, so every latency of the elver-seq specification
(section 13) and of section 10 here holds through it.

======================================== ==================================
cycle                                    result
======================================== ==================================
owner NONE, one front end starts         granted: its ``frame_start`` and
                                         ``tx_load`` reach the core in this
                                         cycle
owner NONE, SPI and JTAG start in the    **SPI wins**; the JTAG frame is
same cycle                               refused
owner X, the other front end starts      refused
owner X, X's frame ends and the other    refused (the port is owned for the
starts in the same cycle                 whole end cycle)
======================================== ==================================

A refused frame:

* its ``frame_start``, ``tx_load``, ``rx_valid``, ``rx_byte``,
  ``frame_end`` and ``frame_error`` reach nothing until its own end: its
  bytes act as no command, and its end or framing error sets no FRAMING;
* every byte it sends is the refusal pattern **0xFF** (MISO or TDO all
  ones); the status summary can never be 0xFF, as state field 7 is no state;
* ``core.refused`` pulses for one cycle, the cycle of the refused
  ``frame_start``; the host controller sets COLLISION in the next cycle
  (status byte 3 bit 7, summary bit 0). A summary loaded in that same cycle
  (byte 0 of the winner of a tie) does not show it yet; byte 1 does;
* it stays refused to its end even if the owner's frame ends first; a new
  frame from the former owner may then be granted while it continues.

Cross-transport ABORT: the command byte of a refused frame (its first
complete byte) is still looked at. When it is ABORT (0x31), ``abort_o``
is high in its byte cycle; the system top drives the core's external stop
request with it (system page, section 3), so a running program reaches the
safe state on the next edge, state STOPPED (elver-seq specification,
section 17), exactly as fast as an ABORT on the owning transport. Nothing
else of the refusal changes: the byte acts as no command, 0xFF is sent and
COLLISION is set. A later byte of a refused frame is payload and never
raises ``abort_o``; neither does any byte of a granted frame (its ABORT
reaches the host controller as usual).

SPI owns the port; a JTAG frame starts in cycle s and is refused; its
command byte 0x31 completes in cycle b::

   cycle              s       s+1     ...     b       b+1
   jtag.frame_start   1       0       0       0       0
   jtag.rx_valid      0       0       0       1       0
   jtag.rx_byte                               0x31
   abort_o            0       0       0       1       0
   state              RUNNING RUNNING RUNNING RUNNING STOPPED
   OEs, SYNC          ...     ...     ...     ...     safe

Byte to send seen by each front end: the core's ``tx_byte`` while that front
end owns the port or the port is free; 0xFF while the other front end owns
it (from the cycle of its granted start to the cycle of its end) or while
its own frame is refused. ``refused`` inputs from the front ends (0 for both
today) are passed on to ``core.refused``.

10. Figures
===========

Timing requirements on the JTAG adapter (T = 20.345 ns):

======================================= ========== =========
requirement                             cycles     ns
======================================= ========== =========
TCK period                              >= 8       >= 162.8
TCK high time, TCK low time             >= 4       >= 81.4
TMS, TDI setup before TCK rise          >= 1       >= 20.3
TMS, TDI hold after TCK rise            >= 2       >= 40.7
TRST_N low time                         >= 2       >= 40.7
TRST_N rise to next TCK rise            >= 2       >= 40.7
adapter samples TDO at TCK rise; TDO    <= 3 after <= 61.0
changes after a TCK fall                the fall
======================================= ========== =========

TCK at most clk/8 = 6.144 MHz. The low time of four cycles leaves TDO valid
at least one cycle before the adapter samples it. The hold time is two
cycles because the synchronized TCK rise can be seen one edge late, after a
metastable first flop; TMS and TDI must still hold then.

============================== ============================================
figure                         value
============================== ============================================
RUN to first pin action        4 edges after the TCK rise that shifts
                               bit 7 of the RUN byte:
                               2 (sync) + 1 (byte cycle) + 1 (issue); 5
                               when the first instruction is a SEL to a
                               channel. Target <= 6 (elver-seq
                               specification, section 13).
ABORT to safe state            1 edge after the byte cycle: 4 edges after
                               the TCK rise of bit 7
TDO after TCK fall             3 edges (section 7)
TRST_N to Test-Logic-Reset     3 edges after the pin falls (2 sync + 1)
streaming at TCK = 6.144 MHz   40 TCK = 320 cycles per record:
                               153,600 records a second
============================== ============================================

The RUN and ABORT counts are the same through ``elver_cmd_arb`` (section 9)
and alone in ``elver_jtag_top``. At the streaming rate above, the capture
rates that cannot overflow are those of the elver-seq specification
(section 8, Sustainable rates) with half the drain rate (one record per 320
cycles instead of 160).

Synthesis
---------

``make synth BLOCK=elver_jtag_top`` (OpenROAD flow to floorplan on IHP SG13G2,
slow corner, 20.345 ns clock, 20% of the period as input and output delay
on every port; synthesized without ABC, as every block of the project):

=============================== =============================================
figure                          ``make synth BLOCK=elver_jtag_top``
=============================== =============================================
cells                           437
cell area                       7,092 um2
worst setup slack, slow corner  +14.868 ns
worst path                      the instruction register to the command port's ``cmd_tx_load_o``
=============================== =============================================

``elver_jtag_top`` holds the TAP and its data registers; the command-port
arbiter is synthesized with the system top.

No layout was run for this block alone (``make pnr BLOCK=elver_jtag_top`` is
available but was not run); the figures are before placement, with ideal
clocks and unbuffered resets.

11. Memory BIST instruction
===========================

MBIST (IR 0x4) reaches the March memory BIST (memory BIST specification,
section 9) in the style of the optional RUNBIST instruction of IEEE 1149.1
(IEEE Standard Test Access Port and Boundary-Scan Architecture, the clause
on instructions).
The TAP has a start output and a 32-bit result input for it
(``elver_jtag_tap``: ``bist_start_o``, ``bist_result_i``).

================================ ==========================================
TAP event                        effect
================================ ==========================================
detected TCK rise in Update-IR   ``bist_start_o`` high for one cycle, the
with TMS 0 (entering             cycle after the rise (a flop), which is
Run-Test/Idle) while the         the first cycle in Run-Test/Idle
instruction is MBIST
detected TCK rise in Capture-DR, the DR takes ``bist_result_i`` of that
MBIST selected                   cycle
detected TCK rise in Shift-DR,   the 32-bit DR shifts: TDI enters at bit
MBIST selected                   31, bit 0 goes to TDO after the next
                                 detected fall (as IDCODE)
Update-DR, entering Run-Test/    nothing; no start
Idle from Update-DR, test reset
================================ ==========================================

The instruction becomes current on the detected TCK fall in Update-IR
(section 4), so the rise that leaves Update-IR already sees it. Leaving
Update-IR with TMS 1 (to Select-DR) starts nothing; the next start needs a
new IR scan. Counted from the TCK pin rise that enters Run-Test/Idle: two
synchronizer edges, the rise detected in cycle r, ``bist_start_o`` in cycle
r+1. ``elver_jtag_top`` ties ``bist_result_i`` to 0 and leaves
``bist_start_o`` unconnected, so there MBIST reads 32 zero bits and starts
nothing; ``elver_sys_top`` connects both to the memory BIST.
