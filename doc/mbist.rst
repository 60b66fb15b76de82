=====================================
elver-seq March memory BIST
=====================================

.. contents::
   :local:
   :depth: 2

1. Function
===========

The memory BIST is a companion block of the sequencer. It runs the March C-
test over the program memory and the capture memory through their memory
test ports (sequencer specification, section 17), at the full physical width
of each memory, padding bits included, with one of three data backgrounds or
all of them in turn and an optional retention pause. It reports pass or fail
per memory, the first failing memory, address, March element, operation,
background and bit vector, and a saturating fail count.

A test is started by an AMBA 3 APB register write (configuration from the
registers) or by the JTAG front end's MBIST instruction (a fixed default
configuration, section 9), and is refused while the sequencer runs.

One clock, ``clk_i`` (49.152 MHz); the conventions of the sequencer
specification, section 2 (*edge n*, *cycle n*), apply: a flop written on edge
n shows its value in cycle n; a decision taken in cycle c takes effect on edge
c+1.

::

                     APB slave          bist_start_i   seq_running_i
                         |                    |              |
   +---------------------v--------------------v--------------v-------+
   | elver_mbist_top                                                 |
   |  +------------------------+  cfg   +---------------------------+ |
   |  | elver_mbist_regs       |=======>| elver_mbist_ctrl          | |
   |  | APB slave, CFG, PAUSE, |<=======| start and refusal, March  | |
   |  | IRQ, result register   | status | C- sequence, backgrounds, | |
   |  +---+--------------+-----+        | compare, first fail, count| |
   |      |              |              +------+--------------+-----+ |
   |      v              v                     |              |       |
   |    irq_o      bist_result_o      mtest_prog (32)   mtest_cap (44)|
   +-----------------------------------------+--------------+--------+
                                             v              v
                                  program memory     capture memory
                                  test port          test port

====================== ======================================================
unit / interface       function
====================== ======================================================
``elver_mbist_pkg``    widths, register offsets and fields, March element
                       table, operation and background codes
``elver_mbist_cfg_if`` regs to ctrl: configuration and action pulses; ctrl
                       to regs: run state, results, the end event
``elver_mbist_regs``   APB slave, CFG, PAUSE, IRQ_EN, IRQ_STATUS, interrupt
                       pin, JTAG result register
``elver_mbist_ctrl``   start and refusal rules, the March sequence, the data
                       backgrounds, the two test ports (``elver_mtest_if``,
                       modport ``ctrl``), compare, results
``elver_mbist_top``    the two units, flat ports, wiring only
====================== ======================================================

File list ``rtl/mbist/mbist.f``.

2. Pins of ``elver_mbist_top``
==============================

Every output is a flop output. Reset values are given.

========================= === ===== ===== ===================================
port                      dir width reset notes
========================= === ===== ===== ===================================
``clk_i``                 in  1     --    49.152 MHz
``rst_ni``                in  1     --    synchronous, active low
``seq_running_i``         in  1     --    sequencer busy: the core's
                                           ``seq_busy_o``
``apb_psel_i``            in  1     --    PSEL
``apb_penable_i``         in  1     --    PENABLE
``apb_pwrite_i``          in  1     --    PWRITE
``apb_paddr_i``           in  12    --    PADDR[11:0]; bits [1:0] ignored
``apb_pwdata_i``          in  32    --    PWDATA
``apb_prdata_o``          out 32    0     PRDATA, zero outside a read
``apb_pready_o``          out 1     0     PREADY
``apb_pslverr_o``         out 1     0     PSLVERR
``bist_start_i``          in  1     --    start pulse from the JTAG TAP
                                          (one cycle, section 9)
``bist_result_o``         out 32    0     result vector to the TAP (section
                                          8)
``irq_o``                 out 1     0     interrupt, active high: a test
                                          ended (masked by IRQ_EN)
``prog_test_mode_o``      out 1     0     program memory test port
``prog_we_o``             out 1     0     (``elver_mtest_if``, ``AW`` 6,
``prog_waddr_o``          out 6     0     ``DW`` = ``PROG_PHYS_W`` = 32)
``prog_wdata_o``          out 32    0
``prog_raddr_o``          out 6     0
``prog_rdata_i``          in  32    --    word read at ``prog_raddr_o`` of
                                          the previous cycle
