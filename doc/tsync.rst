=====================================
elver-seq external time-sync input
=====================================

.. contents::
   :local:
   :depth: 2

1. Function
===========

The time-sync input is a companion block of the sequencer. It takes a
PPS-like pulse on ``sync_i`` and disciplines the sequencer's time base
through the core's time-load port (sequencer specification, section 17, time
load): at an accepted pulse the coarse time takes a preset or the nearest
second, and fine time and prescaler restart at 0. It checks each pulse
against an expected period, reports pulses outside the window, windows with
no pulse and a loss of synchronization, and measures the offset of the local
time base from the pulse (the drift) at every accepted pulse. An AMBA 3 APB
slave holds the registers; ``irq_o`` reports the events, each masked.

The desynchronization count follows the time management of the LFR EQM top
level (LPP VHDL IP library, instance ``apb_lfr_management``: 60 seconds
without synchronization, ``NB_SECOND_DESYNC``). The APB behaviour is that of
the AMBA 3 APB Protocol Specification v1.0, with the conventions of the drain
engine specification (section 3, APB timing).

One clock, ``clk_i`` (49.152 MHz); the conventions of the sequencer
specification, section 2 (*edge n*, *cycle n*), apply: a flop written on edge
n shows its value in cycle n; a decision taken in cycle c takes effect on edge
c+1. *S* is the number of cycles in one second of the time base,
S = 65,536 x FINE_DIV_P (49,152,000 at the default).

::

            sync_i                       time-load port (flat pins)
              |                   load coarse fine      coarse fine presc
              |                          ^                  |   host_load
   +----------v-----------------------------+------------------v-----------+
   | elver_tsync_top                        |                  |           |
   |  +--------------------+  det   +-------+------------------+--------+  |
   |  | elver_tsync_filter |------->| elver_tsync_ctrl                  |  |
   |  | elver_sync (2 FF), | level  | state, window counter, drift,     |  |
   |  | edge select,       |---+    | nearest second, desync count,     |--> desync_o
   |  | glitch filter      |   |    | load flops                        |  |
   |  +---------^----------+   |    +---------^------------+------------+  |
   |            | edge, filter |     cfg      |            | events, drift |
   |  +---------+--------------v--------------+------------v------------+  |
   |  | elver_tsync_regs: APB slave, registers, sticky flags, counters, |--> irq_o
   |  | drift min and max, interrupt                                    |  |
   |  +--------------------------------^---------------------------------+  |
   +-----------------------------------|-------------------------------------+
                                       APB slave (PADDR[11:0])

========================== =================================================
unit / interface           function
========================== =================================================
``elver_tsync_pkg``        widths, register offsets and fields, reset values,
                           states
``elver_tsync_cfg_if``     regs to filter and ctrl: configuration, actions;
                           filter to ctrl and regs: detected pulse, level;
                           ctrl to regs: state, events, drift, counts
``elver_tsync_filter``     ``elver_sync`` of ``sync_i``, active-level select,
                           glitch filter, detected pulse (section 4)
``elver_tsync_ctrl``       arming state, window counter, accept and reject,
                           missed windows, load value and load flops, drift,
                           desync count and ``desync_o`` (sections 5 to 8)
``elver_tsync_regs``       APB slave, register file, sticky flags, counters,
                           drift minimum and maximum, ``irq_o`` (section 3)
``elver_tsync_top``        the three units and the time-load interface
                           (``elver_tload_if``), flat ports, wiring only
========================== =================================================

2. Pins of ``elver_tsync_top``
==============================

Every output but ``tload_fine_o`` is a flop output; ``tload_fine_o`` is a
constant 0 (a tie, not a flop: fine time always restarts at 0). Reset values
are given.

======================== === ===== ===== ==================================
port                     dir width reset notes
======================== === ===== ===== ==================================
``clk_i``                in  1     --    49.152 MHz
``rst_ni``               in  1     --    synchronous, active low
``sync_i``               in  1     --    asynchronous pulse, 2-flop sync
``apb_psel_i``           in  1     --    PSEL
``apb_penable_i``        in  1     --    PENABLE
``apb_pwrite_i``         in  1     --    PWRITE
``apb_paddr_i``          in  12    --    PADDR[11:0]; bits [1:0] ignored
``apb_pwdata_i``         in  32    --    PWDATA
``apb_prdata_o``         out 32    0     PRDATA, zero outside a read
``apb_pready_o``         out 1     0     PREADY
``apb_pslverr_o``        out 1     0     PSLVERR
``tload_load_o``         out 1     0     time-load request, one cycle
``tload_coarse_o``       out 32    0     coarse value of the load; holds
                                         its last value between loads
