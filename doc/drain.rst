=====================================
elver-seq AHB burst drain engine
=====================================

.. contents::
   :local:
   :depth: 2

1. Function
===========

The drain engine is a companion block of the sequencer. It owns the read side
of the capture FIFO (through the owner switch of the core) and writes the
capture records into a ring buffer in system memory as an AMBA 2 AHB master,
in locked INCR16 bursts of eight records. Software reads the ring and hands
the space back through an AMBA 3 APB register block; an interrupt reports a
ring level above a threshold, a bus error and a completed flush.

The burst sequencing follows the FIFO-to-DMA burst state machine of the LFR
EQM top level and its AHB burst DMA (LPP VHDL IP library, entity
``lpp_dma_SEND16B_FIFO2DMA``: idle, arbitration, control, control+data,
data), extended with RETRY, SPLIT and grant-loss recovery, speculative reads
with commit and rewind, and single transfers for remainders. The AHB and APB
behaviour is that of the AMBA Specification (Rev 2.0), chapter 3, and the
AMBA 3 APB Protocol Specification v1.0.

One clock, ``clk_i`` (49.152 MHz); the conventions of the sequencer
specification, section 2 (*edge n*, *cycle n*), apply: a flop written on edge
n shows its value in cycle n; a decision taken in cycle c takes effect on edge
c+1.

::

             capture FIFO read port (elver_capr_if, drain side)
      head_valid head_record level flush    take commit rewind
                 |                             ^
   +-------------v-----------------------------+------------------------+
   | elver_drain_top                                                    |
   |  +-----------------------+  xfer   +-----------------------------+ |
   |  | elver_drain_ctrl      |========>| elver_drain_ahb             | |
   |  | collect, burst buffer |<========| AHB master burst FSM        |--> AHB
   |  | (8 records, RAM),     | beat rd |  IDLE ARB CTRL DATA         |<-- master
   |  | seq numbers, ring WR, |         +-----------------------------+ |
   |  | commit / rewind       |                                         |
   |  +-----------^-----------+                                         |
   |              | cfg / status / events                               |
   |  +-----------v-----------+                                         |
   |  | elver_drain_regs      |<--> APB slave                           |
   |  | registers, irq        |---> irq_o, drain_req_o                  |
   |  +-----------------------+<--- drain_owner_i, seq_running_i        |
   +--------------------------------------------------------------------+

========================== =================================================
unit / interface           function
========================== =================================================
``elver_drain_pkg``        widths, register offsets and fields, AHB codes
``elver_drain_ring_level`` ring level from the write and read indices (section
                           5); one in the registers, one in the control unit
``elver_drain_cfg_if``     regs to ctrl: configuration, actions; ctrl to regs:
                           status, counters, events
``elver_drain_xfer_if``    ctrl to ahb: transaction start, address, beat count,
                           mode, beat data; ahb to ctrl: done, error, address
``elver_drain_regs``       APB slave, register file, interrupt status and pin
``elver_drain_ctrl``       record collection, burst buffer (``elver_ram_1r1w``,
                           8 x 64), sequence numbers, ring write index, commit,
                           rewind, flush and idle-time rules
``elver_drain_ahb``        AHB master: arbitration, address and data phases,
                           two-cycle responses, re-issue after RETRY, SPLIT and
                           grant loss
``elver_drain_top``        the three units, flat ports, wiring only
========================== =================================================

2. Pins of ``elver_drain_top``
==============================

Every output is a flop output. Reset values are given.

======================== === ===== ===== ==================================
port                     dir width reset notes
======================== === ===== ===== ==================================
``clk_i``                in  1     --    49.152 MHz
``rst_ni``               in  1     --    synchronous, active low
``ahb_hbusreq_o``        out 1     0     HBUSREQ
``ahb_hlock_o``          out 1     0     HLOCK
``ahb_hgrant_i``         in  1     --    HGRANT
``ahb_htrans_o``         out 2     IDLE  HTRANS: 00 IDLE, 10 NONSEQ, 11 SEQ;
                                         BUSY (01) is never driven
``ahb_hburst_o``         out 3     000   000 SINGLE, 001 INCR, 111 INCR16
``ahb_hsize_o``          out 3     010   always word
``ahb_haddr_o``          out 32    0     HADDR
``ahb_hwrite_o``         out 1     1     always write
``ahb_hwdata_o``         out 32    0     HWDATA
``ahb_hprot_o``          out 4     0011  data, privileged, not bufferable,
                                         not cacheable