``cap_test_mode_o``       out 1     0     capture memory test port
``cap_we_o``              out 1     0     (``AW`` 6, ``DW`` =
``cap_waddr_o``           out 6     0     ``CAP_PHYS_W`` = 44)
``cap_wdata_o``           out 44    0
``cap_raddr_o``           out 6     0
``cap_rdata_i``           in  44    --    word read at ``cap_raddr_o`` of
                                          the previous cycle
========================= === ===== ===== ===================================

A memory's ``test_mode`` is high only in the cycles of a test that includes
that memory (section 6). In every other cycle all outputs of its test port
are 0.

3. Parameters
=============

The block has no parameters of its own. Its sizes come from the sequencer's
package (``elver_pkg``):

=================== ===== ===================================================
name                value meaning
=================== ===== ===================================================
N (``PROG_DEPTH``,  64    words of each memory; both memories must have the
``CAP_DEPTH``)            same depth (elaboration stops otherwise)
``PROG_PHYS_W``     32    program memory physical word, 24 data bits and 8
                          padding bits (sequencer specification, section 15)
``CAP_PHYS_W``      44    capture memory physical word, 40 data bits and 4
                          padding bits
=================== ===== ===================================================

Fixed sizes of the block: retention pause 24 bits, fail count 16 bits, fail
vector 44 bits (``CAP_PHYS_W``), result vector 32 bits.

4. Registers
============

APB window of 4 KB (system page, section 5: region 0x3000), word registers
at PADDR[11:2]. Access types: RW read and write; RO read only; W1 write one
for an action, reads 0; W1C write one to clear.

PSLVERR is returned, and the write has no effect, for: an address not in the
table (read or write); a write to an RO register; a write to CFG with MEM = 0
or BG = 0. Reads of mapped registers never fail. Writes to CTRL never fail:
a refused start is reported by STATUS.REFUSED (section 7).

====== ============== ==== =========== =========================================
offset name           type reset       fields
====== ============== ==== =========== =========================================
0x00   CTRL           W1   0x0         [0] START: start a test with CFG and
                                       PAUSE; [1] REFUSED_CLR: clear
                                       STATUS.REFUSED
0x04   CFG            RW   0x73        [1:0] MEM: [0] program memory, [1]
                                       capture memory; [6:4] BG: [4] solid,
                                       [5] checkerboard, [6] column stripe;
                                       [8] STOP_ON_FAIL
0x08   PAUSE          RW   0x0         [23:0] retention pause, cycles
0x0C   STATUS         RO   0x0         [0] BUSY, [1] DONE, [2] REFUSED,
                                       [3] STOPPED, [4] PROG_PASS,
                                       [5] CAP_PASS, [6] PROG_FAIL,
                                       [7] CAP_FAIL, [9:8] RUN_MEM,
                                       [14:12] RUN_BG, [15] RUN_STOP,
                                       [16] RUN_JTAG
0x10   FAIL_COUNT     RO   0x0         [15:0] failing compares (saturating)
0x14   FIRST_FAIL     RO   0x0         [5:0] ADDR, [10:8] ELEM, [13:12] OP,
                                       [17:16] BG, [24] MEM, [31] VALID
0x18   FAIL_BITS_LO   RO   0x0         [31:0] first fail vector, bits 31..0
0x1C   FAIL_BITS_HI   RO   0x0         [11:0] first fail vector, bits 43..32
0x20   IRQ_EN         RW   0x0         [0] DONE
0x24   IRQ_STATUS     W1C  0x0         [0] DONE
0x28   RESULT         RO   0x0         [31:0] the JTAG result vector,
                                       ``bist_result_o`` (section 8)
====== ============== ==== =========== =========================================

Unlisted bits read 0 and are ignored on write. Fields:

* CFG takes effect at the next start; a write during a test changes nothing
  of that test (the test runs on a copy taken at its start, shown in
  STATUS.RUN_*). CFG.MEM selects the memories, CFG.BG the backgrounds run in
  turn (section 5), CFG.STOP_ON_FAIL ends the test at its first failing
  compare. PAUSE is copied at the start too.
