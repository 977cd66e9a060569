"""Completion checking: order, exactly once, status, output bytes and sequence numbers."""

import collections
import struct

from model import choices, crypto, layouts
from model.header import H
from model.model import gather

RING_INDEX_MASK = 0xFFFF


class Scoreboard:
    def __init__(self, memory, model, log):
        self.memory = memory
        self.model = model
        self.log = log
        self.pending = collections.defaultdict(collections.deque)
        self.errors = []
        self.completed = collections.Counter()
        self.statuses = collections.Counter()
        self.seq_used = collections.defaultdict(set)
        self.seq_last = {}
        self.results = []
        self.delivered = []

    def expect(self, expected):
        self.pending[expected.ring].append(expected)

    def outstanding(self, ring=None):
        if ring is None:
            return sum(len(queue) for queue in self.pending.values())
        return len(self.pending[ring])

    def forget(self, ring=None):
        """Drop expectations that a reset cancels (their records are never written)."""
        rings = [ring] if ring is not None else list(self.pending)
        dropped = 0
        for name in rings:
            dropped += len(self.pending[name])
            self.pending[name].clear()
        return dropped

    def error(self, text):
        self.errors.append(text)
        self.log.error("scoreboard: %s", text)

    def record(self, ring, record, phase_expected):
        """Check one delivered record against the oldest expectation of its ring."""
        if not self.pending[ring]:
            self.error(f"ring {ring}: unexpected record {record}")
            return None
        expected = self.pending[ring].popleft()
        self.completed[ring] += 1
        self.statuses[record.status] += 1
        where = f"ring {ring} desc {expected.index}"
        if record.cookie != expected.cookie or record.desc_index != expected.index & RING_INDEX_MASK:
            self.error(
                f"{where}: record for cookie 0x{record.cookie:x} index {record.desc_index}, "
                f"expected cookie 0x{expected.cookie:x} index {expected.index} (order or loss)"
            )
            return expected
        if (record.flags & H.CQ_FLAG_PHASE) != phase_expected:
            self.error(f"{where}: phase {record.flags & 1}, expected {phase_expected}")
        self.delivered.append((expected, record))
        candidates = expected.candidates or [expected]
        failures = []
        for candidate in candidates:
            problem = self._check(candidate, record, where)
            if problem is None:
                self.results.append((expected, record))
                return expected
            failures.append(problem)
        self.error(" / ".join(failures) + self._sequence_seen(expected, record))
        return expected

    def _sequence_seen(self, expected, record):
        """For an unexpected outbound success, the number the block used, to spot reuse."""
        if expected.opcode != H.OP_ESP_OUT or record.status != H.ST_SUCCESS or not expected.desc:
            return ""
        fields = struct.unpack(layouts.ESP_FORMAT, expected.desc)
        dst_addr, dst_sg = fields[7], fields[10]
        if dst_sg:
            return ""
        packet = self.memory.read(dst_addr, min(record.out_len, 64))
        header = crypto.ip_header_length(packet)
        if header is None or len(packet) < header + 16:
            return ""
        return f" (block used sequence number 0x{int.from_bytes(packet[header + 8 : header + 16], 'big'):x})"

    def _check(self, expected, record, where):
        if record.status != expected.status:
            return f"{where}: status {record.status}, expected {expected.status} ({expected.note})"
        if expected.status != H.ST_SUCCESS:
            if record.out_len != 0:
                return f"{where}: out_len {record.out_len} on failure"
            if choices.CHECK_INFO_ON_FAILURE and expected.info is not None and record.info != expected.info:
                return f"{where}: info 0x{record.info:x} on failure, expected 0x{expected.info:x}"
            job = expected.replay_job
            committed = expected.status not in (H.ST_BUS_ERROR, H.ST_MALFORMED)
            if job is not None and committed and not job.read_error and record.info != job.low:
                return f"{where}: info 0x{record.info:x} on an inbound failure, expected the low word 0x{job.low:x}"
            return None
        if record.out_len != expected.out_len:
            return f"{where}: out_len {record.out_len}, expected {expected.out_len}"
        if expected.soft is not None and bool(record.flags & H.CQ_FLAG_SOFT_LIFETIME) != expected.soft:
            return f"{where}: soft lifetime flag {bool(record.flags & 2)}, expected {expected.soft}"
        if expected.packet_for_seq is not None:
            return self._check_outbound(expected, record, where)
        if expected.info is not None and record.info != expected.info:
            return f"{where}: info 0x{record.info:x}, expected 0x{expected.info:x}"
        if expected.output is not None:
            seen = gather(self.memory.read, expected.dst)[: expected.out_len]
            if seen != expected.output:
                return f"{where}: output differs at byte {_first_difference(seen, expected.output)}"
        if expected.table_check is not None and self.model.commands.get(expected.sa_index) == expected.command_serial:
            raw = self.memory.read(self._sa_address(expected.sa_index), 512)
            problem = expected.table_check(raw)
            if problem:
                return f"{where}: SA table record {expected.sa_index}: {problem}"
        return None

    def _sa_address(self, sa_index):
        return self.model.sa_base + 512 * sa_index

    def _check_outbound(self, expected, record, where):
        seen = gather(self.memory.read, expected.dst)[: record.out_len]
        header = crypto.ip_header_length(seen) if seen else None
        if header is None or len(seen) < header + 16:
            return f"{where}: output is not an IP packet"
        seq = int.from_bytes(seen[header + 8 : header + 16], "big")
        low = int.from_bytes(seen[header + 4 : header + 8], "big")
        sa = self.model.sas.get(expected.sa_index)
        if sa is not None and sa.fields.cipher in (H.CIPHER_NULL, H.CIPHER_AES_CBC):
            # No IV carries the number, so its high word is the model's
            seq = ((expected.seq or 0) >> 32 << 32) | low
        if low != seq & 0xFFFFFFFF or record.info != low:
            return f"{where}: sequence fields disagree (IV 0x{seq:x}, header 0x{low:x}, info 0x{record.info:x})"
        if expected.exact_seq and seq != expected.seq:
            return f"{where}: sequence number 0x{seq:x}, expected 0x{expected.seq:x}"
        wanted = expected.packet_for_seq(seq)
        if seen != wanted:
            return f"{where}: packet for seq 0x{seq:x} differs at byte {_first_difference(seen, wanted)}"
        key = (expected.sa_index, expected.generation)
        if seq in self.seq_used[key]:
            return f"{where}: sequence number 0x{seq:x} of SA {expected.sa_index} used twice"
        last = self.seq_last.get((key, expected.ring), 0)
        if seq <= last:
            return f"{where}: sequence number 0x{seq:x} not above the ring's previous 0x{last:x}"
        self.seq_used[key].add(seq)
        self.seq_last[(key, expected.ring)] = seq
        return None

    def check_sequence_sets(self):
        """Shared-SA runs: the numbers used must be unique and no higher than the jobs dispatched."""
        for (sa_index, generation), used in self.seq_used.items():
            history = [sa for sa in self.model.history.get(sa_index, []) if sa.generation == generation]
            if not history or not used:
                continue
            if max(used) > history[0].seq:
                self.error(f"SA {sa_index}: number 0x{max(used):x} above the 0x{history[0].seq:x} dispatched")

    def assert_clean(self):
        assert not self.errors, f"{len(self.errors)} scoreboard errors, first: " + "\n".join(self.errors[:10])


def _first_difference(seen, wanted):
    for position, (left, right) in enumerate(zip(seen, wanted)):
        if left != right:
            return position
    return min(len(seen), len(wanted))