``ahb_hready_i``         in  1     --    HREADY (bus-wide)
``ahb_hresp_i``          in  2     --    00 OKAY, 01 ERROR, 10 RETRY,
                                         11 SPLIT
``apb_psel_i``           in  1     --    PSEL
``apb_penable_i``        in  1     --    PENABLE
``apb_pwrite_i``         in  1     --    PWRITE
``apb_paddr_i``          in  12    --    PADDR[11:0]; bits [1:0] ignored
``apb_pwdata_i``         in  32    --    PWDATA
``apb_prdata_o``         out 32    0     PRDATA, zero outside a read
``apb_pready_o``         out 1     0     PREADY
``apb_pslverr_o``        out 1     0     PSLVERR
``irq_o``                out 1     0     interrupt, active high
``cap_head_valid_i``     in  1     --    FIFO head valid
``cap_head_record_i``    in  40    --    FIFO head record
``cap_take_o``           out 1     0     take
``cap_commit_o``         out 1     0     commit
``cap_rewind_o``         out 1     0     rewind
``cap_level_i``          in  7     --    FIFO level (committed occupancy)
``cap_overflow_i``       in  1     --    FIFO sticky overflow
``cap_dropped_count_i``  in  16    --    FIFO dropped count
``cap_flush_i``          in  1     --    FIFO clear in this cycle
``seq_running_i``        in  1     --    sequencer running
``drain_owner_i``        in  1     --    actual FIFO owner (1 drain)
``drain_req_o``          out 1     0     requested owner (CTRL.OWNER)
======================== === ===== ===== ==================================

The capture port carries the signals of the core's drain port
(``elver_capr_if``, sequencer specification section 8, FIFO). The drain
engine never clears the FIFO or its flags; in the system top the drain
port's ``clear_fifo`` and ``clear_flags`` are tied low.

3. Registers
============

APB window of 4 KB, word registers at PADDR[11:2]. Access types: RW read and
write; RO read only; W1 write one for an action, reads 0; W1C write one to
clear; RWI read, write only while the engine is *idle* (CTRL.EN is 0 and
STATUS.BUSY is 0 in the setup phase of the write).

PSLVERR is returned, and the write has no effect, for: an address not in the
table (read or write); a write to an RO register; a write to an RWI register
while not idle; a write to RING_RD that is not a forward move (section 5).
Reads of mapped registers never fail.

====== ============ ==== ========== =============================================
offset name         type reset      fields
====== ============ ==== ========== =============================================
0x00   CTRL         RW   0x0        [0] EN, [1] OWNER (drives ``drain_req_o``),
                                    [2] FLUSH (W1), [3] ERR_CLR (W1)
0x04   STATUS       RO   0x2        [0] BUSY, [1] FULL, [2] ERROR,
                                    [3] OWNER (``drain_owner_i``),
                                    [4] FLUSH_PEND
0x08   IDLE_TIME    RW   0x100      [15:0] remainder idle time, cycles
0x0C   IRQ_EN       RW   0x0        [0] LEVEL, [1] ERROR, [2] FLUSH_DONE
0x10   IRQ_THRESH   RW   0x0        [16:0] ring level threshold, records
0x14   IRQ_STATUS   W1C  0x0        [0] LEVEL, [1] ERROR, [2] FLUSH_DONE
0x18   RING_BASE    RWI  0x0        [31:6] ring base; [5:0] read 0
0x1C   RING_SIZE    RWI  0x0        [12:0] ring size N in 64-byte slots
0x20   RING_WR      RO   0x0        [16] wrap, [15:0] write index, records
0x24   RING_RD      RW   0x0        [16] wrap, [15:0] read index, records
0x28   RING_LEVEL   RO   0x0        [16:0] records in the ring
0x2C   SEQ          RWI  0x0        [23:0] sequence number of the next record
0x30   WRITTEN      RO   0x0        [31:0] records committed to the ring
                                    (wraps)
0x34   ERR_ADDR     RO   0x0        [31:0] HADDR of the beat that got ERROR
0x38   FIFO_STAT    RO   --         [15:0] ``cap_dropped_count_i``,
                                    [22:16] ``cap_level_i``,
                                    [24] ``cap_overflow_i``