* STATUS.BUSY: a test is running (from the start edge to the end edge,
  section 6). STATUS.DONE: the last accepted test has ended; cleared by the
  next accepted start. STATUS.REFUSED: sticky, set by a refused start
  (section 7), cleared by CTRL.REFUSED_CLR unless a refusal happens in the
  same cycle (the refusal wins); a start never clears it. STATUS.STOPPED:
  the last test ended at a failing compare (STOP_ON_FAIL).
* STATUS.PROG_FAIL, CAP_FAIL: the memory had at least one failing compare in
  the last test. STATUS.PROG_PASS = DONE and RUN_MEM[0] and not PROG_FAIL
  and not STOPPED; CAP_PASS likewise with RUN_MEM[1]. A memory not in the
  test has neither PASS nor FAIL; a test stopped early passes no memory.
* STATUS.RUN_MEM, RUN_BG, RUN_STOP: the configuration of the last accepted
  test; RUN_JTAG: it was started by the JTAG instruction. They keep their
  values until the next accepted start.
* FAIL_COUNT: failing compares of the last test, one per memory and read
  whose word differs from the expected word in any bit, saturating at
  0xFFFF; cleared by an accepted start.
* FIRST_FAIL and FAIL_BITS: the first failing compare of the last test
  (section 8); all zero while VALID is 0; cleared by an accepted start.
* IRQ_STATUS.DONE is set on the end edge of every test; a one written
  clears it, but an end in the same cycle wins. ``irq_o`` is high in cycle
  c+1 when IRQ_STATUS AND IRQ_EN is non-zero in cycle c.
* CTRL acts on the edge that ends the access phase: START and REFUSED_CLR
  in the same write clear first, then the start's own refusal (if any) sets
  REFUSED.

APB timing is that of the drain engine (drain engine specification,
section 3, APB timing): PREADY high exactly in the cycle after the setup
phase, read data and PSLVERR decided in the setup phase and registered,
a write acting on the edge that ends the access phase, PRDATA and PSLVERR
zero outside the access phase of a read or a failing transfer.

5. March C- and data backgrounds
================================

Elements, run in this order over the N = 64 words (addresses 0 .. 63):

======= ========= ================ ============ ===========================
element direction operations, per  operations   memory after the element
                  address in order per element
======= ========= ================ ============ ===========================
M0      up        w0               N            background
M1      up        r0, w1           2N           inverse
M2      up        r1, w0           2N           background
M3      down      r0, w1           2N           inverse
M4      down      r1, w0           2N           background
M5      up        r0               N            background
======= ========= ================ ============ ===========================

*up* is address 0, 1, .. 63; *down* is 63, 62, .. 0. Every operation of an
address is done before the next address, and every element before the next
one: 10N = 640 operations per background, one per cycle, in exactly this
order. ``w0`` writes the background word, ``w1`` its inverse; ``r0`` reads
and expects the background word, ``r1`` its inverse.

Operation codes (FIRST_FAIL.OP): 0 ``w0``, 1 ``w1``, 2 ``r0``, 3 ``r1``.
Only reads fail, so OP is 2 or 3; ELEM is the element number 0 .. 5.

Backgrounds: D(a, b) is bit b of the background word at address a (b from 0
to the physical width less one, a from 0 to 63):

============= ======== =============== ========================================
background    code     D(a, b)         words (32 bits shown)
============= ======== =============== ========================================
solid         0        0               every word 0x0000_0000
checkerboard  1        a[0] XOR b[0]   even a: 0xAAAA_AAAA, odd a: 0x5555_5555
column stripe 2        b[0]            every word 0xAAAA_AAAA
============= ======== =============== ========================================

The code is FIRST_FAIL.BG; the background's bit in CFG.BG is bit 4 + code,
in STATUS.RUN_BG bit 12 + code.

The capture memory's 44-bit words follow the same rule (solid 0x000_0000_0000,
column stripe 0xAAA_AAAA_AAAA). The patterns are logical, by address and bit
index; the macros' physical arrangement of rows and columns is not
modelled. The selected backgrounds run in the order solid, checkerboard,
column stripe, each a complete March C- (with its pauses), back to back.

Both selected memories are tested in lockstep: the same operation at the
same address in the same cycle, each at its own width. The test time does
not depend on which memories are selected.

