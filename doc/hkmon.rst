=========================================
elver-seq housekeeping limit monitor
=========================================

.. contents::
   :local:
   :depth: 2

1. Function
===========

The HK limit monitor is a companion block of the sequencer. It watches every
housekeeping sample record on the core's push observation port (sequencer
specification, section 17), whether the capture FIFO stores or drops it, and
checks each of the four housekeeping inputs HK0..HK3 against a low and a high
limit with a persistence count and a hysteresis band. It keeps sticky alarm
flags, violation counters, the last sample and a peak hold per input, and
drives an alarm pin, an interrupt and a one-cycle stop request. It never
takes, delays or alters a record: the observation port is input only.

Registers are reached through an AMBA 3 APB slave at PADDR[11:0] with the
drain engine's conventions (drain engine specification, section 3, APB
timing). The system top maps it at 0x1000 (system page, section 5).

One clock, ``clk_i`` (49.152 MHz); the conventions of the sequencer
specification, section 2 (*edge n*, *cycle n*), apply: a flop written on edge
n shows its value in cycle n; a decision taken in cycle c takes effect on edge
c+1.

::

        push observation (elver_push_if fields, flat)      APB slave
     push pair_first pair_second tag[3:0] payload[31:0]   PSEL ... PSLVERR
                           |                                  ^
   +-----------------------v----------------------------------v-----------+
   | elver_hkmon_top                                                      |
   |  +---------------------------------+  cfg   +-----------------------+ |
   |  | elver_hkmon_eval                |<=======| elver_hkmon_regs      | |
   |  |  record decode (HK0..HK3)       | limits | APB slave, config     | |
   |  |  per input: LAST, peak hold     | clears | registers, ALARM      | |
   |  |  8 x elver_hkmon_limit:         |=======>| (sticky, W1C), pins   |--> alarm_o
   |  |   compare, hysteresis, run,     | onset  |                       |--> irq_o
   |  |   ACTIVE, violation counter     | active |                       |--> stop_o
   |  +---------------------------------+ status +-----------------------+ |
   +----------------------------------------------------------------------+

========================== ==================================================
unit / interface           function
========================== ==================================================
``elver_hkmon_pkg``        sizes, register offsets and fields, bit layout
``elver_hkmon_cfg_if``     regs to eval: limit enables, formats, persistence,
                           limits, hysteresis, clear pulses; eval to regs:
                           onset and active per limit, LAST, peak hold,
                           violation counts
``elver_hkmon_limit``      one limit of one input: violation compare,
                           hysteresis, persistence run, ACTIVE, counter
``elver_hkmon_eval``       record decode, LAST and peak hold per input, the
                           eight limit instances
``elver_hkmon_regs``       APB slave, register file, sticky ALARM flags,
                           ``alarm_o``, ``irq_o``, ``stop_o``
``elver_hkmon_top``        the two units, flat ports, wiring only
========================== ==================================================

Files: ``rtl/hkmon/``, file list ``rtl/hkmon/hkmon.f``.

2. Pins of ``elver_hkmon_top``
==============================

Every output is a flop output. Reset values are given.

========================== === ===== ===== ================================
port                       dir width reset notes
========================== === ===== ===== ================================
``clk_i``                  in  1     --    49.152 MHz
``rst_ni``                 in  1     --    synchronous, active low
``obs_push_i``             in  1     --    a record is pushed this cycle
``obs_pair_first_i``       in  1     --    coarse record of a TSTAMP pair
``obs_pair_second_i``      in  1     --    fine record of a TSTAMP pair
``obs_tag_i``              in  4     --    record tag
``obs_payload_i``          in  32    --    record payload; [13:0] sample
``apb_psel_i``             in  1     --    PSEL
``apb_penable_i``          in  1     --    PENABLE
``apb_pwrite_i``           in  1     --    PWRITE
``apb_paddr_i``            in  12    --    PADDR[11:0]; bits [1:0] ignored
``apb_pwdata_i``           in  32    --    PWDATA
``apb_prdata_o``           out 32    0     PRDATA, zero outside a read
``apb_pready_o``           out 1     0     PREADY
``apb_pslverr_o``          out 1     0     PSLVERR
``alarm_o``                out 1     0     OR of the enabled ALARM flags
``irq_o``                  out 1     0     interrupt, level, active high
``stop_o``                 out 1     0     stop request, one cycle per onset
                                           with stop enable