====== ============ ==== ========== =============================================

Unlisted bits read 0 and are ignored on write. Details:

* CTRL.EN enables collection. Clearing it stops taking records; the records
  already in the burst buffer are written at once as a remainder and
  committed (section 6). STATUS.BUSY falls when nothing is held.
* CTRL.OWNER requests the FIFO (1) or gives it back to the host streamer (0).
  Clearing it has the same effect on collection as clearing EN; the owner
  switch moves when no record is taken and uncommitted.
* CTRL.FLUSH (accepted only when EN is 1 after the write) requests a drain
  flush (section 6). CTRL.ERR_CLR clears STATUS.ERROR, unless an ERROR ends
  in the same cycle (the event wins); ERR_ADDR keeps its value.
* STATUS.BUSY: a transaction is in progress, or the buffer holds records, or
  a take, commit or rewind is outstanding. STATUS.FULL: the ring has no free
  record (also when RING_SIZE is 0, as after reset). STATUS.ERROR: sticky,
  set by an ERROR response. STATUS.FLUSH_PEND: a flush is pending.
* A write to RING_BASE or RING_SIZE (accepted) also clears RING_WR, RING_RD
  and WRITTEN: the ring restarts empty.
* IRQ_STATUS bits are set by their events (section 8); a one written clears
  a bit, but an event in the same cycle wins. ``irq_o`` is high in cycle
  c+1 when IRQ_STATUS AND IRQ_EN is non-zero in cycle c.

APB timing
----------

PREADY is high exactly in the cycle after a setup phase (PSEL high, PENABLE
low), so every transfer takes two cycles with no wait state. Read data is
sampled on the edge that ends the setup phase; a write takes effect on the
edge that ends the access phase. PRDATA and PSLVERR are zero outside the
access phase of a read or a failing transfer.

::

   cycle       a       a+1      a+2
   PSEL        1       1        0
   PENABLE     0       1        0
   PADDR       REG     REG
   PREADY      0       1        0
   PRDATA      0       value    0       (reads)
   PSLVERR     0       err      0
   register                     new value (writes, from edge a+2)

4. Records in memory
====================

The ring is RING_SIZE = N slots of 64 bytes at RING_BASE (64-byte aligned):
8N records of 8 bytes. Record i of the ring (0 <= i < 8N) is at
RING_BASE + 8i, little-endian words:

====== ======== ===========================================================
offset bits     content
====== ======== ===========================================================
+0     [31:28]  tag (record bits [39:36])
+0     [27]     VALID (record bit 35, always 1)
+0     [26]     DROPPED (record bit 34): records were dropped by the FIFO
                just before this one
+0     [25:24]  record bits [33:32] (0)
+0     [23:0]   sequence number
+4     [31:0]   payload (record bits [31:0])
====== ======== ===========================================================

The sequence number is SEQ at the take of the record; SEQ then increments
(modulo 2^24). A rewind after ERROR restores SEQ to the number of the oldest
rewound record, so every record reaches memory with one number. Records lost
by a FIFO clear keep their numbers used: software sees the clear as a gap.
Records dropped by a full FIFO never had a number; DROPPED marks them.

A slot holds one burst: records 8j .. 8j+7, beats 0 .. 15 at
RING_BASE + 64j + 4k, record 8j+m in beats 2m (word 0) and 2m+1 (word 1). A
burst never crosses a 64-byte boundary, so never a 1 KB one.

5. Ring indices
===============

RING_WR (hardware) and RING_RD (software) are record indices 0 .. 8N-1 with a
wrap bit that toggles each time the index passes the end of the ring. With
C = 8N:

::

   level = WR.idx - RD.idx          if WR.wrap == RD.wrap
         = WR.idx + C - RD.idx      otherwise
   free  = C - level

RING_LEVEL shows *level*; STATUS.FULL is ``free == 0``. Software consumes
records from RD and writes RD forward. A RING_RD write is accepted only if
its index is below C, it is a valid position (same wrap bit as WR and index
<= WR.idx, or the other wrap bit and index >= WR.idx), and the level it
gives is at most the current level (RD moves forward, never past WR), all
evaluated in the setup phase; otherwise PSLVERR. The engine
writes record *WR.idx*, advances WR by the records of a transaction when
the transaction completes (section 6), and wraps WR at C.