Retention pause. With PAUSE = P > 0, P cycles with no operation are inserted
after M0 (the memory holds the background) and after M1 (it holds the
inverse), so each value is held for at least P cycles before it is read. P
= 0: no pause. At 49.152 MHz the longest pause, 2^24 - 1 cycles, is 341 ms.

6. Operation schedule
=====================

A port carries at most one operation per cycle: a write (``we`` 1,
``waddr``, ``wdata``) or a read (``raddr``, ``we`` 0). The RAM samples both
on the edge that ends the cycle; the read word is on ``rdata`` in the next
cycle and is compared there, while the next operation is already on the
port. A pipelined r-then-w on one address therefore reads on one edge and
writes on the next; the write never waits for the compare.

The read port reads in every cycle (sequencer specification, section 15),
so its address is never the write address of the same cycle: in a write
cycle ``raddr`` is the bitwise inverse of ``waddr`` (it differs in every bit;
the word read is ignored). In a cycle with no operation (pause, the last
compare cycle) ``we``, ``waddr``, ``wdata`` and ``raddr`` are 0. In a read
cycle ``waddr`` and ``wdata`` are 0.

Port signals (both memories alike), ``~x`` the inverse, D(a) the background
word at a:

============== ====== ========= ========= ========= =====================
operation      ``we`` ``waddr`` ``wdata`` ``raddr`` compare, next cycle
============== ====== ========= ========= ========= =====================
w0 at a        1      a         D(a)      ~a        --
w1 at a        1      a         ~D(a)     ~a        --
r0 at a        0      0         0         a         ``rdata`` vs D(a)
r1 at a        0      0         0         a         ``rdata`` vs ~D(a)
none           0      0         0         0         --
============== ====== ========= ========= ========= =====================

Start of M1 (solid background, P = 0, start decided in cycle s, so M1
begins in cycle s+65). Each column is one cycle; the RAM takes the port
values on the edge at the column's right end:

::

   cycle       s+64   s+65   s+66   s+67   s+68   s+69
   op          w0@63  r0@0   w1@0   r0@1   w1@1   r0@2
   we          1      0      1      0      1      0
   waddr       63     0      0      0      1      0
   wdata       0      0      ~0     0      ~0     0
   raddr       0      0      63     1      62     2
   rdata       -      -      m[0]   -      m[1]   -
   compare                   r0@0          r0@1
   results                          r0@0          r0@1    (from this cycle)

   edge s+65: writes 63, reads 0     edge s+66: reads 0 (no write)
   edge s+67: writes 0, reads 63     edge s+68: reads 1 (no write)

The write to address 0 (edge s+67) comes one edge after its read (edge
s+66); the read of address 1 (edge s+68) comes after the write to address 0,
as March C- requires. The boundary where an up element ends and a down
element begins on the same address (M2 into M3, at 63):

::

   cycle       t      t+1    t+2    t+3
   op          r1@63  w0@63  r0@63  w1@63
   we          0      1      0      1
   waddr       0      63     0      63
   raddr       63     0      63     0
   compare            r1@63         r0@63

Edge t+2 writes 63 and reads 0; edge t+3 reads 63 and sees that write.
M4 into M5 (w0 at 0, then r0 at 0) is the same in the other direction;
M0 into M1 and M5 into the next background's M0 change address.

Cycle of each operation, for the background with index j among the B
selected ones (j = 0 .. B-1), start decided in cycle s, R = 640 + 2P:

=================== ================================== =====================
element             cycle of operation k at address a  address order
=================== ================================== =====================
M0 (w0)             s+1 + jR + a                       up
pause               s+1 + jR + 64 .. + 64 + P - 1      --
M1 (r0 k=0, w1 k=1) s+1 + jR + 64 + P + 2i + k         up, a = i
pause               s+1 + jR + 192 + P .. + 192 + 2P-1 --
M2 (r1, w0)         s+1 + jR + 192 + 2P + 2i + k       up, a = i
M3 (r0, w1)         s+1 + jR + 320 + 2P + 2i + k       down, a = 63 - i
M4 (r1, w0)         s+1 + jR + 448 + 2P + 2i + k       down, a = 63 - i
M5 (r0)             s+1 + jR + 576 + 2P + a            up
=================== ================================== =====================

