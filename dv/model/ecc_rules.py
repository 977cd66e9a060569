"""What the SA cache does with an entry that holds an uncorrectable word, for the job-level model."""

from .header import H


def counters(sa):
    return sa.seq, sa.byte_count, sa.packet_count, sa.changed, sa.soft_fired, set(sa.rings)


def restore(sa, saved):
    sa.seq, sa.byte_count, sa.packet_count, sa.changed, sa.soft_fired, sa.rings = saved


def refuse(job, note):
    """The job ends with uncorrectable memory error, out_len 0 and info 0."""
    job.status = H.ST_UNCORRECTABLE
    job.out_len = 0
    job.info = 0
    job.soft = None
    job.output = None
    job.packet_for_seq = None
    job.candidates = None
    job.note = note
    return job


def entry_lost(model, sa_index, state_readable):
    """A dropped entry poisons its SA at once when its state word still names the SA.

    Otherwise the SA's next fill decides: a host record marked open (or poisoned) poisons
    the SA, and a closed one is current, so the SA goes on from it."""
    sa = model.sas[sa_index]
    if state_readable:
        sa.poisoned = True
    else:
        sa.resync_pending = True


def host_open(memory_read, sa_base, sa_index):
    raw = memory_read(sa_base + H.SA_RECORD_BYTES * sa_index + 64, 32)
    return bool(int.from_bytes(raw[24:28], "little") & H.SA_STATE_OPEN)