========================== === ===== ===== ================================

The ``obs_*`` inputs are the fields of the core's ``push_obs`` port
(``elver_push_if``, sequencer specification, section 17).

3. Parameters
=============

The monitor has no module parameters. Its sizes are localparams of
``elver_hkmon_pkg``:

================= ===== =================================================
name              value meaning
================= ===== =================================================
``HK_INPUTS``     4     housekeeping inputs HK0..HK3, tags 8..11
``SAMPLE_W``      14    sample, limit and hysteresis width (``elver_pkg``)
``VCOUNT_W``      16    violation counter width, saturating
``PERSIST_W``     4     persistence field: 1..16 samples
``APB_AW``        12    PADDR width
================= ===== =================================================

4. Records watched
==================

In a cycle c, the record on the observation port is an *HK sample of input
i* (i = 0..3) when ``obs_push_i`` = 1, ``obs_pair_first_i`` = 0,
``obs_pair_second_i`` = 0 and ``obs_tag_i`` = 8 + i. Its sample *s* is
``obs_payload_i[13:0]``; payload bits [31:14] (fine time) are not used. The
core pushes at most one record a cycle and never flags an HK record as a
pair, so in the system top every HK push is watched. Every other record
(channels, time stamps, tags 14 and 15, pair records) is ignored. A sample
record that the FIFO drops is watched like any other; a SAMPLE with nocap
pushes nothing and is not seen.

The monitor evaluates the record in its push cycle c, with the register
values of cycle c; every effect of the record (ACTIVE, ALARM, counters,
LAST, peak hold, ``alarm_o``, ``irq_o``, ``stop_o``) appears on edge c+1.
There is no other state change from a record.

Reset: with ``rst_ni`` low in cycle c, every register, every RUN and ACTIVE
and the three outputs take their reset values on edge c+1; a record in cycle
c has no effect.

5. Registers
============

APB window of 4 KB, word registers at PADDR[11:2]; PADDR[1:0] is ignored
(0x001 .. 0x003 reach ALARM as 0x000 does). Access types: RW read and
write; RO read only; W1C read, write one to clear; W1 write one for an
action, reads 0.

PSLVERR is returned, and the write has no effect, for an address not in the
table (read or write) and for a write to an RO register. Reads of mapped
registers never fail; there is no other illegal write (every field value is
legal).

Global registers:

====== ========== ==== ========== ==========================================
offset name       type reset      fields
====== ========== ==== ========== ==========================================
0x000  ALARM      W1C  0x00       sticky alarm flags: [i] low limit of HKi,
                                  [4+i] high limit of HKi (i = 0..3)
0x004  ACTIVE     RO   0x00       violation active, same layout
0x008  LIM_EN     RW   0x00       limit enable, same layout
0x00C  IRQ_EN     RW   0x00       interrupt enable (mask), same layout
0x010  STOP_EN    RW   0x00       stop-on-alarm enable, same layout
====== ========== ==== ========== ==========================================

Per input i (i = 0..3) at base B = 0x100 + 0x20 * i (HK0 0x100, HK1 0x120,
HK2 0x140, HK3 0x160):

====== ========== ==== ========== ==========================================
offset name       type reset      fields
====== ========== ==== ========== ==========================================
B+0x00 CFG        RW   0x000      [3:0] PERSIST: consecutive violating
                                  samples for an onset, minus one (0: one
                                  sample, 15: sixteen), [8] SIGNED: sample
                                  and limits are 0 unsigned, 1 two's
                                  complement
B+0x04 LOW        RW   0x0000     [13:0] low limit, in the input's format
B+0x08 HIGH       RW   0x3FFF     [13:0] high limit, in the input's format
B+0x0C HYST       RW   0x0000     [13:0] hysteresis band, unsigned, for both
                                  limits of the input
B+0x10 LAST       RO   0x0000     [13:0] last sample of the input
B+0x14 PEAK       RO   0x0        [13:0] MIN, [29:16] MAX since the peak
                                  clear, [31] VALID: a sample since the clear