Run timing:

* Start edge s+1: BUSY 1, DONE 0, the results cleared, STATUS.RUN_* set,
  ``test_mode`` high for each selected memory, the first operation (w0 at 0) on the port.
* Last operation: r0 at 63 of M5 of the last background, cycle
  L = s + BR. Its compare is in cycle L+1, a cycle with ``test_mode`` still
  high and no operation.
* End edge L+2 = s + 2 + BR: ``test_mode`` low and every port output 0,
  BUSY 0, DONE 1, IRQ_STATUS.DONE 1, the last compare's result in the
  registers; ``irq_o`` from edge L+3 if enabled.
* With STOP_ON_FAIL, a failing compare in cycle f makes edge f+1 the end
  edge (STOPPED 1): the operation on the port in cycle f (a write, or the
  next read, whose word is never compared) is the last one.

``test_mode`` is high for 1 + BR cycles of a full test.

================================ ================ ===========================
test (either memory or both)     test mode cycles start cycle to DONE
================================ ================ ===========================
one background, P = 0            641              s+642 (13.06 us)
three backgrounds, P = 0         1,921            s+1922 (39.10 us)
(default, JTAG)
B backgrounds, pause P           1 + B(640 + 2P)  s + 2 + B(640 + 2P)
================================ ================ ===========================

7. Start and refusal
====================

A start request is CTRL.START = 1 written (cycle s = the access phase of the
write) or ``bist_start_i`` high in cycle s. In cycle s:

======================================= ====================================
condition in cycle s                    result on edge s+1
======================================= ====================================
not BUSY and ``seq_running_i`` = 0      accepted: the test starts (section
                                        6) with CFG and PAUSE (APB) or the
                                        default configuration (JTAG)
``seq_running_i`` = 1                   refused: no test, REFUSED 1; BUSY,
                                        DONE and every result unchanged
BUSY                                    refused: the running test goes on,
                                        REFUSED 1
APB and JTAG start in the same cycle    one request: the JTAG one (default
                                        configuration, RUN_JTAG 1), accepted
                                        or refused as above
======================================= ====================================

``seq_running_i`` is looked at only in the start cycle. While a test runs
the core itself keeps the sequencer from starting: with either
``test_mode`` high it refuses RUN, WRITE_WORD and READ_WORD with BUSY, and
its capture FIFO is held empty and takes no push (sequencer specification,
section 17, Memory test port). After the test the capture FIFO is empty and
every program word counts as unwritten, even after a test of the capture
memory alone: a RUN without a reload halts with UNWRITTEN at PC 0 (the same
section). The host reloads the program after a memory test.

A RUN that the core accepts in the start cycle itself is seen here: in the
system top ``seq_running_i`` is the core's ``seq_busy_o``, which is high in
that cycle as well as while RUNNING (sequencer specification, section 17),
so the start is refused and the program runs. Driven from ``running_o``
instead, the RUN and the test would both go ahead on edge s+1.

There is no abort: a test runs to its end edge (section 6) or until
``rst_ni``. Reset ends it at once: ``test_mode`` low on the first edge with
``rst_ni`` low, every register to its reset value.

8. Results
==========

A compare is *failing* for a memory when the read word differs from the
expected word in any of its physical bits. On the edge after the compare
cycle:

* PROG_FAIL or CAP_FAIL is set for each failing memory;
* FAIL_COUNT increases by the number of failing memories (1 or 2),
  saturating at 0xFFFF;
* the first failing compare of the test (VALID still 0) is recorded:
  MEM, ADDR, ELEM, OP and BG of the read, and the fail vector, expected
  word XOR read word, at the memory's physical width (the program memory's
  vector in bits 31..0, bits 43..32 zero). If both memories fail in that
  compare, the program memory is recorded (MEM 0) and both FAIL bits are
  set; the capture memory's vector of that compare is not kept.

FIRST_FAIL.MEM: 0 program memory, 1 capture memory. BG: 0 solid, 1
checkerboard, 2 column stripe.

JTAG result vector (``bist_result_o``, RESULT register, the MBIST data
register of the JTAG front end), 32 bits, registered: in cycle c it shows
the state of cycle c-1.

