#!/usr/bin/env python3
"""Random elver-seq programs as top-level test cases (tests/cases format).

Written from the specification's instruction set, loop rules and host
commands alone, for the design parameters given on the command line (the
defaults are the specification's); the testbench compares every pin with the
reference model.
"""

import argparse
import os
import random
import sys

# Fixed seeds of the regression: --named writes NAMED_COUNT cases on each.
SEEDS = {"alpha": 1, "bravo": 2, "charlie": 3, "delta": 4}
NAMED_COUNT = 500

CLK_NS = 20.345
PROG_DEPTH = 64
# Run-time budgets in core cycles.
CASE_BUDGET = 100_000
PROGRAM_BUDGET = 45_000
# Cycles from the edge that applies a LOAD_TIME to the issue of instruction 0
# (the RUN frame that follows it), at most.
LOAD_TO_RUN = 600

# Parameters of the design under test (specification, section 4), set by
# configure(); the defaults are the specification's.
CONV_CYCLES = DAC_FRAME_LEN = DAC_DIV = FINE_DIV = None
SAMPLE_CYCLES = DACW_CYCLES = DAC_MASK = None
FINE_SLACK = PAST_MAX = NEAR_WRAP = None


def configure(conv_cycles=16, dac_frame_len=16, dac_div=2, fine_div=750):
    """Sets the design parameters and the figures derived from them."""
    global CONV_CYCLES, DAC_FRAME_LEN, DAC_DIV, FINE_DIV, SAMPLE_CYCLES, DACW_CYCLES
    global DAC_MASK, FINE_SLACK, PAST_MAX, NEAR_WRAP
    if not (4 <= conv_cycles <= 64 and conv_cycles % 2 == 0 and 8 <= dac_frame_len <= 20
            and 2 <= dac_div <= 16 and dac_div % 2 == 0 and 2 <= fine_div <= 1024):
        raise ValueError("parameters outside the specification's ranges")
    CONV_CYCLES, DAC_FRAME_LEN, DAC_DIV, FINE_DIV = conv_cycles, dac_frame_len, dac_div, fine_div
    SAMPLE_CYCLES = CONV_CYCLES + 1
    DACW_CYCLES = (DAC_FRAME_LEN + 2) * DAC_DIV
    DAC_MASK = (1 << DAC_FRAME_LEN) - 1
    # Fine ticks that may pass between the load and instruction 0.
    FINE_SLACK = 3 + LOAD_TO_RUN // FINE_DIV
    # A target behind the fine time must stay behind it by less than 2^15
    # ticks for the whole case, or it reads as a target in the future.
    PAST_MAX = min(30000, 0x7FFF - FINE_SLACK - CASE_BUDGET // FINE_DIV - 8)
    # A load this many ticks before the 0xFFFF wrap crosses it early in the run.
    NEAR_WRAP = max(6, 4000 // FINE_DIV)


configure()

HALT, TSTAMP, CAL_OFF, CAL_ON = 0x900000, 0x900001, 0x900002, 0x900003
ENDLOOP = 0xA00000
ST_IDLE, ST_DONE, ST_ERROR = 0, 2, 3
ERR_ILLEGAL, ERR_LOOP_DEPTH, ERR_STRUCT = 1, 2, 3
ERR_UNWRITTEN, ERR_PC_OVERFLOW, ERR_NO_SOURCE = 4, 5, 6


def op(major, field):
    return (major << 20) | field


def loop_word(count, offset):
    return 0xC00000 | (offset << 16) | count


class Instr:
    """One instruction (one or two words) with its duration bounds: least,
    greatest on first execution, greatest on later executions."""

    def __init__(self, words, dmin, dfirst, drest=None, dac=0):
        self.words = words
        self.dmin, self.dfirst = dmin, dfirst
        self.drest = dfirst if drest is None else drest
        self.dac = dac
        self.halts = words == [HALT]


class Loop:
    halts = False

    def __init__(self, count, body):
        self.count, self.body = count, body
        bmin = sum(n.dmin for n in body)
        bfirst = sum(n.dfirst for n in body)
        brest = sum(n.drest for n in body)
        self.dmin = 1 + count * bmin
        self.dfirst = 1 + (bfirst + (count - 1) * brest if count else 0)
        self.drest = 1 + count * brest

    @property
    def words(self):
        body = flatten(self.body)
        return [loop_word(self.count, len(body) + 1)] + body + [ENDLOOP]


def flatten(nodes):
    return [w for n in nodes for w in n.words]


def executed(nodes):
    """DAC frames sent and whether a HALT stops the run, from the counts."""
    frames = 0
    for node in nodes:
        if isinstance(node, Loop):
            body_frames, halted = executed(node.body)
            if node.count and halted:
                return frames + body_frames, True
            frames += node.count * body_frames
        else:
            frames += node.dac
            if node.halts:
                return frames, True
    return frames, False


class Program:
    """Builds a legal program and tracks, while it grows, the elapsed cycles
    since instruction 0 entered X (first execution) and the source state."""

    def __init__(self, rng, fine_load, trig_gap):
        self.rng = rng
        self.fine_load = fine_load  # None: the fine time is not known
        self.trig_gap = trig_gap  # None: no trigger train, no WAIT_TRIG 0
        self.forever_waits = 0
        self.has_wait_time = False
        self.inner_halt_at = None

    def fine_bounds(self, elapsed_lo, elapsed_hi):
        # The load acts up to LOAD_TO_RUN cycles before instruction 0.
        return (self.fine_load + elapsed_lo // FINE_DIV,
                self.fine_load + FINE_SLACK + elapsed_hi // FINE_DIV)

    def gen_simple(self, lo, hi, src_ok, budget_words, depth, allow_halt=False):
        """One instruction other than LOOP; returns (node, src_ok)."""
        rng = self.rng
        kinds = ["wait", "wait", "sel", "sample", "sample", "dacw", "cal",
                 "trig", "tstamp", "cmpw", "time"]
        if allow_halt:
            kinds.append("halt")
        while True:
            kind = rng.choice(kinds)
            if kind == "sample" and not src_ok:
                kind = "sel"
            if kind == "cmpw" and budget_words < 2:
                continue
            if kind == "time" and self.fine_load is None:
                continue
            break
        if kind == "wait":
            roll = rng.random()
            if roll < 0.15:
                n = 0
            elif roll < 0.75:
                n = rng.randint(1, 12)
            elif roll < 0.95:
                n = rng.randint(13, 400)
            else:
                n = rng.randint(1000, 12000)
            return Instr([op(1, n)], n + 1, n + 1), src_ok
        if kind == "sel":
            # SEL none only outside loops, so that every SAMPLE has a source.
            if depth == 0 and rng.random() < 0.1:
                return Instr([op(4, 0xF)], 1, 1), False
            return Instr([op(4, rng.randrange(12))], 1, 1), True
        if kind == "sample":
            return Instr([op(5, rng.randint(0, 1))], SAMPLE_CYCLES, SAMPLE_CYCLES), src_ok
        if kind == "dacw":
            data = rng.choice([0, DAC_MASK, (DAC_MASK + 1) >> 1 | 1, 0xAAAAA & DAC_MASK,
                               rng.getrandbits(DAC_FRAME_LEN)])
            return Instr([op(6, data)], DACW_CYCLES, DACW_CYCLES, dac=1), src_ok
        if kind == "cal":
            return Instr([rng.choice([CAL_ON, CAL_OFF])], 1, 1), src_ok
        if kind == "tstamp":
            return Instr([TSTAMP], 2, 2), src_ok
        if kind == "halt":
            return Instr([HALT], 1, 1), src_ok
        if kind == "cmpw":
            lo_b = rng.getrandbits(14)
            hi_b = rng.choice([lo_b + rng.randint(0, 2000), 0x3FFF, lo_b, lo_b - 1])
            hi_b = max(0, min(0x3FFF, hi_b))
            return Instr([op(7, lo_b), op(8, hi_b)], 2, 2), src_ok
        if kind == "trig":
            roll = rng.random()
            if roll < 0.3 and self.trig_gap is not None:
                self.forever_waits += 1
                bound = self.trig_gap + 8
                return Instr([op(2, 0)], 1, bound), src_ok
            t = rng.randint(1, 40) if roll < 0.75 else rng.randint(41, 3000)
            return Instr([op(2, t)], 1, t), src_ok
        # WAIT_TIME: a target behind the current fine time (LATE), inside its
        # uncertainty, or a few ticks ahead; masking to 16 bits makes targets
        # across the 0xFFFF wrap.
        self.has_wait_time = True
        f_lo, f_hi = self.fine_bounds(lo, hi)
        roll = rng.random()
        if roll < 0.3:
            target = f_lo - rng.choice([1, 2, rng.randint(3, PAST_MAX)])
        elif roll < 0.6:
            target = rng.randint(f_lo, f_hi)
        else:
            target = f_hi + rng.randint(0, 3)
        wait = max(1, (target - f_lo + 2) * FINE_DIV)
        return Instr([op(3, target & 0xFFFF)], 1, wait, 1), src_ok

    def gen_body(self, lo, hi, src_ok, words, depth, end_with_halt_ok):
        """A list of nodes using at most `words` words, starting at elapsed
        [lo, hi]; returns (nodes, lo, hi, src_ok)."""
        rng = self.rng
        nodes = []
        used = 0
        target = rng.randint(0 if depth else 1, words)
        while used < target:
            left = words - used
            if depth < 2 and left >= 2 and rng.random() < 0.22:
                node, src_ok = self.gen_loop(lo, hi, src_ok, left, depth)
            else:
                node, src_ok = self.gen_simple(lo, hi, src_ok, left, depth,
                                               allow_halt=depth > 0 and rng.random() < 0.05)
            if node.halts and self.inner_halt_at is None:
                self.inner_halt_at = lo
            nodes.append(node)
            used += len(node.words)
            lo, hi = lo + node.dmin, hi + node.dfirst
        return nodes, lo, hi, src_ok

    def gen_loop(self, lo, hi, src_ok, words, depth):
        rng = self.rng
        roll = rng.random()
        if roll < 0.15:
            count = 0
        elif roll < 0.35:
            count = 1
        elif roll < 0.9:
            count = rng.randint(2, 6)
        else:
            count = rng.randint(7, 300)
        if rng.random() < 0.15:
            body, src_after = [], src_ok  # empty body: LOOP then ENDLOOP
        else:
            body, _, _, src_after = self.gen_body(lo + 1, hi + 1, src_ok, words - 2,
                                                  depth + 1, True)
        node = Loop(count, body)
        return node, (src_after if count else src_ok)


def frame_cycles(nbytes, period_ns, phase_ns):
    """Upper bound of one host frame in core cycles."""
    bits = nbytes * 8 * period_ns / CLK_NS
    return int(bits * 1.25) + int(phase_ns / CLK_NS) + 60


class Case:
    def __init__(self, rng, name):
        self.rng = rng
        self.lines = ["# %s: random program, generated" % name]
        self.period = rng.choice([81.380, 81.380, 81.380, 100.0, 122.07, 162.76])
        self.phase = round(rng.uniform(0.0, 20.0), 3)
        self.cycles = 0

    def emit(self, line, cycles=0):
        self.lines.append(line)
        self.cycles += cycles

    def frame(self, line, nbytes):
        self.emit(line, frame_cycles(nbytes, self.period, self.phase))

    def host_noise(self, running, words):
        """One random host command; while running it must not start a run."""
        rng = self.rng
        kind = rng.choice(["status", "time", "stream", "write", "read_word", "clear_flags",
                           "nop", "read_id", "clear_fifo", "bad_cmd", "cut"])
        if kind == "status":
            self.frame("status", 12)
        elif kind == "time":
            self.frame("time", 8)
        elif kind == "stream":
            n = rng.randint(1, 4)
            self.frame("stream %d" % n, 2 + 5 * n)
        elif kind == "write":
            # Refused while running; after the stop it rewrites the same word.
            addr = rng.randrange(len(words))
            self.frame("write %d 0x%06X" % (addr, words[addr]), 5)
        elif kind == "read_word":
            self.frame("read_word %d" % rng.randrange(PROG_DEPTH), 6)
        elif kind == "bad_cmd":
            self.frame("frame 0x%02X" % rng.choice([0x02, 0x77, 0xFF]), 1)
        elif kind == "cut":
            self.frame("frame 0x20 0x00 bits=%d" % rng.randint(1, 15), 2)
        else:
            self.frame(kind, 1)


def write_program(case, words):
    """Load the words: one prog line, chunks, or single writes in any order,
    sometimes over a stale word first."""
    rng = case.rng
    style = rng.random()
    if style < 0.15 and len(words) > 1:
        victim = rng.randrange(len(words))
        case.frame("write %d 0x%06X" % (victim, rng.getrandbits(24)), 5)
    if style < 0.5:
        case.frame("prog 0 " + " ".join("0x%06X" % w for w in words), 5 * len(words))
    elif style < 0.8:
        order = list(range(len(words)))
        rng.shuffle(order)
        for addr in order:
            case.frame("write %d 0x%06X" % (addr, words[addr]), 5)
    else:
        start = 0
        while start < len(words):
            end = min(len(words), start + rng.randint(1, 12))
            case.frame("prog %d " % start + " ".join("0x%06X" % w for w in words[start:end]),
                       5 * (end - start))
            start = end


def legal_case(rng, case):
    near_wrap = rng.random() < 0.25
    use_time = rng.random() < 0.6
    fine_load = None
    if use_time:
        fine_load = (0x10000 - rng.randint(1, NEAR_WRAP)) if near_wrap else rng.getrandbits(16)
    trig_gap = rng.randint(150, 1500) if rng.random() < 0.5 else None
    for _ in range(200):
        prog = Program(rng, fine_load, trig_gap)
        garbage = rng.randint(1, 3) if rng.random() < 0.1 else 0
        nodes, _, _, _ = prog.gen_body(0, 0, False, PROG_DEPTH - 1 - garbage, 0, False)
        nodes.append(Instr([HALT], 1, 1))
        t_max = sum(n.dfirst for n in nodes)
        if t_max <= PROGRAM_BUDGET and prog.forever_waits <= 40:
            break
    else:
        raise RuntimeError("no program fits the run-time budget")
    words = flatten(nodes)
    # Predecode errors after HALT must never take effect.
    words += [rng.choice([0x000000, 0xB00000, ENDLOOP, op(8, 5), op(4, 13)])
              for _ in range(garbage)]
    t_min = sum(n.dmin for n in nodes)
    if prog.inner_halt_at is not None:
        t_min = min(t_min, prog.inner_halt_at)
    frames, _ = executed(nodes)

    case.emit("# %d words, %d..%d cycles, %d forever waits, WAIT_TIME %s"
              % (len(words), t_min, t_max, prog.forever_waits, prog.has_wait_time))
    if rng.random() < 0.2:
        case.frame("read_id", 6)
    write_program(case, words)
    for _ in range(rng.randint(0, 2)):
        case.frame("read_word %d" % rng.randrange(len(words)), 6)
    if rng.random() < 0.05:
        case.frame("write %d 0x%06X" % (rng.randint(64, 255), rng.getrandbits(24)), 5)
    if fine_load is not None:
        coarse = rng.choice([rng.getrandbits(32), 0xFFFFFFFF, 0])
        case.frame("load_time 0x%08X 0x%04X" % (coarse, fine_load), 7)
    elif rng.random() < 0.3:
        case.frame("load_time 0x%08X 0x%04X" % (rng.getrandbits(32), rng.getrandbits(16)), 7)
    case.frame("run", 1)
    # Trigger pulses, high and low two cycles or more, covering the run.
    if trig_gap is not None:
        at = rng.randint(20, trig_gap)
        end = t_max + 4000
        pulses = 0
        while at < end and pulses < 120:
            width = rng.randint(2, 10)
            case.emit("trig_pulse %d %d" % (at, width))
            at += max(width + 3, trig_gap - rng.randint(0, trig_gap // 4))
            pulses += 1
    # Host traffic while the program runs; a RUN only while surely running.
    stop = rng.random()
    busy_cycles = 0
    for _ in range(rng.randint(0, 5)):
        before = case.cycles
        if rng.random() < 0.3:
            idle = rng.randint(1, 400)
            case.emit("idle %d" % idle, idle)
        if rng.random() < 0.15 and 2 * (busy_cycles + 200) + 500 < t_min:
            case.frame("run", 1)
        else:
            case.host_noise(True, words)
        busy_cycles += case.cycles - before
    # A stop at a random time, in programs with and without DACW.
    abort_mid = stop < 0.08
    reset_mid = 0.08 <= stop < 0.11
    endless = prog.forever_waits > 0
    if abort_mid or reset_mid:
        idle = rng.randint(1, max(2, t_max))
        case.emit("idle %d" % idle, idle)
        if abort_mid:
            case.frame("abort", 1)
            case.emit("wait_stop 100", 100)
        else:
            case.emit("reset %d" % rng.randint(1, 6), 10)
    elif endless:
        # The trigger train should end every WAIT_TRIG 0; ABORT in any case.
        idle = t_max + 2000
        case.emit("idle %d" % idle, idle)
        case.frame("abort", 1)
        case.emit("wait_stop 100", 100)
    else:
        bound = t_max + t_max // 4 + 2000
        case.emit("wait_stop %d" % bound, bound)
    case.frame("status", 12)
    if (abort_mid or reset_mid) and frames:
        # The one stop may cut one DAC frame, or none when it falls between
        # frames or after the HALT. Which frames completed depends on the
        # stop cycle, so no exact DAC word count is written for such a case;
        # the bench still matches the design's words and cut frames with the
        # model's, one for one.
        case.emit("expect_dac_bad_max 1")
    if reset_mid:
        case.emit("expect_state %d" % ST_IDLE)
        case.emit("expect_err 0 0")
    elif not abort_mid and not endless:
        case.emit("expect_state %d" % ST_DONE)
        case.emit("expect_err 0 0")
        case.emit("expect_dac_words %d" % frames)
    n = rng.randint(0, 6)
    if n:
        case.frame("stream %d" % n, 2 + 5 * n)
    if rng.random() < 0.3:
        case.frame("clear_flags", 1)
        case.frame("status", 12)
    # A second run of a program that cannot wait forever.
    if not endless and not reset_mid and rng.random() < 0.12:
        # After a complete first run every WAIT_TIME target has been reached.
        t_rest = t_max if abort_mid else sum(n.drest for n in nodes)
        case.frame("run", 1)
        bound = t_rest + t_rest // 4 + 2000
        case.emit("wait_stop %d" % bound, bound)
        case.frame("status", 12)
        case.emit("expect_state %d" % ST_DONE)
        case.frame("stream %d" % rng.randint(1, 4), 22)


def dacw_reserved(rng):
    """A DACW word with a reserved bit set; with a 20-bit frame DACW has none,
    and an ENDLOOP with reserved bits stands in."""
    if DAC_FRAME_LEN == 20:
        return op(0xA, rng.randint(1, 0xFFFFF))
    return op(6, (rng.randint(1, (1 << (20 - DAC_FRAME_LEN)) - 1) << DAC_FRAME_LEN)
              | rng.getrandbits(DAC_FRAME_LEN))


def illegal_case(rng, case):
    """A legal prefix at top level, then the fault; returns nothing, writes
    the expected error code and PC."""
    prog = Program(rng, None, None)
    kind = rng.choice(["word", "rsv", "depth", "loop_end", "stray_endloop", "inner_end",
                       "end_past", "endloop_in_body", "stray_cmpw_hi", "cmpw_no_hi",
                       "no_halt", "no_halt_full", "no_source", "sel_none", "empty"])
    prefix, _, _, src_ok = prog.gen_body(0, 0, False, rng.randint(0, 12), 2, False)
    if any(n.halts for n in prefix):
        prefix = [n for n in prefix if not n.halts]
    words = flatten(prefix)
    pc = len(words)
    nop = op(1, 0)
    if kind == "word":
        words += [rng.choice([0x000000, op(0, rng.randint(1, 0xFFFFF)),
                              op(0xB, rng.getrandbits(20)), op(4, rng.randint(12, 14)),
                              op(9, rng.randint(4, 7))])]
        code = ERR_ILLEGAL
    elif kind == "rsv":
        words += [rng.choice([op(3, (rng.randint(1, 15) << 16) | rng.getrandbits(16)),
                              op(4, (rng.randint(1, 0xFFFF) << 4) | rng.randint(0, 11)),
                              op(5, rng.randint(1, 0x7FFFF) << 1),
                              dacw_reserved(rng),
                              op(7, rng.randint(1, 63) << 14),
                              op(9, rng.randint(1, 0x1FFFF) << 3),
                              op(0xA, rng.randint(1, 0xFFFFF))])]
        code = ERR_ILLEGAL
    elif kind == "depth":
        # LOOP a { LOOP b { NOP; LOOP c { NOP } } }: the third LOOP faults.
        words += [loop_word(rng.randint(1, 3), 7), loop_word(rng.randint(1, 3), 5),
                  nop, loop_word(rng.randint(0, 3), 2), nop, ENDLOOP, ENDLOOP, ENDLOOP]
        pc += 3
        code = ERR_LOOP_DEPTH
    elif kind == "loop_end":
        words += [loop_word(rng.randint(0, 3), 2), nop, nop, ENDLOOP]
        code = ERR_STRUCT
    elif kind == "stray_endloop":
        words += [ENDLOOP]
        code = ERR_STRUCT
    elif kind == "inner_end":
        # The inner loop ends on the outer loop's ENDLOOP.
        words += [loop_word(rng.randint(1, 3), 3), nop, loop_word(rng.randint(0, 3), 1),
                  ENDLOOP]
        pc += 2
        code = ERR_STRUCT
    elif kind == "end_past":
        pc = PROG_DEPTH - 3
        words += [nop] * (pc - len(words))
        words += [loop_word(rng.randint(0, 3), rng.randint(3, 63)), nop, nop]
        code = ERR_STRUCT
    elif kind == "endloop_in_body":
        words += [loop_word(rng.randint(1, 3), 3), nop, ENDLOOP, ENDLOOP]
        pc += 2
        code = ERR_STRUCT
    elif kind == "stray_cmpw_hi":
        words += [op(8, rng.getrandbits(14))]
        code = ERR_STRUCT
    elif kind == "cmpw_no_hi":
        words += [op(7, rng.getrandbits(14)), rng.choice([nop, HALT, op(7, 5), TSTAMP])]
        pc += 1
        code = ERR_STRUCT
    elif kind == "no_halt":
        code = ERR_UNWRITTEN
    elif kind == "no_halt_full":
        words += [nop] * (PROG_DEPTH - len(words))
        pc = PROG_DEPTH
        code = ERR_PC_OVERFLOW
    elif kind == "empty":
        words, pc, code = [], 0, ERR_UNWRITTEN
    else:
        # RUN selects no source; SEL 15 selects none again.
        if kind == "sel_none" or src_ok:
            words += [op(4, 0xF)]
            pc += 1
        words += [op(5, rng.randint(0, 1))]
        code = ERR_NO_SOURCE
    if kind not in ("no_halt", "no_halt_full", "empty") and len(words) < PROG_DEPTH:
        tail = rng.choice([[HALT], [], [0x000000]])
        words += tail[:PROG_DEPTH - len(words)]
    assert len(words) <= PROG_DEPTH
    t_max = sum(n.dfirst for n in prefix) + 200
    case.emit("# illegal program: %s, error %d at %d" % (kind, code, pc))
    if words:
        write_program(case, words)
    case.frame("run", 1)
    if rng.random() < 0.3:
        case.host_noise(True, words or [0])
    bound = t_max + t_max // 4 + 2000
    case.emit("wait_stop %d" % bound, bound)
    case.frame("status", 12)
    case.emit("expect_state %d" % ST_ERROR)
    case.emit("expect_err %d %d" % (code, pc))


def make_case(seed, index):
    rng = random.Random("elver:%d:%d" % (seed, index))
    # A case over the budget (a long program on a slow SCK) is drawn again.
    for _ in range(50):
        case = Case(rng, "rand_%d_%d" % (seed, index))
        case.emit("reset %d" % rng.randint(1, 8), 10)
        case.emit("spi_period %.3f" % case.period)
        case.emit("spi_phase %.3f" % case.phase)
        if rng.random() < 0.1:
            illegal_case(rng, case)
        else:
            legal_case(rng, case)
        case.emit("end")
        if case.cycles <= CASE_BUDGET:
            return "\n".join(case.lines) + "\n"
    raise RuntimeError("case %d of seed %d does not fit %d cycles" % (index, seed, CASE_BUDGET))


def main():
    parser = argparse.ArgumentParser(
        description="Write random elver-seq programs as DIR/rand_<seed>_<i>.case files "
        "(tests/cases format): legal programs over the whole instruction set with host "
        "traffic during the run, and about 10% illegal ones with their expected error.",
        epilog="Named seeds: %s, %d cases each."
        % (", ".join("%s=%d" % kv for kv in SEEDS.items()), NAMED_COUNT))
    parser.add_argument("--seed", type=int, help="seed of the cases to write")
    parser.add_argument("--count", type=int, default=1, help="number of cases (default 1)")
    parser.add_argument("--first", type=int, default=0, help="index of the first case (default 0)")
    parser.add_argument("--named", action="store_true",
                        help="write NAMED_COUNT cases on every named seed instead of --seed")
    parser.add_argument("--out", required=True, help="folder for the case files")
    parser.add_argument("--conv-cycles", type=int, default=16, help="CONV_CYCLES (default 16)")
    parser.add_argument("--dac-frame-len", type=int, default=16,
                        help="DAC_FRAME_LEN (default 16)")
    parser.add_argument("--dac-div", type=int, default=2, help="DAC_DIV (default 2)")
    parser.add_argument("--fine-div", type=int, default=750, help="FINE_DIV (default 750)")
    args = parser.parse_args()
    if args.named == (args.seed is not None):
        parser.error("give either --seed or --named")
    try:
        configure(args.conv_cycles, args.dac_frame_len, args.dac_div, args.fine_div)
    except ValueError as exc:
        parser.error(str(exc))
    jobs = ([(s, NAMED_COUNT, 0) for s in SEEDS.values()] if args.named
            else [(args.seed, args.count, args.first)])
    os.makedirs(args.out, exist_ok=True)
    written = 0
    for seed, count, first in jobs:
        for index in range(first, first + count):
            path = os.path.join(args.out, "rand_%d_%d.case" % (seed, index))
            with open(path, "w", encoding="ascii") as out:
                out.write(make_case(seed, index))
            written += 1
    print("%d cases written to %s" % (written, args.out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