B+0x18 VCOUNT     RO   0x0        [15:0] LO_COUNT, [31:16] HI_COUNT:
                                  violating samples of the low and the high
                                  limit since their clear, saturating at
                                  0xFFFF
B+0x1C CLEAR      W1   0x0        [0] LO_COUNT to 0, [1] HI_COUNT to 0,
                                  [2] peak hold (MIN, MAX, VALID to 0);
                                  reads 0
====== ========== ==== ========== ==========================================

Every other offset is unmapped (PSLVERR), including 0x014 .. 0x0FC and
0x180 .. 0xFFC. Unlisted bits read 0 and are ignored on write. LAST, MIN and
MAX read as the raw 14-bit code (two's complement codes are not sign
extended). With the reset values (unsigned, LOW 0, HIGH 0x3FFF) no sample
violates either limit, so a limit enabled before it is written raises
nothing. That holds for the unsigned format only: with CFG.SIGNED set, HIGH
0x3FFF reads as -1 and LOW 0 as 0, so every sample violates one of the two;
write LOW and HIGH before enabling the limits of a two's complement input.

APB timing
----------

As the drain engine (drain engine specification, section 3, APB timing):
PREADY is high exactly in the cycle after a setup phase (PSEL high, PENABLE
low), so every transfer takes two cycles with no wait state. Errors and read
data are decided in the setup phase: read data is the register value of the
setup cycle, sampled on the edge that ends it. A write takes effect on the
edge that ends the access phase; a W1C or W1 write acts in the access cycle.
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
   clear                1               (W1C, W1: acts in cycle a+1)
   register                     new     (RW: new value from edge a+2)

An access with PSEL high and PENABLE high but no setup phase before it
(PREADY low) does nothing.

6. Limit checking
=================

Values
------

Per input, the sample *s* and the limits LOW and HIGH are read in the
input's format (CFG.SIGNED): unsigned 0 .. 16383, or two's complement
-8192 .. 8191. HYST is unsigned 0 .. 16383 in both formats. All arithmetic
below is exact (no wrap); the RTL uses 16-bit signed values.

============= ============================== ==============================
limit         sample *violates* when         sample is *back inside* when
============= ============================== ==============================
low (LO)      s < LOW                        s >= LOW + HYST
high (HI)     s > HIGH                       s <= HIGH - HYST
============= ============================== ==============================

A sample at a limit does not violate it. The two limits of an input are
independent: with LOW > HIGH a sample can violate both. If LOW + HYST or
HIGH - HYST is beyond the format's range, no sample is back inside and an
active violation lasts until the limit is disabled.

State per limit
---------------

Each of the eight limits (input i, LO or HI) has:

* RUN, 0 .. 15: violating samples in a row of that input, not yet an onset;
* ACTIVE (register ACTIVE): the violation is active;
* the violation counter (VCOUNT);
* the sticky flag (ALARM), in the register block.

Let P = CFG.PERSIST + 1 and EN the limit's LIM_EN bit, both of cycle c. For
an HK sample of input i in cycle c, per limit of input i:

======================================== ===================================
condition in cycle c                     on edge c+1
======================================== ===================================
EN = 0 (whether or not there is a        RUN = 0, ACTIVE = 0; no onset, no
sample)                                  count
EN = 1, ACTIVE = 0, violates,            *onset*: ACTIVE = 1, RUN = 0
RUN + 1 >= P
EN = 1, ACTIVE = 0, violates,            RUN = RUN + 1
RUN + 1 < P
EN = 1, ACTIVE = 0, does not violate     RUN = 0
EN = 1, ACTIVE = 1, back inside          ACTIVE = 0 (RUN stays 0)
EN = 1, ACTIVE = 1, not back inside      no change (RUN stays 0)
EN = 1, no HK sample of input i          no change
======================================== ===================================

Samples of the other inputs and every other record leave the limit alone:
"in a row" counts the samples of input i only. With P = 1 the first
violating sample is the onset. RUN + 1 >= P (not =) so that a PERSIST
lowered below a RUN already reached gives an onset at the next violating
sample. While ACTIVE, violating samples and samples in the hysteresis band
keep it; the sample that is back inside ends it. A new onset then needs P
violating samples in a row again. ACTIVE and RUN are not changed by a
write of CFG, LOW, HIGH or HYST: the new values apply from the next sample.

