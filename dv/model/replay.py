"""Inbound anti-replay window, ESN high-word inference and the per-SA commit."""

import struct
from dataclasses import dataclass, field

from . import crypto
from .header import H

WINDOW = 1024
LOW_WORD = 2**32
SEQ_LIMIT = 2**64
MAX_WORLDS = 32
SEARCH_LIMIT = 500_000


@dataclass(frozen=True)
class Window:
    """Committed inbound state of one SA: window top, numbers received in the window, counters."""

    top: int
    received: frozenset = frozenset()
    packets: int = 0
    byte_count: int = 0

    def replayed(self, number):
        return number <= self.top - WINDOW or number in self.received

    def accept(self, number, length):
        top = max(self.top, number)
        received = frozenset(n for n in self.received | {number} if n > top - WINDOW)
        return Window(top, received, self.packets + 1, self.byte_count + length)


def infer(esn, top, low):
    """Full sequence number for low word low against a window top (RFC 4303 Appendix A).

    The result lies in [top - 1023, top + 2^32 - 1024]. It is negative when the inferred
    high word falls below 0 and at least 2^64 when it passes 2^32 - 1."""
    if not esn:
        return low
    bottom = top - (WINDOW - 1)
    return bottom + (low - bottom) % LOW_WORD


@dataclass
class InboundJob:
    """One esp_in job on an SA with the commit rules, and what the block reported for it."""

    ring: int
    low: int
    src_len: int
    packet: bytes
    sa: dict
    read_error: bool = False
    write_error: bool = False
    dst_len: int = 0
    expected: object = None
    observed: int = None
    unknown: bool = False
    _opened: dict = field(default_factory=dict)

    def open(self, number):
        """Decapsulation result with the high word of number, cached per high word."""
        high = number >> 32
        if high not in self._opened:
            self._opened[high] = crypto.decapsulate(self.sa, self.packet, H, high=high)
        return self._opened[high]


@dataclass
class Rules:
    esn: bool
    anti_replay: bool
    hard_packets: int = 0
    hard_bytes: int = 0


def judge(rules, window, job, dispatch_number):
    """Status and new window of job committed on window, with the number dispatch inferred."""
    if job.read_error:
        return H.ST_BUS_ERROR, window
    number = infer(rules.esn, window.top, job.low)
    if (rules.hard_packets and window.packets + 1 > rules.hard_packets) or (
        rules.hard_bytes and window.byte_count + job.src_len > rules.hard_bytes
    ):
        return H.ST_LIFETIME_EXPIRED, window
    if rules.anti_replay and (window.replayed(number) or number >= SEQ_LIMIT):
        return H.ST_REPLAY_REJECT, window
    if number != dispatch_number or number >= SEQ_LIMIT:
        return H.ST_ICV_MISMATCH, window
    # A number placed below 0 is checked with high word 2^32 - 1
    result = job.open(number % SEQ_LIMIT)
    if result.status != H.ST_SUCCESS:
        return result.status, window
    if len(result.output) > job.dst_len:
        return H.ST_MALFORMED, window
    if job.write_error:
        return H.ST_BUS_ERROR, window
    return H.ST_SUCCESS, window.accept(number, job.src_len)


def outcomes(rules, window, synced, job):
    """(status, window) pairs for every window the job's dispatch may have seen.

    Dispatch saw a committed top between the one at the last sync and the current one, and
    inference is a step function of the top, so the two ends give every number it can pick."""
    numbers = {infer(rules.esn, synced.top, job.low), infer(rules.esn, window.top, job.low)}
    results = set()
    for number in numbers:
        status, after = judge(rules, window, job, number)
        results.add((status, after))
        # A failing job with a write error may or may not have written before its check
        if job.write_error and status not in (H.ST_SUCCESS, H.ST_BUS_ERROR):
            results.add((H.ST_BUS_ERROR, window))
    return results


