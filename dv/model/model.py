"""Job-level model of the block: from descriptors on rings to completion records and output."""

import struct
from dataclasses import dataclass, field

from . import choices, crypto, layouts, pka, replay
from .header import H

SA_TABLE_ENTRIES = 65536
MAX_SRC_LEN = 65535
MAX_SG = 16
SG_LIST_ALIGN = 16
SEQ_LIMIT_NO_ESN = 2**32 - 1
SEQ_LIMIT_ESN = 2**64 - 1

ESP_OPCODES = (H.OP_ESP_OUT, H.OP_ESP_IN)
SA_OPCODES = (H.OP_SA_ADD, H.OP_SA_DELETE, H.OP_SA_FLUSH)
PK_OPCODES = (H.OP_PK_RSA, H.OP_PK_ECDSA, H.OP_PK_ECDH)
DRBG_BYTES_MAX = H.DRBG_BYTES_MAX
KNOWN_FLAGS = H.DESC_FLAG_IV_DRBG | H.DESC_FLAG_FLUSH_ALL


@dataclass
class Expected:
    """What one descriptor must produce."""

    ring: int
    index: int
    cookie: int
    status: int
    out_len: int = 0
    info: int = None
    soft: bool = False
    output: bytes = None
    dst: list = field(default_factory=list)
    opcode: int = 0
    sa_index: int = None
    generation: int = None
    seq: int = None
    packet_for_seq: object = None
    exact_seq: bool = False
    table_check: object = None
    candidates: list = None
    command_serial: int = 0
    desc: bytes = b""
    note: str = ""
    replay_job: object = None


@dataclass
class Sa:
    fields: layouts.SaFields
    generation: int
    seq: int
    byte_count: int
    packet_count: int
    valid: bool = True
    poisoned: bool = False
    changed: bool = False
    soft_fired: bool = False
    rings: set = field(default_factory=set)
    inexact: bool = False
    resync_pending: bool = False
    unsealable: bool = False
    commands: int = 0
    replay: object = None


def _segments(memory, address, count, total):
    """(address, length) pieces of a flat buffer or SG list; None if the list is short."""
    if count == 0:
        return [(address, total)]
    pieces = []
    remaining = total
    for slot in range(count):
        entry_address, length, _ = struct.unpack(layouts.SG_FORMAT, memory(address + layouts.SG_BYTES * slot, layouts.SG_BYTES))
        if length == 0:
            continue
        take = min(length, remaining)
        if take:
            pieces.append((entry_address, take))
        remaining -= take
    return pieces if remaining == 0 else None


def _sg_capacity(memory, address, count):
    total = 0
    for slot in range(count):
        _, length, _ = struct.unpack(layouts.SG_FORMAT, memory(address + layouts.SG_BYTES * slot, layouts.SG_BYTES))
        total += length
    return total


def gather(memory, pieces):
    return b"".join(memory(address, length) for address, length in pieces)


def split(data, pieces):
    """data laid over pieces, as (address, bytes) writes."""
    writes = []
    offset = 0
    for address, length in pieces:
        if offset >= len(data):
            break
        chunk = data[offset : offset + length]
        writes.append((address, chunk))
        offset += len(chunk)
    return writes


