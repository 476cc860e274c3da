import cocotb
from cocotb.triggers import RisingEdge

from test_sender import Env, check_traffic, cycles

# the harness is built with a heap of 2^7 - 1 places for this module
HEAP_LEVELS = 7
ROOM_MARGIN = 64


@cocotb.test()
async def test_heap_room(dut):
    capacity = (1 << HEAP_LEVELS) - 1
    env = Env(dut, seed=51, bp=0.0)
    await env.start()
    env.post(0x1000, 100, 2, 1)
    await env.wait_idle()

    # equal lengths, so that every later message goes into the heap behind the current one
    env.hdr_hold = True
    taken = 0
    while taken < capacity:
        env.post(0x100000 * (taken + 1), 8 * 4096, 2, 100 + taken)
        for waited in range(1500):
            await RisingEdge(dut.clk)
            if not env.cmd_q and len(env.msgs) == taken + 2:
                break
        if len(env.msgs) != taken + 2:
            break
        taken += 1
        await cycles(env, 40)

    # the current message sits outside the heap
    held = taken - 1
    dut._log.info("%d commands taken with the output stopped, %d of them in the heap", taken, held)
    assert held == capacity - ROOM_MARGIN, f"intake waited with {held} messages in the heap, expected {capacity - ROOM_MARGIN}"

    env.hdr_hold = False
    await env.wait_idle(limit=400000)
    check_traffic(env)
