"""Clocks toggled by the simulator, and ClockCycles that sleeps on a timer between edges."""

from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, RisingEdge, Timer

# Each test process imports this module ahead of its tests (common/sim.py). A Python clock
# task wakes twice a cycle, and ClockCycles wakes its task on every edge, which at the top
# level cost a third of the run time with the memory port idle. The simulator's own clock
# gives the same edges, and a wait for n edges returns at the same edge when it sleeps on a
# timer to half a period before it.

# Signal handle -> (time of one rising edge, period), in simulator steps
timing = {}

_stock_init = Clock.__init__
_stock_start = Clock.start
_stock_stop = Clock.stop
_stock_wait = ClockCycles._wait


def _init(self, signal, period, unit="step", impl=None, **options):
    _stock_init(self, signal, period, unit, "gpi" if impl is None else impl, **options)


def _start(self, start_high=True):
    task = _stock_start(self, start_high)
    now = get_sim_time()
    first_rise = now if start_high else now + self._period_steps - self._period_high_steps
    timing[self.signal] = (first_rise, self._period_steps)
    return task


def _stop(self):
    timing.pop(self.signal, None)
    _stock_stop(self)


def last_rise(signal):
    """Time of the latest rising edge of a timed clock at or before now, or None."""
    if signal not in timing:
        return None
    first_rise, period = timing[signal]
    now = get_sim_time()
    if now < first_rise:
        return None
    phase = (now - first_rise) % period
    # A timer due on an edge may run before the clock's own callback of that time step
    if phase == 0 and not signal.value:
        return now - period if now > first_rise else None
    return now - phase


async def _wait(self):
    start = last_rise(self.signal) if self.edge_type is RisingEdge and self.num_cycles > 2 else None
    if start is None:
        return await _stock_wait(self)
    period = timing[self.signal][1]
    await Timer(start + self.num_cycles * period - period // 2 - get_sim_time(), unit="step")
    await RisingEdge(self.signal)
    return self


Clock.__init__ = _init
Clock.start = _start
Clock.stop = _stop
ClockCycles._wait = _wait