::

   [0]      DONE          [1]      BUSY          [2]      REFUSED
   [3]      STOPPED       [4]      PROG_PASS     [5]      CAP_PASS
   [6]      PROG_FAIL     [7]      CAP_FAIL      [8]      FIRST_FAIL.MEM
   [14:9]   FIRST_FAIL.ADDR                      [17:15]  FIRST_FAIL.ELEM
   [19:18]  FIRST_FAIL.OP                        [21:20]  FIRST_FAIL.BG
   [27:22]  FIRST_BIT: index of the lowest set bit of the fail vector
   [31:28]  FAIL_COUNT, saturated at 15

Fields [27:8] are 0 while FIRST_FAIL.VALID is 0 (no fail). After reset the
vector is 0.

9. JTAG instruction MBIST
=========================

The JTAG front end (JTAG front end specification, section 11) has the
instruction MBIST, IR code 0x4, in the style of the optional RUNBIST
instruction of IEEE 1149.1 (IEEE Standard Test Access Port and
Boundary-Scan Architecture, the clause on instructions):

* Start. On the detected TCK rise in Update-IR with TMS 0 (the rise that
  enters Run-Test/Idle) while the instruction is MBIST (it became current on
  the detected fall in Update-IR before), the TAP raises its start output for
  one cycle, the cycle after that rise, which is the first cycle with the
  TAP in Run-Test/Idle. That is this block's ``bist_start_i`` cycle s.
  From the TCK pin rise: 2 synchronizer edges, the rise detected in cycle r,
  start in cycle r+1 = s, ``test_mode`` high from edge s+1 = r+2.
* Default configuration: both memories, all three backgrounds, no pause, no
  stop on fail (CFG and PAUSE reset values); the registers CFG and PAUSE are
  not changed. A full test ends 1,922 cycles after the start cycle
  (section 6): about 39.1 us, 241 TCK periods at TCK = clk/8.
* Only that entry starts a test: entering Run-Test/Idle from Update-DR,
  staying in it, or leaving it starts nothing and stops nothing. A test runs
  on the core clock to its end whatever the TAP does; the test reset and
  Test-Logic-Reset do not stop it. To run again, scan MBIST into the IR
  again and enter Run-Test/Idle.
* Result. The MBIST data register is 32 bits; on the detected TCK rise in
  Capture-DR it takes the result vector (section 8) of that cycle, and it
  shifts LSB first with the timing of the other data registers (TDO after
  the detected TCK fall). Update-DR changes nothing. An adapter polls it
  until DONE = 1 and BUSY = 0.

A refused JTAG start (sequencer running, or a test running) sets REFUSED,
visible in the result vector bit 2.

10. Integration
===============

* In ``elver_sys_top`` the two test ports are the core's ``mtest_prog`` and
  ``mtest_cap`` (sequencer specification, section 17), ``seq_running_i`` is
  the core's ``seq_busy_o``, ``bist_start_i`` and ``bist_result_o`` connect to
  the JTAG TAP's ``bist_start_o`` and ``bist_result_i`` (JTAG front end
  specification, section 11), and the APB port is region 0x3 of the system
  APB decoder (system page, section 5).
* ``irq_o`` is a level, active high, from a flop.
* The controller holds no memory of its own; every output is a flop output
  and every control flop is reset by ``rst_ni``.
* Used alone, ``elver_mbist_top`` drives any pair of 64-word memories with a
  one-cycle synchronous read through the same ports; tie ``seq_running_i``
  and ``bist_start_i`` low if there is no sequencer or TAP.

Synthesis
---------

``make synth BLOCK=elver_mbist_top`` (OpenROAD flow to floorplan on IHP SG13G2,
slow corner, 20.345 ns clock, 20% of the period as input and output delay
on every port; synthesized without ABC, as every block of the project):

=============================== =============================================
figure                          ``make synth BLOCK=elver_mbist_top``
=============================== =============================================
cells                           2,397
cell area                       33,646 um2
worst setup slack, slow corner  +13.373 ns
worst path                      the capture memory's read data to the capture test port's write address register
=============================== =============================================

No layout was run for this block alone (``make pnr BLOCK=elver_mbist_top`` is
available but was not run); the figures are before placement, with ideal
clocks and unbuffered resets.