6. Collection and transactions
==============================

The engine *collects* while EN = 1, OWNER = 1, ``drain_owner_i`` = 1,
STATUS.ERROR = 0 and no transaction is in progress. It keeps at most one
transaction's records in the burst buffer: *fill* records, 0 .. 8.

Limits, evaluated every cycle: *room* = 8 - (WR.idx mod 8), records to the
next 64-byte boundary; L = min(room, free). Fill never exceeds L.

Take. ``cap_take_o`` is high in cycle c+1 if in cycle c: the engine
collects, ``cap_head_valid_i`` = 1, ``cap_take_o`` = 0, ``cap_flush_i`` = 0,
fill < L, and no transaction starts in cycle c. A take is *accepted* when
``cap_head_valid_i`` is 1 and ``cap_flush_i`` is 0 in its own cycle: the
head record goes into buffer entry *fill* with the current SEQ, and fill and
SEQ increment on the next edge. An unaccepted take is ignored. Takes are
therefore at most every other cycle.

Idle time. The counter *idle* is 0 in cycle c+1 if a take is accepted in
cycle c or fill is 0 in cycle c; otherwise it counts cycles (saturating at
65535). The idle time has expired in a cycle in which fill >= 1 and
idle >= IDLE_TIME.

Start. A transaction starts in cycle c (the bus side enters ``ARB`` on
edge c+1, section 7) if in cycle c: ``cap_take_o`` = 0, ``cap_flush_i`` =
0, no transaction is in progress, no commit or rewind is outstanding,
STATUS.ERROR = 0, fill >= 1, and one of the conditions below. Fill = 8 always gives a burst; any other
condition gives singles.

===================================== =====================================
condition                             transaction
===================================== =====================================
fill = 8 (then room = 8)              burst: INCR16, 16 beats
fill = L < 8                          singles: 2 x fill SINGLE writes
idle time expired                     singles
flush pending and untaken = 0         singles
EN = 0, OWNER = 0 or                  singles
``drain_owner_i`` = 0
===================================== =====================================

*untaken* = ``cap_level_i`` - *held*, where *held* counts the records taken
and not yet committed (accepted takes up, commits down, cleared by a rewind
or a FIFO clear): the records in the FIFO that the engine has not taken,
including one pushed in the previous cycle and not yet at the head.

Commit. On the edge that ends the last beat's data phase with OKAY (edge e):
WR advances by fill (wrapping at C), WRITTEN grows by fill, fill returns to
0, and ``cap_commit_o`` is high in cycles e .. e+fill-1, one record each.
Collection of the next transaction may start in cycle e (first take in
e+1).

Rewind. On the edge that ends a beat's data phase with ERROR (edge e):
STATUS.ERROR and IRQ_STATUS.ERROR are set, ERR_ADDR takes the beat's HADDR,
fill returns to 0, SEQ returns to the number of the transaction's first
record, and ``cap_rewind_o`` is high in cycle e: every taken record goes back
to the FIFO (nothing was committed since the transaction started, so the
rewind point is its first record). WR and WRITTEN do not change. The engine
stays stopped until CTRL.ERR_CLR; a pending flush is cancelled.

RETRY and SPLIT re-send the retried beat and the rest of the transaction from
the buffer (section 7); they change nothing here.

FIFO clear. In a cycle with ``cap_flush_i`` = 1 every taken record is gone:
on the next edge fill, held and any outstanding commits are cleared and a
take of that cycle is not accepted; SEQ keeps its value. A transaction in
progress runs to its end on the bus (a defined-length burst is not cut) but
is *void*: on its completion nothing is committed and WR and WRITTEN do not
change, so the slot written is outside the ring's content and is written
again by the next transaction. An ERROR on a void transaction sets
STATUS.ERROR and ERR_ADDR as usual; there is nothing to rewind.