``tload_fine_o``         out 16    0     always 0
``time_coarse_i``        in  32    --    time base coarse in the cycle
``time_fine_i``          in  16    --    time base fine in the cycle
``time_presc_i``         in  10    --    time base prescaler in the cycle
``time_host_load_i``     in  1     --    a host LOAD_TIME acts in the cycle
                                         (applied on the next edge)
``irq_o``                out 1     0     interrupt, active high, level
``desync_o``             out 1     0     desynchronized (section 8)
======================== === ===== ===== ==================================

The ``tload_*`` and ``time_*`` pins are the signals of the core's time-load
port (``elver_tload_if``, sequencer specification section 17): ``load``,
``load_coarse``, ``load_fine`` out; ``coarse``, ``fine``, ``presc``,
``host_load`` in.

Parameters:

====================== ================ ============ ===========================
parameter              default          legal range  meaning
====================== ================ ============ ===========================
``FINE_DIV_P``         ``FINE_DIV``     2 .. 1024    cycles per fine tick; must
                       (750)                         equal the core's FINE_DIV
``NB_SECOND_DESYNC_P`` 60               1 .. 65535   coarse seconds without an
                                                     accepted pulse before
                                                     desync (section 8)
====================== ================ ============ ===========================

3. Registers
============

APB window of 4 KB (system page, section 5: region 0x2000 - 0x2FFF), word
registers at PADDR[11:2]. Access types: RW read and write; RO read only; W1
write one for an action, reads 0; W1C write one to clear; RWI read, write
only while the state is DISARMED (in the setup phase of the write).

PSLVERR is returned, and the write has no effect, for: an address not in the
table (read or write); a write to an RO register; a write to an RWI register
while the state is not DISARMED; a write to PERIOD whose field [27:0] is 0
(the bits above it are ignored). Reads of mapped
registers never fail.

====== ============ ==== ============ =============================================
offset name         type reset        fields
====== ============ ==== ============ =============================================
0x00   CONFIG       RWI  0x0          [0] MODE: 0 one-shot, 1 continuous;
                                      [1] EDGE: 0 rising, 1 falling
0x04   CMD          W1   --           [0] ARM, [1] STOP, [2] CLEAR; reads 0
0x08   STATUS       RO   0x0          [1:0] STATE (0 DISARMED, 1 ARMED,
                                      2 TRACKING), [2] PRESET_PEND,
                                      [3] DESYNC (``desync_o``), [4] LEVEL
                                      (synchronized ``sync_i``),
                                      [5] DRIFT_VALID
0x0C   FILTER       RWI  0x1          [15:0] glitch filter N, cycles
0x10   PERIOD       RWI  0x02EE0000   [27:0] expected period P, cycles
                                      (49,152,000)
0x14   TOLERANCE    RWI  0x1000       [23:0] window half-width T, cycles
                                      (4,096)
0x18   PRESET       RW   0x0          [31:0] coarse preset; a write sets
                                      PRESET_PEND
0x1C   STICKY       W1C  0x0          [0] ACCEPTED, [1] REJECTED, [2] MISSED,
                                      [3] DESYNC, [4] LOAD_LOST
0x20   IRQ_EN       RW   0x0          [4:0] mask, one bit per STICKY bit
0x24   DRIFT        RO   0x0          [31:0] drift of the last accepted
                                      pulse, two's complement, cycles
0x28   DRIFT_MIN    RO   0x0          [31:0] minimum drift since CLEAR, signed
0x2C   DRIFT_MAX    RO   0x0          [31:0] maximum drift since CLEAR, signed
0x30   ACCEPT_CNT   RO   0x0          [15:0] accepted pulses, saturating
0x34   REJECT_CNT   RO   0x0          [15:0] rejected pulses, saturating
0x38   MISS_CNT     RO   0x0          [15:0] missed windows, saturating
0x3C   DESYNC_CNT   RO   0x0          [15:0] coarse seconds since the last
                                      accepted pulse, saturating at
                                      NB_SECOND_DESYNC_P
====== ============ ==== ============ =============================================

Unlisted bits read 0 and are ignored on write. Details:

