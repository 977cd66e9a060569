"""Checks of the replay model on its own, against RFC 4303 Appendix A and the protocol findings."""

import random

import pytest

from model import crypto, replay
from model.header import H
from model.layouts import SaFields

LOW = replay.LOW_WORD
RNG = random.Random(5)


def sa(esn=True):
    from scapy.layers.inet import IP

    return SaFields(index=1, key=bytes(range(32)), salt=b"\x01\x02\x03\x04", spi=0xC0000001, inbound=True,
                    esn=esn, replay=True, template=bytes(IP(src="192.0.2.1", dst="198.51.100.1")))


def job(fields, number, ring=0, forge=False):
    from scapy.layers.inet import IP, UDP

    packet = bytearray(crypto.encapsulate(fields.as_dict(), bytes(IP() / UDP() / b"payload"), number))
    if forge:
        packet[-1] ^= 1
    return replay.InboundJob(ring=ring, low=number & 0xFFFFFFFF, src_len=len(packet), packet=bytes(packet),
                             sa=fields.as_dict(), dst_len=4096)


@pytest.mark.parametrize("top,low,number", [
    (5000, 4000, 5000 - 1000),
    (5000, 3976, LOW + 3976),
    (5000, 3977, 3977),
    (LOW + 100, 0xFFFF_FFF0, 0xFFFF_FFF0),
    (LOW + 100, 0xFFFF_F000, LOW + 0xFFFF_F000),
    (LOW - 10, 5, LOW + 5),
    (0, 0xFFFF_FC01, -1023),
    (1, 0xFFFF_FC01, 0xFFFF_FC01),
    (0, 0, 0),
])
def test_inference(top, low, number):
    assert replay.infer(True, top, low) == number


def run_sequential(rules, window, jobs):
    seen = []
    for item in jobs:
        status, window = replay.judge(rules, window, item, replay.infer(rules.esn, window.top, item.low))
        seen.append(status)
    return seen, window


def test_window_edge_and_rollover():
    fields = sa()
    rules = replay.Rules(esn=True, anti_replay=True)
    start = replay.Window(LOW - 300)
    numbers = [LOW - 1, LOW, LOW + 5, LOW - 100, LOW - 1, LOW + 5 - 1023, LOW + 5 - 1024]
    seen, window = run_sequential(rules, start, [job(fields, n) for n in numbers])
    assert seen == [0, 0, 0, 0, H.ST_REPLAY_REJECT, 0, H.ST_ICV_MISMATCH]
    assert window.top == LOW + 5 and len(window.received) == 5


def test_forgery_keeps_window():
    fields = sa(esn=False)
    rules = replay.Rules(esn=False, anti_replay=True)
    seen, window = run_sequential(rules, replay.Window(2000), [job(fields, 5000, forge=True), job(fields, 1000)])
    assert seen == [H.ST_ICV_MISMATCH, 0] and window.top == 2000


def test_high_word_change_finding():
    fields = sa()
    rules = replay.Rules(esn=True, anti_replay=True)
    state = replay.SaReplay(rules, replay.Window(0))
    assert set(state.add(job(fields, 1))) == {0}
    assert set(state.add(job(fields, 0xFFFF_FC01))) == {0, H.ST_ICV_MISMATCH}


def test_lifetime_finding():
    fields = sa()
    rules = replay.Rules(esn=True, anti_replay=True, hard_packets=2)
    state = replay.SaReplay(rules, replay.Window(1, frozenset({1}), packets=1))
    assert set(state.add(job(fields, 2))) == {0}
    assert set(state.add(job(fields, 0xFFFF_FC02))) == {H.ST_LIFETIME_EXPIRED}


def shared_copies(observed):
    fields = sa()
    rules = replay.Rules(esn=True, anti_replay=True)
    state = replay.SaReplay(rules, replay.Window(LOW))
    for ring, status in enumerate(observed):
        item = job(fields, LOW + 7, ring=ring)
        item.observed = status
        state.epochs[-1].append(item)
    return replay.check_order(1, state)


def test_order_search_accepts_one_success_among_copies():
    assert shared_copies([H.ST_REPLAY_REJECT, 0, H.ST_REPLAY_REJECT]) is None


@pytest.mark.parametrize("observed", [[0, 0, H.ST_REPLAY_REJECT], [H.ST_REPLAY_REJECT] * 3, [0, H.ST_ICV_MISMATCH, 2]])
def test_order_search_refuses_impossible_statuses(observed):
    assert shared_copies(observed) is not None