Flush. A drain flush is requested by CTRL.FLUSH or by a fall of
``seq_running_i`` (1 in cycle c-1, 0 in cycle c: pending from edge c+1),
either only while EN = 1. While pending, collection goes on as usual (full
bursts at 8), and the remainder is written as soon as untaken is 0. The
flush is done in a cycle in which it is pending, fill = 0, no take, commit,
rewind or transaction is outstanding, untaken = 0, EN = 1 and
``drain_owner_i`` = 1:
FLUSH_PEND clears and IRQ_STATUS.FLUSH_DONE is set on the next edge. EN = 0
cancels a pending flush without FLUSH_DONE. The ERROR response cancels a
pending flush, also one requested in its cycle, without FLUSH_DONE; a
request while STATUS.ERROR is set stays pending. A flush completes only
while the engine owns the FIFO and the ring has room for what is there.

Bursts stay aligned: after singles that leave WR.idx off a multiple of 8, the
next transaction is limited to room records and written with singles
(fill = L < 8) as soon as room records are collected; the one after it starts
on a slot boundary.

Ring full: while free = 0 the engine takes nothing; the FIFO fills and its
drop-newest rule and sticky overflow apply (sequencer specification section
8). Taking resumes when software moves RD.

7. AHB master
=============

States (after the reference burst FSM):

========== ===================================================================
state      meaning
========== ===================================================================
``IDLE``   no transaction; HBUSREQ, HLOCK low; HTRANS IDLE
``ARB``    arbitration: HBUSREQ and HLOCK high, HTRANS IDLE, waiting for an
           edge with HGRANT and HREADY high; the next beat to issue is known
``CTRL``   one of our address phases (NONSEQ or SEQ) is on the bus, with or
           without a data phase of ours (the reference's control and
           control+data states)
``DATA``   the last address phase is done; the last data phase is pending
========== ===================================================================

Rules, all on an edge (``hready``, ``hgrant``, ``hresp`` are the inputs in
the cycle before the edge):

* Address phases move only on an edge with HREADY high. A new address
  phase (NONSEQ or SEQ) is driven after an edge only if HGRANT was high at
  that edge; otherwise HTRANS goes IDLE and the FSM goes to ``ARB`` with the
  next beat noted. An address phase on the bus completes at such an edge
  whatever HGRANT is.
* The first address phase of a transaction, and the first one after
  ``ARB``, is NONSEQ. In a burst the following ones are SEQ; every single
  transfer is NONSEQ. HBURST is INCR16 for a NONSEQ at beat 0 of a burst,
  INCR for a burst resumed at beat k > 0, SINGLE for singles.
* Beat k of a transaction starting at address A (A = RING_BASE + 8 WR.idx)
  is at A + 4k; beat k carries word k mod 2 of buffer record k div 2.
  HWDATA takes beat k's word on the edge on which beat k's address phase
  completes and holds it through its data phase.
* HBUSREQ and HLOCK go high on the edge the FSM enters ``ARB`` and stay high
  up to and including the last address phase; they fall on the edge on
  which the last address phase completes (``DATA``), or on an ERROR.
* Two-cycle responses: in the first cycle (HREADY low, HRESP not OKAY for
  our data phase) HTRANS goes IDLE on the next edge, cancelling the
  pipelined address phase. On the second edge (HREADY high): RETRY or SPLIT
  send the FSM to ``ARB`` with HBUSREQ and HLOCK high and the retried beat
  next; ERROR sends it to ``IDLE`` with HBUSREQ and HLOCK low and the
  transaction failed (section 6). No new address phase is driven after an
  edge on which our data phase ends with a non-OKAY response.
* The transaction completes on the edge on which the last beat's data phase
  ends with OKAY.
* A non-OKAY response with HREADY high in its first cycle breaks the
  protocol; the engine takes it as that response, and an address phase
  completing on the same edge gets its HWDATA but no response is tracked
  for it (its beat is re-sent).
* HADDR, HBURST and HWDATA hold their last value while HTRANS is IDLE.

Burst, zero wait states, grant at once (transaction started in cycle s-1)::

   cycle     s    s+1  s+2  s+3   ...  s+16 s+17 s+18
   HBUSREQ   1    1    1    1          1    0    0
   HLOCK     1    1    1    1          1    0    0
   HGRANT    1    1    1    1          1    x    x
   HTRANS    IDLE NSEQ SEQ  SEQ        SEQ  IDLE IDLE
   HBURST    -    I16  I16  I16        I16  I16  I16
   HADDR     -    A    A+4  A+8        A+60 A+60 A+60
   HWDATA    -    -    D0   D1         D14  D15  D15
   HREADY    1    1    1    1          1    1    1
   state     ARB  CTRL CTRL CTRL       CTRL DATA IDLE
   commit                                        1 x8 (s+18 .. s+25)