Violation counter: in cycle c the counter of a limit counts (+1 on edge
c+1, saturating at 0xFFFF) when EN = 1 and the HK sample of its input
violates it, whether or not the sample is an onset, ACTIVE, or within the
persistence run. Samples in the hysteresis band are not counted. The count
is of violating samples, not of onsets.

Sticky flags (ALARM)
--------------------

Bit b of ALARM is set on edge c+1 when, in cycle c, limit b has an onset, or
its ACTIVE is 1 with EN = 1. A one written to bit b clears it, unless it is
set in the same cycle: a clear in the cycle of an onset, or while the
violation is active, keeps the flag. So a flag can be cleared only after its
violation has ended (or its limit was disabled), and it stays set after the
violation ends until it is cleared. LIM_EN = 0 does not clear a flag; it
only removes it from ``alarm_o`` and stops new onsets.

LAST and peak hold
------------------

For an HK sample of input i in cycle c, on edge c+1, independent of the
limit enables: LAST = s; if PEAK.VALID = 0 (after reset or a peak clear)
MIN = MAX = s and VALID = 1; else MIN = s if s < MIN and MAX = s if
s > MAX, compared in the input's format of cycle c. A change of CFG.SIGNED
does not convert the held values: clear the peak hold after changing the
format.

Same-cycle rules
----------------

================================= ==========================================
in the same cycle c               result on edge c+1
================================= ==========================================
ALARM W1C of bit b and onset of   bit b stays 1 (the set wins)
limit b, or ACTIVE b with EN b
CLEAR of a counter and a          count = 1 (the clear acts first, then the
violating sample of its limit     sample is the first counted)
CLEAR of the peak hold and a      MIN = MAX = s, VALID = 1 (the sample is
sample of that input              the first after the clear)
CLEAR of a counter or peak, no    0 (VALID 0, MIN 0, MAX 0)
sample
write of LIM_EN, CFG, LOW, HIGH,  the sample is evaluated with the old
HYST (access cycle) and a sample  values; the new ones apply from cycle c+1
                                  (a LIM_EN cleared by the write clears RUN
                                  and ACTIVE on edge c+2)
write of STOP_EN or IRQ_EN and    ``stop_o`` in c+1 uses STOP_EN of cycle c;
an onset                          ``irq_o`` in c+1 uses IRQ_EN of cycle c+1
read (setup cycle c) and a        the read returns the value of cycle c,
sample in cycle c                 before the sample
================================= ==========================================

7. Outputs
==========

All three outputs are flops, 0 after reset.

============= =============================================================
output        value in cycle c+1 (registers of cycle c+1, events of c)
============= =============================================================
``alarm_o``   1 when ALARM AND LIM_EN is non-zero in cycle c+1
``irq_o``     1 when ALARM AND IRQ_EN is non-zero in cycle c+1
``stop_o``    1 when in cycle c an onset happened on a limit whose STOP_EN
              bit is 1 in cycle c; a pulse of one cycle per such record
============= =============================================================

``alarm_o`` and ``irq_o`` therefore follow the registers on the same edge:
in every cycle ``alarm_o`` = OR(ALARM AND LIM_EN) and ``irq_o`` =
OR(ALARM AND IRQ_EN), as read back. The flops are loaded with the next
values of ALARM, LIM_EN and IRQ_EN, so an onset, a W1C of ALARM or a write
of LIM_EN or IRQ_EN changes the pin on the same edge as the register.

``irq_o`` is a level. While a violation with IRQ_EN stays active its ALARM
flag cannot be cleared (section 6), so the interrupt stays high; software
masks it with IRQ_EN, or waits for the violation to end and then clears the
flag. ``stop_o`` is high only at an onset: a violation that stays active
does not pulse again; the next onset (after it ended and P violating
samples came again) does. ``stop_o`` does not depend on ALARM: an onset with
STOP_EN pulses it even if the flag was never cleared. Two onsets of
different limits of the same record give one pulse.

Onset of an HK0 high-limit alarm with PERSIST = 1 (P = 2), STOP_EN and
IRQ_EN set for it, a record every 17 cycles (p, p+17):