* CMD.ARM puts the block in ARMED, CMD.STOP in DISARMED (section 5). A write
  with both set: STOP wins. CMD.CLEAR clears ACCEPT_CNT, REJECT_CNT,
  MISS_CNT, DRIFT_MIN, DRIFT_MAX and DRIFT_VALID; DRIFT, the sticky flags and
  DESYNC_CNT keep their values.
* FILTER = 0 acts as 1 (no filter).
* PRESET may be written in any state. PRESET_PEND is set by every PRESET
  write and cleared by the next accepted pulse (section 6).
* STICKY bits are set by their events; a one written clears a bit, but an
  event in the same cycle wins. ``irq_o`` is high in cycle c+1 when
  STICKY AND IRQ_EN is non-zero in cycle c.
* DRIFT_VALID is 1 when DRIFT_MIN and DRIFT_MAX hold at least one drift
  since reset or the last CLEAR; while it is 0 both read 0.
* Counters saturate at 0xFFFF. A counter cleared in the cycle of its event
  becomes 1 (clear first, then the event).

APB timing
----------

As the drain engine's (drain engine specification, section 3, APB timing):
PREADY is high exactly in the cycle after a setup phase (PSEL high, PENABLE
low); every transfer takes two cycles with no wait state. Read data is the
register value in the setup cycle, sampled on the edge that ends it; the
access check (PSLVERR) is decided in the setup cycle. A write, an action
(W1) and a clear (W1C) take effect on the edge that ends the access phase.
PRDATA and PSLVERR are zero outside the access phase of a read or a failing
transfer.

::

   cycle       a       a+1      a+2
   PSEL        1       1        0
   PENABLE     0       1        0
   PADDR       REG     REG
   PREADY      0       1        0
   PRDATA      0       value    0       (reads: value of cycle a)
   PSLVERR     0       err      0
   register                     new value (writes, from edge a+2)

In the rules below, "a write in cycle c" is a write whose access phase is
cycle c: its effect is on edge c+1.

4. Pulse detection
==================

``sync_i`` passes through one ``elver_sync`` (two flops, reset 0). The
synchronized level *level(c)* is ``sync_i`` as sampled on edge c-1 by the
first flop: a change of ``sync_i`` that meets the setup time of edge s is in
the first flop from edge s and in *level* from cycle s+1.

The *active level* is ``level`` for CONFIG.EDGE = 0 (rising edge, pulse
high) and its inverse for EDGE = 1 (falling edge, pulse low). *h(c)* is the
number of consecutive cycles ending with cycle c in which the active level
is present (h(c) = 0 when it is absent in cycle c). With N = max(FILTER, 1):

* A pulse is **detected** in the cycle d in which h(d) = N: the active level
  has held N consecutive synchronized cycles, and the pulse counts at the
  N-th. The leading (active) edge of the filtered pulse is the one that
  counts; the trailing edge has no effect.
* A pulse shorter than N synchronized cycles is ignored; there is at most
  one detection per pulse, however long it stays active. The next detection
  needs the active level to be absent for at least one cycle, so two
  detections are at least N + 1 cycles apart.
* The filter runs in every state; a detection is used only as sections 5 to
  8 say (DISARMED ignores it). A level that has been active for N cycles or
  more when the block is armed was detected while DISARMED and is not a
  pulse until it goes inactive and active again; one that became active
  fewer than N cycles before ARM completes its N cycles after it and is
  accepted.
* h counts up to 2^17 - 1 and stays there, above any N.

Timing from ``sync_i`` to the load, N = 3, rising edge, no host load (the
edge that first samples the new level is s)::

   edge/cycle      s-1   s     s+1   s+2   s+3   s+4   s+5   s+6
   sync_i          __/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   first sync FF   0     1     1     1     1     1     1     1
   level           0     0     1     1     1     1     1     1
   h               0     0     1     2     3     4     5     6
   detected        0     0     0     0     1     0     0     0
   tload_load_o    0     0     0     0     0     1     0     0
   tload_coarse_o  old   old   old   old   old   C     C     C
   coarse:fine     ...   ...   ...   ...   ...   ...   C:0   C:0
   presc           ...   ...   ...   ...   ...   ...   0     1

   d = s+3 = s+N (decision), d+1 = s+4 (load request), L = d+2 = s+5 (load)

* Decision cycle d = s + N. The block decides acceptance and the load value
  in cycle d from the time base's registers of cycle d.
* ``tload_load_o`` is high in cycle d+1 (from edge d+1), with
  ``tload_coarse_o`` = the load value and ``tload_fine_o`` = 0.