With w wait states on beat k, HREADY is low for w cycles at the end of beat
k's data phase; address phase k+1 and HWDATA Dk are held through them.

RETRY (or SPLIT) on beat k, zero wait states otherwise, grant kept::

   cycle     t     t+1   t+2   t+3   t+4   t+5
   HTRANS    SEQ   SEQ   IDLE  IDLE  NSEQ  SEQ
   HADDR     Ak    Ak+1  Ak+1  Ak+1  Ak    Ak+1
   HBURST    I16   I16   I16   I16   INCR  INCR   (INCR16 if k = 0)
   HWDATA    Dk-1  Dk    Dk    Dk    Dk    Dk
   HREADY    1     0     1     1     1     1
   HRESP     OKAY  RETRY RETRY OKAY  OKAY  OKAY
   state     CTRL  CTRL  CTRL  ARB   CTRL  CTRL
   HBUSREQ   1     1     1     1     1     1

In t+1 beat k gets the first RETRY cycle while Ak+1 is in its address phase;
HTRANS is IDLE in t+2, the second response cycle. The FSM is in ``ARB`` in
t+3 and, HGRANT and HREADY being high, re-issues beat k as a NONSEQ in t+4.
With a SPLIT the arbiter removes HGRANT; the FSM stays in ``ARB`` until it
is back.

Grant loss in mid-burst (HGRANT low in cycle t+1)::

   cycle     t     t+1   t+2   t+3   t+4   t+5
   HGRANT    1     0     0     1     1     1
   HTRANS    SEQ   SEQ   IDLE  IDLE  NSEQ  SEQ
   HADDR     Ak    Ak+1  Ak+1  Ak+1  Ak+2  Ak+3
   HBURST    I16   I16   I16   I16   INCR  INCR
   HWDATA    Dk-1  Dk    Dk+1  Dk+1  Dk+1  Dk+2
   HREADY    1     1     1     1     1     1
   state     CTRL  CTRL  ARB   ARB   CTRL  CTRL

Address phase k+1 completes on edge t+2 and its data phase runs in t+2; no
address is driven after that edge. The FSM re-arbitrates with HBUSREQ and
HLOCK high and continues with a NONSEQ INCR at Ak+2.

ERROR on beat k::

   cycle     t     t+1   t+2   t+3
   HTRANS    SEQ   SEQ   IDLE  IDLE
   HADDR     Ak    Ak+1  Ak+1  Ak+1
   HWDATA    Dk-1  Dk    Dk    Dk
   HREADY    1     0     1     1
   HRESP     OKAY  ERROR ERROR OKAY
   HBUSREQ   1     1     1     0
   HLOCK     1     1     1     0
   state     CTRL  CTRL  CTRL  IDLE
   rewind    0     0     0     1
   STATUS.ERROR, ERR_ADDR = Ak, IRQ_STATUS.ERROR from edge t+3; irq_o t+4

Remainder of three records, singles (started in cycle s-1)::

   cycle     s    s+1  s+2  s+3  s+4  s+5  s+6  s+7  s+8
   HBUSREQ   1    1    1    1    1    1    1    0    0
   HLOCK     1    1    1    1    1    1    1    0    0
   HTRANS    IDLE NSEQ NSEQ NSEQ NSEQ NSEQ NSEQ IDLE IDLE
   HBURST    -    SGL  SGL  SGL  SGL  SGL  SGL  SGL  SGL
   HADDR     -    A    A+4  A+8  A+12 A+16 A+20 A+20 A+20
   HWDATA    -    -    W0   W1   W2   W3   W4   W5   W5
   commit                                            1 x3 (s+8 .. s+10)

8. Interrupt
============

========== ================================================================
event      sets its IRQ_STATUS bit on edge c+1 when, in cycle c
========== ================================================================
LEVEL      RING_LEVEL > IRQ_THRESH (every such cycle: the bit comes back
           after a clear while the level stays above the threshold)
ERROR      a data phase ends with ERROR
FLUSH_DONE a drain flush completes (section 6)
========== ================================================================

9. Throughput
=============

