import cocotb
import pyuvm

from avp_env import AvpTest
from avp_model import config as C
from avp_model import model as M
from avp_sources import cycle_after, lane_steps, play, wait_until

TIMEOUT_US = 2000

# The master drives the setup cycle after the call and the first access cycle after that
CALL_TO_FIRST_ACCESS = 2

TARGETS = [
    (C.CNT_REGIONS, M.COUNT_RECEIVER), (C.CNT_CH_KEPT, M.COUNT_RECEIVER), (C.CNT_BAD, M.COUNT_RECEIVER),
    (C.CNT_PV, M.COUNT_CLASSIFY), (C.CNT_ARRAY, M.COUNT_FIRST_BEAT), (C.CNT_ENGINE, M.COUNT_FIRST_BEAT + 13),
]


@pyuvm.test(timeout_time=TIMEOUT_US, timeout_unit="us")
class CountersAtTheirCycle(AvpTest):
    """Counter reads whose data is taken one cycle before, in and after the cycle that first shows an event."""

    seed = 501

    async def body(self):
        await self.registers.load_default_mode()
        self.bench.sink_backpressure(0.05, self.seed)
        board = self.scoreboard
        steps = lane_steps(self, 10, 6 * len(TARGETS) + 4, occupancy="typical")
        for step in range(7, len(steps), 9):
            steps[step][step % 6][-1] ^= 1
        stream = cocotb.start_soon(play(self, steps))
        await self.wait_regions(len(board.results) + 2)

        hits = 0
        for index, count_cycle in TARGETS:
            # a read sees the events counted up to two cycles before its data is taken
            for offset in (count_cycle + 1, count_cycle + 2, count_cycle + 3):
                done = len(board.results)
                await wait_until(self, lambda: len(board.results) > done, "the next region")
                target = board.results[-1].t0 + offset
                await cycle_after(self, target - CALL_TO_FIRST_ACCESS)
                await self.registers.read_checked(C.CNT0 + 4 * index, f"counter {index} at T0 + {offset}")
                first = board.first_access[-1][0]
                if first != target:
                    board.error(f"counter {index}: read data taken in {first}, meant for T0 + {offset} = {target}")
                hits += first == target
        await stream
        await self.drain()
        self.logger.info(f"{hits} of {3 * len(TARGETS)} counter reads taken in their target cycle")