def record_matches(raw, window):
    """None if bytes 64-223 of a written-back record hold window, else what differs.

    Number n has bit n mod 1,024, and only numbers inside the window have their bit set."""
    top, byte_count, packet_count = struct.unpack_from("<QQQ", raw, 64)
    problems = []
    if (top, byte_count, packet_count) != (window.top, window.byte_count, window.packets):
        problems.append(
            f"top 0x{top:x} bytes {byte_count} packets {packet_count}, expected top 0x{window.top:x} "
            f"bytes {window.byte_count} packets {window.packets}"
        )
    bits = int.from_bytes(raw[96:224], "little")
    circular = sum(1 << (number % WINDOW) for number in window.received)
    if bits != circular:
        problems.append(f"window bitmap differs ({bin(bits).count('1')} bits set, expected {len(window.received)})")
    return "; ".join(problems) or None


class SaReplay:
    """Per-SA commit state: the possible committed windows and the jobs in dispatch order."""

    def __init__(self, rules, window):
        self.rules = rules
        self.worlds = {(window, window)}
        self.start = window
        self.epochs = [[]]
        self.shared = False

    def sync(self):
        """Every job posted so far has committed."""
        self.worlds = {(current, current) for current, _ in self.worlds}
        if self.epochs[-1]:
            self.epochs.append([])

    def add(self, job):
        """Possible statuses of job under per-SA submission order (None once the SA is shared)."""
        self.epochs[-1].append(job)
        if self.shared:
            return None
        statuses = {}
        worlds = set()
        for current, synced in self.worlds:
            for status, after in outcomes(self.rules, current, synced, job):
                statuses.setdefault(status, after)
                worlds.add((after, synced))
        if len(worlds) > MAX_WORLDS:
            raise AssertionError(f"replay model: {len(worlds)} possible windows, test too loose to check")
        self.worlds = worlds
        return statuses

    def window(self):
        """The committed window, when the history leaves only one."""
        windows = {current for current, _ in self.worlds}
        return next(iter(windows)) if len(windows) == 1 and not self.shared else None


def check_order(sa_index, replay):
    """None if some per-SA commit order, keeping each ring's order, gives every observed status.

    Returns a description of the first epoch that no order explains. Between epochs we carry
    every end window found, and stop collecting them at the search limit."""
    starts = {replay.start}
    epochs = [jobs for jobs in replay.epochs if jobs]
    for epoch_number, jobs in enumerate(epochs):
        missing = [job for job in jobs if job.observed is None and not job.unknown]
        if missing:
            return f"SA {sa_index}: {len(missing)} jobs without a record"
        rings = sorted({job.ring for job in jobs})
        queues = [[job for job in jobs if job.ring == ring] for ring in rings]
        last = epoch_number == len(epochs) - 1
        ends = set()
        budget = [SEARCH_LIMIT]
        for start in starts:
            ends |= _search(replay.rules, start, queues, first_only=last, budget=budget)
            if ends and last:
                break
        if not ends:
            seen = ", ".join(f"r{job.ring}:0x{job.low:x}={job.observed}" for job in jobs[:48])
            reason = "search limit reached" if budget[0] <= 0 else "no commit order gives the statuses seen"
            return f"SA {sa_index} epoch {epoch_number}: {reason} ({seen})"
        starts = ends
    replay.ends = starts
    if not replay.epochs[-1]:
        replay.worlds = {(window, window) for window in starts}
    return None


def _search(rules, start, queues, first_only, budget):
    """End windows of the interleavings of queues that reproduce the observed statuses."""
    ends = set()
    visited = set()
    stack = [(tuple(0 for _ in queues), start)]
    while stack and budget[0] > 0:
        positions, window = stack.pop()
        if (positions, window) in visited:
            continue
        visited.add((positions, window))
        budget[0] -= 1
        if all(position == len(queue) for position, queue in zip(positions, queues)):
            ends.add(window)
            if first_only:
                break
            continue
        for lane, queue in enumerate(queues):
            position = positions[lane]
            if position == len(queue):
                continue
            job = queue[position]
            following = positions[:lane] + (position + 1,) + positions[lane + 1 :]
            for status, after in outcomes(rules, window, start, job):
                if job.unknown or status == job.observed:
                    stack.append((following, after))
    return ends