* The core applies the load on edge L = d+2 = s+N+2: coarse = C, fine = 0 and
  prescaler = 0 in cycle L (sequencer specification, sections 11 and 17).
* Latency, counted in core edges after ``sync_i`` changes up to and
  including the edge that loads the time base: N + 3 (4 at N = 1) when the
  change meets the setup time of the first edge after it, N + 4 when the
  first flop misses it. The time base's second boundary (edge L) therefore
  lags the pin edge by N + 2 to N + 4 cycles (61 ns to 102 ns at N = 1);
  software that needs absolute time subtracts this fixed latency.
* The pulse must be sampled active on N consecutive edges (s .. s+N-1). A
  pulse longer than N cycles is always detected; one shorter than N - 1
  cycles never is; in between it depends on the phase of the pin edges to
  the clock.

5. States and modes
===================

================ ===============================================================
state            meaning
================ ===============================================================
``DISARMED``     reset state; detections are ignored, no window, no desync count
``ARMED``        waiting for the first pulse; the next detection is accepted,
                 with no window
``TRACKING``     continuous mode after its first accepted pulse; each detection
                 is checked against the window (section 7)
================ ===============================================================

Transitions, on edge c+1 from the state of cycle c, in priority order:

===================================== ==========================================
in cycle c                            state in cycle c+1
===================================== ==========================================
CMD write with STOP = 1               DISARMED
CMD write with ARM = 1 (STOP = 0)     ARMED
accepted pulse, MODE = 0 (one-shot)   DISARMED
accepted pulse, MODE = 1 (continuous) TRACKING
otherwise                             unchanged
===================================== ==========================================

So a pulse in cycle c is judged by the state of cycle c, and an ARM or STOP
write in the same cycle decides the next state: an accepted pulse still loads
and counts. CONFIG (MODE, EDGE), FILTER, PERIOD and TOLERANCE change only
while DISARMED (RWI).

Outcome of a detection in cycle d:

========== ================================================ ========
state      outcome                                          load
========== ================================================ ========
DISARMED   ignored: no flag, no count, no drift, no load    no
ARMED      accepted                                         yes
TRACKING   accepted if inside the window, else rejected     accepted
========== ================================================ ========

"yes" and "accepted": unless a host LOAD_TIME takes the load (section 6).

One-shot (MODE = 0): ARM; the next detected pulse is accepted, loads coarse =
PRESET, and the block returns to DISARMED. Continuous (MODE = 1): ARM; the
first pulse is accepted with no window, the block enters TRACKING, and every
later pulse inside its window is accepted and loads. A second ARM in TRACKING
returns to ARMED: the next pulse again has no window.

6. Accepted pulse: load value, drift, host load
===============================================

In the decision cycle d of an accepted pulse, with coarse, fine and presc the
time base's registers in cycle d:

::

   p     = fine x FINE_DIV_P + presc          (0 .. S-1, cycles into the second)
   q     = p + 2                              (the same position at the load
                                               edge L = d+2, cycles)
   if q < S/2:   drift = q,      nearest = coarse
   else:         drift = q - S,  nearest = coarse + 1 (mod 2^32)

The arithmetic is exact, without wrap, for any input values (p up to
65,535 x FINE_DIV_P + 1,023), so a bench may drive any ``time_*`` values.
*nearest* is the coarse second whose boundary is nearest to the local time
at edge L; *drift* is the signed offset of the local time at L from that
boundary, in core cycles. Range: -S/2 .. S/2 - 1; exactly half a second
(q = S/2) counts as -S/2, with the next second. Positive: the local time base
had passed the second boundary (it runs ahead of the pulse); negative: it had
not reached it. A perfect time base loaded at one pulse shows drift 0 at the
next, as q = S then.

At the default S = 49,152,000: S/2 = 24,576,000; one fine tick is 750 cycles.

Load value (``tload_coarse_o`` from edge d+1):

=================== ===================== ================================
mode                PRESET_PEND in d      coarse loaded
=================== ===================== ================================
one-shot            either                PRESET (of cycle d)
continuous          1                     PRESET (of cycle d)
continuous          0                     nearest
=================== ===================== ================================

On edge d+1, for every accepted pulse: DRIFT takes *drift*; DRIFT_MIN and
DRIFT_MAX take it if DRIFT_VALID is 0 (and DRIFT_VALID becomes 1), else the
smaller and the larger of it and their value; PRESET_PEND clears; ACCEPT_CNT
increments; STICKY.ACCEPTED is set; the desync count clears and ``desync_o``
falls (section 8). Same cycle:

* A PRESET write in cycle d: the pulse uses the old PRESET and PRESET_PEND of
  cycle d; the write sets PRESET_PEND again for the next pulse.
* CMD.CLEAR in cycle d: clear first, then the pulse: DRIFT_MIN = DRIFT_MAX =
  drift, DRIFT_VALID = 1, ACCEPT_CNT = 1.

Host LOAD_TIME. The host's load wins over the port's (sequencer
specification, section 11). The block sees it on ``time_host_load_i``:

* ``time_host_load_i`` high in cycle d (the host loads on edge d+1): the
  block does not raise ``tload_load_o`` (its load value would be based on the
  time before the host's load), ``tload_coarse_o`` keeps its value, and
  STICKY.LOAD_LOST is set on edge d+1.
* ``time_host_load_i`` high in cycle d+1, while ``tload_load_o`` is high: the
  core drops the port's load; STICKY.LOAD_LOST is set on edge d+2.
* In both cases the pulse still counts as accepted: state, window, drift,
  counters, PRESET_PEND and desync are as for a pulse that loaded. Software
  that sees LOAD_LOST re-arms or writes PRESET again.

The sequencer across a sync load (instructions issuing on the load edge,
WAIT_TIME in execution, a lost fine tick) behaves as the sequencer
specification, section 17 (time load), says for a load through the
time-load port.

7. Window (continuous mode)
===========================

In TRACKING a window counter *e* counts core cycles since the reference, the
decision cycle of the last accepted pulse; it does not depend on the time
base. Rules on edge c+1 (first that applies):

=============================================== ===========================
in cycle c                                      e in cycle c+1
=============================================== ===========================
accepted pulse                                  1
missed window (below)                           T + 1
state TRACKING                                  e + 1
otherwise (DISARMED, ARMED)                     0
=============================================== ===========================

With P = PERIOD and T = TOLERANCE, in TRACKING:

* A pulse detected in cycle c is **inside the window** if
  P - T <= e(c) <= P + T (the lower bound is 1 when T >= P); it is accepted.
  Otherwise it is **rejected**: STICKY.REJECTED set, REJECT_CNT increments,
  no load, no drift, e and the reference unchanged.
* The window **closes with no pulse** in the cycle c with e(c) = P + T and no
  detection in c: **missed**: STICKY.MISSED set and MISS_CNT increments on
  edge c+1, and e(c+1) = T + 1. The reference moves forward by exactly P, as
  if a pulse had come on time: the next window is e = P - T .. P + T again,
  that is cycles r + 2P - T .. r + 2P + T for a previous accepted pulse in
  cycle r. Each further empty window is one more miss.
* A pulse in the window's last cycle (e = P + T) is accepted: no miss.
* The first pulse after ARM has no window (state ARMED).

::

   cycle (r = last accepted decision cycle)
            r    r+1        r+P-T-1  r+P-T      r+P      r+P+T  r+P+T+1
   e        --   1    ...   P-T-1    P-T  ...   P   ...  P+T    T+1 ...
   pulse    acc  <--- rejected --->  <-------- accepted ------->
   no pulse by r+P+T:                                    missed (edge r+P+T+1)

PERIOD is at least 1 (a write whose field is 0 is refused). The windows of successive
seconds do not overlap while 2T < P; with 2T >= P the rules above still
apply as written.

8. Desynchronization
====================

A *coarse second* is counted in cycle c when the time base is about to carry
into coarse on its own: ``time_fine_i`` = 0xFFFF and ``time_presc_i`` =
FINE_DIV_P - 1 in cycle c, and neither ``time_host_load_i`` nor
``tload_load_o`` is high in cycle c (a load on edge c+1 wins over the tick).
Loads themselves are never counted as seconds.

DESYNC_CNT, rules on edge c+1 (first that applies):

=============================================== ===========================
in cycle c                                      DESYNC_CNT in cycle c+1
=============================================== ===========================
accepted pulse                                  0
state DISARMED                                  unchanged
coarse second counted, DESYNC_CNT < NB          DESYNC_CNT + 1
otherwise                                       unchanged
=============================================== ===========================

NB = NB_SECOND_DESYNC_P. The **desync** event is the cycle c in which
DESYNC_CNT goes from NB - 1 to NB: STICKY.DESYNC is set and ``desync_o``
rises on edge c+1. DESYNC_CNT then stays at NB until an accepted pulse, so
the event fires once per loss of synchronization.

``desync_o`` (and STATUS.DESYNC) falls on edge c+1 after an accepted pulse
in cycle c, whether its load is lost or not; STOP, ARM and a W1C of
STICKY.DESYNC leave it. STICKY.DESYNC stays set until software clears it.
An accepted pulse and a coarse second in the same cycle: the pulse wins (0,
no event).

The count runs in ARMED and TRACKING and holds in DISARMED, so after a
one-shot load (DISARMED) it does not advance. At the default, desync comes
60 carries (about 60 s) after the last accepted pulse.

9. Interrupt
============

========== =================================================================
STICKY bit set on edge c+1 when, in cycle c
========== =================================================================
ACCEPTED   a pulse is accepted (section 6)
REJECTED   a pulse is rejected (section 7)
MISSED     a window closes with no pulse (section 7)
DESYNC     DESYNC_CNT reaches NB_SECOND_DESYNC_P (section 8)
LOAD_LOST  an accepted pulse's load is lost to a host LOAD_TIME (section 6;
           set on edge d+1 or d+2)