The figures below are computed from the rules of sections 6 and 7;
``make drain-rate`` measures the sustained rate, the burst latency and the
peak FIFO level of this case at 0 and 4 wait states.

Case: back-to-back SAMPLE, one record every P = 17 cycles; a slave with up
to W = 4 wait states per beat; HGRANT within G = 4 cycles of HBUSREQ;
IDLE_TIME >= 16 (reset value 256).

A record pushed in cycle p is at the head in cycle p+2 and taken in cycle
p+3 (or p+4 if the previous cycle was a take); takes keep pace with pushes.
Between two takes 17 cycles apart the idle counter reaches 15 in the last
cycle without a take, so with IDLE_TIME >= 16 records gather into full
bursts.

Time from the eighth record's push (cycle p) to the burst's completion:

======================================== ==================================
step                                     cycles
======================================== ==================================
push to accepted take                    4 at most (take in p+3 or p+4)
fill = 8 seen, start decision            1
start edge to end of arbitration         G = 4 (``ARB`` in p+6 .. p+9)
address phase of beat 0                  1 (cycle p+10)
16 data phases of 1 + W cycles           16 x 5 = 80
total, completion on edge                p+91
commits (overlap the next collection)    8
======================================== ==================================

Eight records arrive every 8 x 17 = 136 cycles, and the buffer is free again
91 cycles after the eighth push, so the engine keeps up with 45 cycles to
spare per burst. A RETRY or SPLIT answered within the same bounds costs at
most W + 2 (the failed data phase) + G + 1 (arbitration, new NONSEQ) = 11
cycles, so four of them fit in a burst's margin. FIFO level bound: the level
counts records pushed and not committed, at most the 8 of the burst plus
those pushed during its 91 cycles and its 8 commit cycles, ceil(99 / 17) = 6:
14 < CAP_DEPTH = 64. So the FIFO cannot overflow, and the drain keeps up with
49.152 MHz / 17 = 2.89 M records a second (the sequencer's maximum).

A full ring stops draining: then the FIFO absorbs 64 records, 1,088 cycles
(22 us) at P = 17, before its drop-newest rule applies.

Singles: a transaction of n records completes at most G + 1 + 2n(1 + W)
cycles after its start edge. With IDLE_TIME below 16 at P = 17 every record
may go alone: take in cycle t, start decision t+1, completion on edge
t+2 + 4 + 1 + 10 = t+17, next take at t+18 at the earliest: 18 cycles per
record against 17, which does not keep pace in the worst case. The
throughput claim is made for IDLE_TIME >= 16 only.

10. Integration
===============

* In ``elver_sys_top`` the engine's capture port is the core's drain port,
  ``drain_req_o`` drives the core's ``drain_req_i`` and the core's
  ``drain_owner_o`` drives ``drain_owner_i`` (owner switch, sequencer
  specification section 8, FIFO). ``seq_running_i`` is the core's
  ``running_o``, so a sequencer stop (HALT, error halt, ABORT) flushes the
  remainder.
* Host streaming and the drain engine never read the FIFO at the same time:
  while the engine owns it, host streaming sends all-zero records.
* A host CLEAR_FIFO reaches the engine as ``cap_flush_i`` (section 6).
* AHB: one master port; the arbiter, decoder and slaves are outside. HLOCK
  is asserted for every transaction. APB: one slave port at PADDR[11:0]; the
  APB bridge decodes PSEL.
* ``irq_o`` is a level, active high, from a flop.
* The burst buffer is 512 bits behind ``elver_ram_1r1w`` (a flop array).

Synthesis
---------

``make synth BLOCK=elver_drain_top`` (OpenROAD flow to floorplan on IHP SG13G2,
slow corner, 20.345 ns clock, 20% of the period as input and output delay
on every port; synthesized without ABC, as every block of the project):

=============================== =============================================
figure                          ``make synth BLOCK=elver_drain_top``
=============================== =============================================
cells                           6,741
cell area                       109,717 um2
worst setup slack, slow corner  +10.972 ns
worst path                      the AHB response input ``ahb_hresp_i`` to the written-record count
=============================== =============================================

No layout was run for this block alone (``make pnr BLOCK=elver_drain_top`` is
available but was not run); the figures are before placement, with ideal
clocks and unbuffered resets.