::

   cycle        p-1  p    p+1  p+2  ...  p+16 p+17 p+18 p+19
   obs_push     0    1    0    0         0    1    0    0
   sample       -    >HI  -    -         -    >HI  -    -
   RUN          0    0    1    1         1    1    0    0
   ACTIVE       0    0    0    0         0    0    1    1
   ALARM[4]     0    0    0    0         0    0    1    1
   HI_COUNT     n    n    n+1  n+1       n+1  n+1  n+2  n+2
   alarm_o      0    0    0    0         0    0    1    1
   irq_o        0    0    0    0         0    0    1    1
   stop_o       0    0    0    0         0    0    1    0

The record of cycle p+17 is the onset; ALARM, ACTIVE, ``alarm_o`` and
``irq_o`` are 1 from edge p+18 and ``stop_o`` is high in cycle p+18 only.

End of the violation (HIGH = 1000, HYST = 10) and a W1C of the flag:

::

   cycle        q    q+1  ...  r    r+1  r+2  r+3
   obs_push     1    0         1    0    0    0
   sample       995  -         990  -    -    -
   ACTIVE       1    1         1    0    0    0
   ALARM W1C    -    1         -    -    1    -
   ALARM[4]     1    1         1    1    1    0
   alarm_o      1    1         1    1    1    0

995 is inside the limit but not by the hysteresis: the violation stays
active, so the clear in cycle q+1 keeps the flag. 990 <= 1000 - 10 ends it
on edge r+1; the clear in cycle r+2 takes the flag down on edge r+3, with
``alarm_o``.

8. Integration and figures
==========================

* In ``elver_sys_top`` the ``obs_*`` inputs are the core's ``push_obs``
  port; ``stop_o`` is ORed with the command-port arbiter's cross-transport
  ABORT into the core's ``ext_stop_i`` (system page, section 6); the APB
  slave is region 0x1 (0x1000 .. 0x1FFF) of the system APB decoder.
* ``alarm_o`` and ``irq_o`` are levels from flops; ``stop_o`` is a pulse
  from a flop, so the core's external stop request is never held high
  (sequencer specification, section 17).
* A stop is made at an onset only. A program started again while the
  violation is still active is not stopped by it; the next onset (after the
  violation has ended and P violating samples in a row came again) stops it.
  A stop pulse while the sequencer is not running has no effect.

============================================ ==============================
figure                                       value
============================================ ==============================
record push (cycle p) to ALARM, ACTIVE,      edge p+1
``alarm_o``, ``irq_o``, counters, LAST, peak
record push to ``stop_o``                    high in cycle p+1 only
record push to the sequencer's safe state    edge p+2 (``ext_stop_i`` high
and state STOPPED, system top                in cycle p+1)
ADC bus capture to the safe state, SAMPLE    edge E + CONV_CYCLES + 2 = E+18
issued on E (push in cycle E + CONV_CYCLES)  at the defaults
highest HK record rate                       one per 17 cycles (SAMPLE back
                                             to back); the monitor takes
                                             one record every cycle
============================================ ==============================

In the system top, the instruction that issues on edge p+1 (after the
SAMPLE whose record is the onset) issues and has its first-cycle pin effects
before the stop on edge p+2 returns the pins to the safe state.

Synthesis
---------

``make synth BLOCK=elver_hkmon_top`` (OpenROAD flow to floorplan on IHP SG13G2,
slow corner, 20.345 ns clock, 20% of the period as input and output delay
on every port; synthesized without ABC, as every block of the project):

=============================== =============================================
figure                          ``make synth BLOCK=elver_hkmon_top``
=============================== =============================================
cells                           7,104
cell area                       92,375 um2
worst setup slack, slow corner  +12.353 ns
worst path                      the sample input ``obs_payload_i`` to the violation counter of HK0's low limit
=============================== =============================================

The eight limits each have their own comparators, hysteresis adders and
counter; one record a cycle at most would allow one shared datapath, which
this version does not do (a quarter of the compare logic).

No layout was run for this block alone (``make pnr BLOCK=elver_hkmon_top`` is
available but was not run); the figures are before placement, with ideal
clocks and unbuffered resets.