========== =================================================================

``irq_o`` = 1 in cycle c+1 when (STICKY AND IRQ_EN) is non-zero in cycle c;
an event in cycle c therefore raises ``irq_o`` in cycle c+2 if its bit is
enabled. A W1C and an event on the same bit in the same cycle: the bit stays
set.

10. Same-cycle cases
====================

================================== ============================================
in the same cycle                  result
================================== ============================================
detection and STOP or ARM write    the pulse is judged by the current state
                                   (accepted pulses load); the write sets the
                                   next state
detection in the window's last     accepted, no miss
cycle
missed window and STOP or ARM      the miss counts; the write sets the state
ARM and STOP in one write          STOP
accepted pulse and PRESET write    old PRESET used; PRESET_PEND set after
accepted pulse and CMD.CLEAR       clear, then the pulse (counts 1, min = max
                                   = drift, DRIFT_VALID 1)
event and W1C of its STICKY bit    the bit stays set
event and CMD.CLEAR of its count   the count becomes 1
accepted pulse and coarse second   desync count 0, no desync event
detection and ``time_host_load_i`` accepted, no load, LOAD_LOST
``tload_load_o`` and               load dropped by the core, LOAD_LOST
``time_host_load_i``
================================== ============================================

Two detections are at least two cycles apart (section 4), so a load is never
pending when the next decision is made.

11. Figures
===========

========================================== ===============================
figure                                     value
========================================== ===============================
``sync_i`` change to the time base load    N + 3 edges (4 at N = 1), N + 4
                                           when the first flop misses it
``sync_i`` change to ``tload_load_o``      N + 2 edges (N + 3)
pulse always detected / never detected     longer than N / shorter than
                                           N - 1 cycles
event to ``irq_o``                         2 edges after the decision cycle
drift range, default                       -24,576,000 .. +24,575,999
                                           cycles
default window                             49,152,000 +/- 4,096 cycles
                                           (+/- 83 us)
desync, default                            60 coarse seconds
========================================== ===============================

Synthesis
---------

``make synth BLOCK=elver_tsync_top`` (OpenROAD flow to floorplan on IHP SG13G2,
slow corner, 20.345 ns clock, 20% of the period as input and output delay
on every port; synthesized without ABC, as every block of the project):

=============================== =============================================
figure                          ``make synth BLOCK=elver_tsync_top``
=============================== =============================================
cells                           5,252
cell area                       64,447 um2
worst setup slack, slow corner  +8.942 ns
worst path                      the time base's fine time input to the load value register (nearest second)
=============================== =============================================

No layout was run for this block alone (``make pnr BLOCK=elver_tsync_top`` is
available but was not run); the figures are before placement, with ideal
clocks and unbuffered resets.

12. Integration
===============

* In the system top the block's time-load pins are the core's time-load port
  (system page, section 6), its APB slave the region 0x2000 - 0x2FFF of the
  system APB (system page, section 5), and its ``irq_o`` and ``desync_o`` are
  outputs of the system top.
* ``FINE_DIV_P`` must equal the core's FINE_DIV, or drift and nearest second
  are wrong.
* ``sync_i`` may be asynchronous; it passes through ``elver_sync``.
* Every output but the constant ``tload_fine_o`` is a flop output.
