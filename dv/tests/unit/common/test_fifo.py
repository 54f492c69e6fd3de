"""FIFO against a Python queue"""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly


async def reset(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


@cocotb.test()
async def random_traffic(dut):
    """Push and pop at random and compare the order with a queue"""
    await reset(dut)
    rng = random.Random(7)
    expected = deque()
    received = 0
    depth = int(dut.DEPTH.value)
    for cycle in range(3000):
        await FallingEdge(dut.clk)
        dut.in_valid.value = rng.random() < 0.6
        dut.in_data.value = rng.randrange(256)
        dut.out_ready.value = rng.random() < 0.5
        await ReadOnly()
        pushed = bool(dut.in_valid.value) and bool(dut.in_ready.value)
        popped = bool(dut.out_valid.value) and bool(dut.out_ready.value)
        if popped:
            assert expected, f"cycle {cycle}: pop from an empty queue"
            want = expected.popleft()
            assert int(dut.out_data.value) == want, f"cycle {cycle}: {int(dut.out_data.value)} != {want}"
            received += 1
        if pushed:
            expected.append(int(dut.in_data.value))
        assert len(expected) <= depth
    dut._log.info("checked %d pops", received)
    assert received > 500
