"""Observation schedule: eligibility, idle counts of the capture taps, picks and settle."""

from dataclasses import dataclass, field

import numpy as np

TAP_IDLE = 1024
CAP_BEATS = 8192
INGRESS_DEPTH = 2
EGRESS_DEPTH = 4

IDLE, SETTLE, ARMED, BUSY = "idle", "settle", "armed", "busy"


class Undecided(Exception):
    """The schedule needs an eligibility that the stimulus leaves open."""


# tap beats seen from the ports


@dataclass
class PathPorts:
    """Stream handshakes of one antenna, one entry a cycle from cycle `first`.

    path_reset marks the cycles with path_rst_n low.
    """

    first: int
    tx_valid: np.ndarray
    tx_ready: np.ndarray
    dac_valid: np.ndarray
    dac_ready: np.ndarray
    path_reset: np.ndarray


@dataclass
class Beats:
    beat: np.ndarray
    dac_valid: np.ndarray
    mismatches: list = field(default_factory=list)


def tap_beats(ports, occupancy=1, egress=1):
    """Tap beats (adv) of a path from its port handshakes.

    The ingress FIFO hands the oldest sample on from the cycle after it was
    accepted (ready_q), the egress FIFO shows a pair from the cycle after it
    was written and leaves room for a write while it holds at most three
    pairs at the start of the cycle. The run starts in the steady state of
    a full-rate stream, one sample and one pair held.
    """
    cycles = len(ports.tx_valid)
    beat = np.zeros(cycles, dtype=bool)
    valid = np.zeros(cycles, dtype=bool)
    for index in range(cycles):
        valid[index] = egress > 0
        if ports.path_reset[index]:
            occupancy, egress = 0, 0
            continue
        adv = occupancy > 0 and egress <= EGRESS_DEPTH - 1
        accept = bool(ports.tx_valid[index] and ports.tx_ready[index])
        read = bool(ports.dac_valid[index] and ports.dac_ready[index])
        beat[index] = adv
        occupancy += int(accept) - int(adv)
        egress += int(adv) - int(read)
        if not 0 <= occupancy <= INGRESS_DEPTH or not 0 <= egress <= EGRESS_DEPTH:
            raise ValueError(f"buffer model out of range in cycle {ports.first + index}")
    seen = ports.dac_valid.astype(bool)
    quiet = np.zeros(cycles, dtype=bool)
    for index in np.nonzero(ports.path_reset)[0]:
        quiet[index:index + 3] = True
    wrong = np.nonzero((valid != seen) & ~quiet)[0]
    return Beats(beat, valid, [ports.first + int(i) for i in wrong])


def idle_counts(beat, path_reset, engine_reset, start=0):
    """Idle count of a tap in every cycle, a register cleared by a beat or a reset."""
    counts = np.zeros(len(beat), dtype=np.int64)
    count = start
    for index in range(len(beat)):
        counts[index] = count
        if beat[index] or path_reset[index] or engine_reset[index]:
            count = 0
        else:
            count = min(count + 1, TAP_IDLE)
    return counts


# schedule


@dataclass
class Capture:
    ant: int
    start: int
    end: int = None  # first idle cycle, or None when a reset ends it


@dataclass
class Trace:
    sel: np.ndarray
    settle: np.ndarray
    state: list
    notes: list


def run_schedule(num_ant, settle, first, cycles, eligible, wanted, engine_reset, captures):
    """obs_ant_sel and obs_settle from cycle `first` for `cycles` cycles.

    eligible(ant, cycle) returns True, False or None (not known), wanted and
    engine_reset are arrays over the cycles. Captures give the cycles in
    which captures start and the first idle cycle after each. The run
    starts in the state left by an engine reset.
    """
    starts = {capture.start: capture for capture in captures}
    sel, settled, last = 0, False, num_ant - 1
    state, settle_out, picked_at, ends = IDLE, False, None, None
    sel_trace = np.zeros(cycles, dtype=np.int64)
    settle_trace = np.zeros(cycles, dtype=bool)
    states = []
    notes = []

    def known(ant, cycle):
        value = eligible(ant, cycle)
        if value is None:
            raise Undecided(f"eligibility of antenna {ant} is not known in cycle {cycle}")
        return value

    for index in range(cycles):
        cycle = first + index
        sel_trace[index] = sel
        settle_trace[index] = settle_out
        states.append(state)
        if cycle in starts and (state != ARMED or starts[cycle].ant != sel or not known(sel, cycle)):
            notes.append(f"capture of antenna {starts[cycle].ant} starts in cycle {cycle} "
                         f"while the schedule is {state} on antenna {sel}")
        if engine_reset[index]:
            sel, settled, last = 0, False, num_ant - 1
            state, settle_out, ends = IDLE, False, None
            continue
        if state == IDLE:
            if not wanted[index]:
                continue
            pick = None
            for step in range(1, num_ant + 1):
                candidate = (last + step) % num_ant
                if known(candidate, cycle):
                    pick = candidate
                    break
            if pick is None:
                continue
            notes.append(f"pick {pick} in cycle {cycle}")
            if pick != sel or not settled:
                sel, settled, picked_at = pick, False, cycle
                if settle > 0:
                    state, settle_out = SETTLE, True
                else:
                    state, settled = ARMED, True
            else:
                state = ARMED
        elif state == SETTLE:
            if not wanted[index] or not known(sel, cycle):
                notes.append(f"give up {sel} settling in cycle {cycle}")
                state, settle_out, last = IDLE, False, sel
            elif cycle == picked_at + settle:
                state, settle_out, settled = ARMED, False, True
        elif state == ARMED:
            if not wanted[index] or not known(sel, cycle):
                notes.append(f"give up {sel} armed in cycle {cycle}")
                state, last = IDLE, sel
            elif cycle in starts:
                state, last, ends = BUSY, sel, starts[cycle].end
        elif state == BUSY:
            if ends is not None and cycle + 1 >= ends:
                state = IDLE
    return Trace(sel_trace, settle_trace, states, notes)


def edges(first, values):
    """(cycle, value) at every change, the first entry included."""
    values = np.asarray(values)
    changes = np.nonzero(values[1:] != values[:-1])[0] + 1
    return [(first, int(values[0]))] + [(first + int(i), int(values[i])) for i in changes]