class Model:
    def __init__(self, memory_read):
        self.memory = memory_read
        self.sas = {}
        self.history = {}
        self.device_key = None
        self.next_generation = 1
        self.bus_error_ranges = []
        self.sa_irq_expected = []
        self.commands = {}
        # The testbench sets this once it has seen the DRBG instantiated
        self.drbg_usable = False
        # Set while the entropy port is held empty. A consumer then gets a buffered word or,
        # once the DRBG has waited past its bound, a fault word, so both outcomes are allowed.
        self.drbg_starving = False
        # The testbench sets this from CONFIG, because a build without the PKA refuses pk_* jobs
        self.pka_present = False
        # ChaCha20-Poly1305 SAs are refused in builds without the lane
        self.chacha_enabled = True

    # configuration
    def load_device_key(self, key):
        self.device_key = key

    def zeroize(self):
        self.device_key = None
        self.drbg_usable = False
        self.drbg_starving = False

    def allow_random_fault(self, expected, note):
        """Let a job that takes a random word end with fault-check failure instead."""
        if not self.drbg_starving or expected.status != H.ST_SUCCESS:
            return expected
        fault = Expected(**expected.__dict__)
        fault.status = H.ST_FAULT_CHECK
        fault.out_len = 0
        fault.info = None
        fault.soft = None
        fault.note = note
        expected.candidates = [Expected(**expected.__dict__), fault]
        return expected

    def add_bus_error(self, start, end):
        self.bus_error_ranges.append((start, end))

    def clear_bus_errors(self):
        self.bus_error_ranges.clear()

    def _hits_bus_error(self, pieces):
        for address, length in pieces:
            for start, end in self.bus_error_ranges:
                if address < end and address + length > start:
                    return True
        return False

    def install(self, fields, sealed_ok=True):
        """An SA written straight into the table in its sealed form, as sa_add would leave it."""
        generation = self.next_generation
        self.next_generation += 1
        sa = Sa(fields, generation, fields.seq, fields.byte_count, fields.packet_count)
        sa.unsealable = not sealed_ok
        self.sas[fields.index] = sa
        self.history.setdefault(fields.index, []).append(sa)
        return sa

    def sa_inexact(self, sa_index):
        self.sas[sa_index].inexact = True

    # resets
    def after_reset(self):
        """Both resets lose the cached SA state; an SA whose host record is open is poisoned."""
        for sa in self.sas.values():
            sa.rings.clear()
            sa.inexact = False
            if sa.changed and not sa.poisoned:
                sa.resync_pending = True
            sa.inexact = False
            if sa.replay is not None:
                sa.replay.lost = True

    def resync(self, sa, table_address):
        """First use after a reset: poisoned if the host record is open, else continue from it."""
        if not sa.resync_pending:
            return
        sa.resync_pending = False
        state = layouts.sa_state(self.memory(table_address, layouts.SA_BYTES))
        if state.state_flags & (H.SA_STATE_OPEN | H.SA_STATE_POISONED):
            sa.poisoned = True
            return
        sa.seq = state.seq
        sa.byte_count = state.byte_count
        sa.packet_count = state.packet_count
        sa.changed = False

    # validation
    def malformed(self, desc):
        opcode, flags, reserved = struct.unpack_from("<BBH", desc, 0)
        if flags & ~KNOWN_FLAGS or reserved:
            return True
        if opcode in ESP_OPCODES:
            fields = struct.unpack(layouts.ESP_FORMAT, desc)
            sa_index, src_len, dst_len = fields[4], fields[5], fields[8]
            src_sg, dst_sg, reserved_38, reserved_56 = fields[9], fields[10], fields[11], fields[13]
            return (
                sa_index >= SA_TABLE_ENTRIES
                or src_len == 0
                or src_len > MAX_SRC_LEN
                or dst_len == 0
                or src_sg > MAX_SG
                or dst_sg > MAX_SG
                or reserved_38 != 0
                or any(reserved_56)
            )
        if opcode in SA_OPCODES:
            fields = struct.unpack(layouts.SA_FORMAT, desc)
            sa_index, reserved_12, record_addr, tail = fields[4], fields[5], fields[6], fields[7]
            if sa_index >= SA_TABLE_ENTRIES or reserved_12 or any(tail):
                return True
            if opcode != H.OP_SA_ADD and record_addr != 0:
                return True
            return False
        if opcode == H.OP_DRBG:
            _, _, _, _, byte_count, reserved_12, _, tail = struct.unpack(layouts.DRBG_FORMAT, desc)
            return byte_count == 0 or byte_count > DRBG_BYTES_MAX or reserved_12 != 0 or any(tail)
        if opcode in PK_OPCODES:
            return not self.pka_present or pka.descriptor_malformed(desc)
        return True

    # entry point
    def submit(self, ring, index, desc, sa_base, any_generation_since=None):
        cookie = struct.unpack_from("<I", desc, 4)[0]
        opcode = desc[0]
        expected = Expected(ring=ring, index=index, cookie=cookie, status=H.ST_MALFORMED, opcode=opcode, desc=desc)
        if self.malformed(desc):
            expected.note = "malformed"
            return expected
        if opcode in SA_OPCODES:
            return self._sa_command(expected, desc)
        if opcode == H.OP_DRBG:
            return self._drbg(expected, desc)
        if opcode in PK_OPCODES:
            return self._pka(expected, desc)
        if any_generation_since is not None:
            return self._ambiguous(expected, desc, sa_base, any_generation_since)
        return self._esp(expected, desc, sa_base)

    # DRBG jobs: the record here, the bytes from the testbench's replay of the DRBG
    def _drbg(self, expected, desc):
        _, _, _, _, byte_count, _, dst_addr, _ = struct.unpack(layouts.DRBG_FORMAT, desc)
        expected.dst = [(dst_addr, byte_count)]
        expected.info = 0
        if not self.drbg_usable:
            expected.status = H.ST_FAULT_CHECK
            expected.note = "DRBG not instantiated"
        elif self._hits_bus_error(expected.dst):
            expected.status = H.ST_BUS_ERROR
            expected.note = "bus error"
        else:
            expected.status = H.ST_SUCCESS
            expected.out_len = byte_count
        return expected

    # PKA jobs. This build runs RSA only, so the ECC opcodes reach the PKA and come back
    # malformed.
    def _pka(self, expected, desc):
        expected.info = 0
        if expected.opcode != H.OP_PK_RSA:
            expected.note = "no ECC in this build"
            return expected
        _, _, _, _, _, _, size_bits, _, _, _, dst_addr, _ = struct.unpack(layouts.PK_FORMAT, desc)
        status, result, note = pka.rsa_job(desc, self.memory, self.device_key, self._hits_bus_error)
        expected.status = status
        expected.note = note
        if status == H.ST_SUCCESS:
            expected.out_len = len(result)
            expected.output = result
            expected.dst = [(dst_addr, size_bits // 8)]
        return expected

    # SA commands
    def _sa_command(self, expected, desc):
        _, _, _, _, sa_index, _, record_addr, _ = struct.unpack(layouts.SA_FORMAT, desc)
        expected.sa_index = sa_index
        expected.out_len = choices.SA_COMMAND_OUT_LEN
        expected.info = 0
        opcode = expected.opcode
        self.commands[sa_index] = self.commands.get(sa_index, 0) + 1
        expected.command_serial = self.commands[sa_index]
        if opcode == H.OP_SA_DELETE:
            expected.status = H.ST_SUCCESS
            if sa_index in self.sas:
                self.sas[sa_index].valid = False
            expected.table_check = _check_deleted
            return expected
        if opcode == H.OP_SA_FLUSH:
            expected.status = H.ST_SUCCESS
            return expected

        staged = self.memory(record_addr, layouts.SA_BYTES)
        sa_flags, cipher, auth, key_size = struct.unpack_from("<HBBB", staged, 0)
        blob_length, blob_format = struct.unpack_from("<HH", staged, 288)
        if (
            not sa_flags & H.SA_FLAG_VALID
            or blob_format != H.BLOB_WRAPPED
            or blob_length != 40
            or auth != H.AUTH_NONE
            or key_size > H.KEY_256
            or not (cipher == H.CIPHER_AES_GCM
                    or (cipher == H.CIPHER_CHACHA and key_size == H.KEY_256 and self.chacha_enabled))
        ):
            expected.status = H.ST_MALFORMED
            return expected
        if self.device_key is None:
            expected.status = H.ST_KEY_UNWRAP_FAIL
            return expected
        material = crypto.unwrap_key(self.device_key, staged[296 : 296 + blob_length])
        if material is None or len(material) != crypto.KEY_MATERIAL_BYTES:
            expected.status = H.ST_KEY_UNWRAP_FAIL
            return expected

        key = material[: crypto.KEY_BYTES[key_size]]
        fields = layouts.SaFields(
            index=sa_index,
            key=key,
            salt=staged[12:16],
            spi=struct.unpack_from("<I", staged, 8)[0],
            inbound=bool(sa_flags & H.SA_FLAG_INBOUND),
            tunnel=bool(sa_flags & H.SA_FLAG_TUNNEL),
            esn=bool(sa_flags & H.SA_FLAG_ESN),
            replay=bool(sa_flags & 0x10),
            outer_ipv6=bool(sa_flags & H.SA_FLAG_OUTER_IPV6),
            template=staged[224:288],
            cipher=cipher,
        )
        fields.soft_bytes, fields.hard_bytes, fields.soft_packets, fields.hard_packets = struct.unpack_from("<QQQQ", staged, 32)
        state = layouts.sa_state(staged)
        generation = self.next_generation
        self.next_generation += 1
        self.sas[sa_index] = Sa(fields, generation, state.seq, state.byte_count, state.packet_count)
        self.history.setdefault(sa_index, []).append(self.sas[sa_index])
        expected.status = H.ST_SUCCESS
        expected.generation = generation
        device_key = self.device_key
        expected.table_check = lambda raw: _check_added(raw, staged, sa_index, material, device_key)
        return expected

    # ESP
    def _esp(self, expected, desc, sa_base):
        fields = struct.unpack(layouts.ESP_FORMAT, desc)
        sa_index, src_len, src_addr, dst_addr, dst_len, src_sg, dst_sg = fields[4:11]
        expected.sa_index = sa_index
        sa = self.sas.get(sa_index)
        if sa is None or not sa.valid:
            expected.note = "SA not valid"
            return expected
        expected.generation = sa.generation
        self.resync(sa, sa_base + layouts.SA_BYTES * sa_index)
        if sa.unsealable or self.device_key is None:
            expected.status = H.ST_KEY_UNWRAP_FAIL
            return expected
        if sa.poisoned:
            expected.status = H.ST_UNCORRECTABLE
            return expected

        sa.rings.add(expected.ring)
        if len(sa.rings) > 1:
            sa.inexact = True
        src_pieces = _segments(self.memory, src_addr, src_sg, src_len)
        destination = (dst_addr, dst_sg, dst_len)
        lists = [(src_addr, layouts.SG_BYTES * src_sg)] if src_sg else []
        lists += [(dst_addr, layouts.SG_BYTES * dst_sg)] if dst_sg else []
        misaligned = (src_sg and src_addr % SG_LIST_ALIGN) or (dst_sg and dst_addr % SG_LIST_ALIGN)
        if misaligned or self._hits_bus_error(lists):
            expected.status = H.ST_BUS_ERROR
            sa.inexact = not choices.BUS_ERROR_SEQUENCE_KNOWN
            return expected
        if expected.opcode == H.OP_ESP_OUT:
            return self._outbound(expected, sa, src_pieces, destination, src_len)
        return self._inbound(expected, sa, src_pieces, destination, src_len)

    def _destination(self, expected, destination, length):
        """Pieces for length output bytes, or the failing status."""
        dst_addr, dst_sg, dst_len = destination
        if length > dst_len:
            return H.ST_MALFORMED
        pieces = _segments(self.memory, dst_addr, dst_sg, length)
        if pieces is None or self._hits_bus_error(pieces):
            return H.ST_BUS_ERROR
        expected.dst = pieces
        return H.ST_SUCCESS

    def _outbound(self, expected, sa, src_pieces, destination, src_len):
        fields = sa.fields
        packet = gather(self.memory, src_pieces) if src_pieces is not None else None
        length = crypto.outbound_length(fields.as_dict(), packet) if packet is not None else 0
        if length > destination[2] and not choices.OVERSIZE_TAKES_SEQUENCE:
            expected.status = H.ST_MALFORMED
            return expected
        packets_after = sa.packet_count + 1
        bytes_after = sa.byte_count + src_len
        if (fields.hard_packets and packets_after > fields.hard_packets) or (
            fields.hard_bytes and bytes_after > fields.hard_bytes
        ):
            expected.status = H.ST_LIFETIME_EXPIRED
            return expected
        limit = SEQ_LIMIT_ESN if fields.esn else SEQ_LIMIT_NO_ESN
        if sa.seq + 1 > limit:
            expected.status = H.ST_SEQ_EXHAUSTED
            return expected

        sa.seq += 1
        sa.packet_count = packets_after
        sa.byte_count = bytes_after
        sa.changed = True
        expected.seq = sa.seq
        expected.exact_seq = not sa.inexact
        soft = _reached(packets_after, fields.soft_packets) or _reached(bytes_after, fields.soft_bytes)
        expected.soft = soft
        if soft and not (sa.soft_fired and choices.SA_IRQ_ONCE_PER_ADD):
            sa.soft_fired = True
            self.sa_irq_expected.append(fields.index)

        if packet is None or self._hits_bus_error(src_pieces):
            status = H.ST_BUS_ERROR
        else:
            status = self._destination(expected, destination, length)
        if status != H.ST_SUCCESS:
            expected.status = status
            expected.soft = None
            sa.inexact = not choices.BUS_ERROR_SEQUENCE_KNOWN
            return expected

        sa_dict = fields.as_dict()
        expected.status = H.ST_SUCCESS
        expected.out_len = length
        expected.info = sa.seq & 0xFFFFFFFF
        expected.packet_for_seq = lambda seq, sa_dict=sa_dict, packet=packet: crypto.encapsulate(sa_dict, packet, seq)
        return expected

    def _inbound(self, expected, sa, src_pieces, destination, src_len):
        if src_pieces is None:
            expected.status = H.ST_BUS_ERROR
            return expected
        packet = gather(self.memory, src_pieces)
        fields = sa.fields
        sa_dict = fields.as_dict()
        status, low = crypto.inbound_header(sa_dict, packet, H)
        if status != H.ST_SUCCESS:
            expected.status = status
            return expected

        dst_addr, dst_sg, dst_len = destination
        capacity = min(dst_len, _sg_capacity(self.memory, dst_addr, dst_sg)) if dst_sg else dst_len
        written = _segments(self.memory, dst_addr, dst_sg, capacity)
        job = replay.InboundJob(
            ring=expected.ring,
            low=low,
            src_len=src_len,
            packet=packet,
            sa=sa_dict,
            read_error=self._hits_bus_error(src_pieces),
            write_error=bool(written) and self._hits_bus_error(written),
            dst_len=dst_len,
            expected=expected,
        )
        expected.replay_job = job
        expected.info = low
        state = self._replay_state(sa)
        if len(sa.rings) > 1:
            state.shared = True
        statuses = state.add(job)

        if statuses is None:
            return self._inbound_unordered(expected, sa, state, job, destination)
        candidates = []
        for status, after in sorted(statuses.items()):
            candidate = Expected(**expected.__dict__)
            candidate.status = status
            if status == H.ST_SUCCESS:
                sa.changed = True
                self._inbound_success(candidate, sa, job, destination, after, infer_from=after.top)
            candidates.append(candidate)
        window = state.window()
        if window is not None:
            sa.packet_count = window.packets
            sa.byte_count = window.byte_count
        if len(candidates) == 1:
            return candidates[0]
        expected.candidates = candidates
        return expected

    def _replay_state(self, sa):
        if sa.replay is None:
            fields = sa.fields
            rules = replay.Rules(
                esn=fields.esn,
                anti_replay=fields.replay or not choices.ANTI_REPLAY_FLAG_GATES_CHECK,
                hard_packets=fields.hard_packets,
                hard_bytes=fields.hard_bytes,
            )
            window = replay.Window(sa.seq, frozenset(), sa.packet_count, sa.byte_count)
            sa.replay = replay.SaReplay(rules, window)
        return sa.replay

    def _inbound_success(self, expected, sa, job, destination, after, infer_from):
        number = replay.infer(sa.fields.esn, infer_from, job.low)
        result = job.open(number)
        expected.out_len = len(result.output)
        expected.output = result.output
        expected.dst = _segments(self.memory, destination[0], destination[1], len(result.output)) or []
        fields = sa.fields
        if after is None:
            expected.soft = None
            return
        soft = _reached(after.packets, fields.soft_packets) or _reached(after.byte_count, fields.soft_bytes)
        expected.soft = soft
        if soft and not (sa.soft_fired and choices.SA_IRQ_ONCE_PER_ADD):
            sa.soft_fired = True
            self.sa_irq_expected.append(fields.index)

    def _inbound_unordered(self, expected, sa, state, job, destination):
        """An SA fed from several rings: every status is a candidate, and the order check
        after the run decides which commit order explains them."""
        candidates = []
        for status in (H.ST_ICV_MISMATCH, H.ST_REPLAY_REJECT, H.ST_BAD_PADDING, H.ST_LIFETIME_EXPIRED,
                       H.ST_BUS_ERROR, H.ST_MALFORMED):
            candidate = Expected(**expected.__dict__)
            candidate.status = status
            candidates.append(candidate)
        base = replay.infer(sa.fields.esn, state.start.top, job.low)
        for number in (base, base + replay.LOW_WORD, base - replay.LOW_WORD):
            if 0 <= number < replay.SEQ_LIMIT and job.open(number).status == H.ST_SUCCESS:
                candidate = Expected(**expected.__dict__)
                candidate.status = H.ST_SUCCESS
                self._inbound_success(candidate, sa, job, destination, None, infer_from=number)
                candidates.append(candidate)
                sa.changed = True
                break
        expected.candidates = candidates
        return expected

    def share_inbound(self, sa_index):
        """Jobs of this SA will come from several rings, so no status is known before the run."""
        self._replay_state(self.sas[sa_index]).shared = True

    def sync_inbound(self):
        """Every inbound job posted so far has committed (the test waited for its records)."""
        for sa in self.sas.values():
            if sa.replay is not None:
                sa.replay.sync()

    def check_inbound_order(self, results):
        """Problems found by replaying every inbound SA's statuses through the commit rules."""
        for expected, record in results:
            job = getattr(expected, "replay_job", None)
            if job is not None:
                # A timeout is a bus error to the commit, so the replay model judges it as one
                job.observed = H.ST_BUS_ERROR if record.status == H.ST_TIMEOUT else record.status
        problems = []
        for generations in self.history.values():
            for sa in generations:
                if sa.replay is None or getattr(sa.replay, "lost", False):
                    continue
                problem = replay.check_order(sa.fields.index, sa.replay)
                if problem:
                    problems.append(problem)
        return problems

    def _ambiguous(self, expected, desc, sa_base, since):
        """Outbound job racing an SA command on another ring: any generation from since on."""
        fields = struct.unpack(layouts.ESP_FORMAT, desc)
        sa_index = fields[4]
        candidates = []
        malformed = Expected(**{**expected.__dict__, "status": H.ST_MALFORMED, "note": "SA deleted"})
        candidates.append(malformed)
        for sa in self.history.get(sa_index, []):
            if sa.generation < since:
                continue
            sa.inexact = True
            saved = self.sas.get(sa_index)
            self.sas[sa_index] = sa
            valid = sa.valid
            sa.valid = True
            candidate = self._esp(Expected(**expected.__dict__), desc, sa_base)
            sa.valid = valid
            self.sas[sa_index] = saved
            candidate.exact_seq = False
            candidates.append(candidate)
        expected.candidates = candidates
        expected.sa_index = sa_index
        return expected


def _reached(count, limit):
    if not limit:
        return False
    return count >= limit if choices.SOFT_LIMIT_INCLUSIVE else count > limit


def _check_deleted(raw):
    flags = struct.unpack_from("<H", raw, 0)[0]
    return None if not flags & H.SA_FLAG_VALID else "table record still valid after sa_delete"


def _check_added(raw, staged, sa_index, material, device_key):
    problems = []
    if raw[0:64] != staged[0:64]:
        problems.append("bytes 0-63 differ from the staged record")
    state_index = struct.unpack_from("<I", raw, 92)[0]
    if state_index != sa_index:
        problems.append(f"state_index {state_index}")
    if raw[224:288] != staged[224:288]:
        problems.append("template differs from the staged record")
    blob_length, blob_format = struct.unpack_from("<HH", raw, 288)
    if (blob_length, blob_format) != (48, H.BLOB_SEALED):
        problems.append(f"blob length {blob_length} format {blob_format}")
    expected_blob = crypto.seal_key(device_key, sa_index, material)
    if raw[296:344] != expected_blob:
        problems.append("sealed blob differs from AES-SIV under the table key")
    return "; ".join(problems) or None
