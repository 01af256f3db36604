# =============================================================================
# test_reset.py : hard reset in mid-traffic and the first access after it
# =============================================================================

import cocotb

from nt_ref import MODE_MLSE, RESET_SET, SRC_PRBS31, CoefSet
from nt_tb import Bench, first_rx_cycle, uint

SEED = 501
RESETS = 6


async def first_access(bench, variant):
    """An APB access whose access phase is the first cycle after reset."""
    regs = bench.regs
    h1_addr = regs.bank("SHADOW", "H1")
    if variant == 0:
        transfer = bench.post(regs.addr("ID"))
    elif variant == 1:
        value = int(bench.rng.integers(0, 1024))
        transfer = bench.post(h1_addr, value)
    elif variant == 2:
        transfer = bench.post(regs.addr("CTRL"))
    else:
        ctrl = regs.put("CTRL", "LOOPBACK", 1)
        ctrl = regs.put("CTRL", "TX_SRC", SRC_PRBS31, ctrl)
        transfer = bench.post(regs.addr("CTRL"), ctrl)
    await bench.wait(transfer)
    bench.expect(transfer.access_cycle == 1, "access phase of the first "
                 "transfer after reset", "cycle 1", transfer.access_cycle)

    if variant == 0:
        wanted = regs.const("ID_VALUE")
        bench.expect(transfer.rdata == wanted, "ID in the first cycle",
                     hex(wanted), hex(transfer.rdata))
    elif variant == 1:
        seen = await bench.read(h1_addr)
        bench.expect(seen == transfer.data, "SHADOW.H1 written in the first "
                     "cycle", transfer.data, seen)
    elif variant == 2:
        bench.expect(transfer.rdata == 0, "CTRL in the first cycle", 0,
                     transfer.rdata)
    else:
        seen = await bench.read(regs.addr("CTRL"))
        bench.expect(seen == transfer.data, "CTRL written in the first cycle",
                     hex(transfer.data), hex(seen))


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets at random cycles, bit-exact after each, access at once."""
    bench = Bench.deferring(dut, "test_reset_mid_traffic", SEED, max_cycles=2000)
    bench.adc_source = lambda cycle: bench.random_adc(-80, 80)
    await bench.start()

    for count in range(RESETS):
        mark = len(bench.log)
        await first_access(bench, count % 4)

        # traffic with non-reset settings so the reset has work to do
        await bench.set_ctrl(loopback=int(count % 2),
                             tx_src=int(bench.rng.integers(0, 3)),
                             tx_precode=1, rx_precode=1,
                             rx_invert=int(bench.rng.integers(0, 2)))
        await bench.set_fir(-2, 19, 3, -1)
        mode = MODE_MLSE if count in (2, 5) else 0
        await bench.commit(CoefSet.random(bench.rng, mode=mode,
                                          tap_scale=12))
        await bench.run(int(bench.rng.integers(20, 90)))

        valid = [entry.cycle for entry in bench.log[mark:] if entry.rx_valid]
        bench.expect(valid and valid[0] == first_rx_cycle(),
                     "first valid host word after reset", first_rx_cycle(),
                     valid[:1])

        # reset on the cycle after a commit write, before the banks change
        if count == 4:
            bench.post_set(CoefSet(h1=77))
            await bench.wait(bench.post_commit())
        await bench.reset(int(bench.rng.integers(1, 6)))

    await first_access(bench, 0)
    await bench.run(40)
    bench.finish()


@cocotb.test()
async def test_reset_holds_ports(dut):
    """Long reset with traffic offered: no transfer taken, outputs at reset."""
    bench = Bench.deferring(dut, "test_reset_holds_ports", SEED + 1, max_cycles=400)
    await bench.start(reset_cycles=12)
    await bench.set_ctrl(loopback=1, tx_src=SRC_PRBS31)
    await bench.run(40)
    await bench.reset(20)
    await bench.run(40)

    # the first host word after reset is the one offered in cycle 1
    taken = sorted(bench.tx_taken)
    bench.expect(taken[0] == 1, "first host word taken", "cycle 1", taken[0])
    bench.finish()


# =============================================================================
# Reset while an APB transfer waits for its ready
# =============================================================================
LOW_IN_RESET = ("o_pready", "o_tx_ready", "o_rx_valid", "o_link_up", "o_irq")


class HeldBench(Bench):
    """Bench whose APB master can hold one transfer through a reset.

    The held transfer bypasses the queue, so the register mirror of the
    bench never applies it and the lane model runs as if it never happened.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.held = None
        self.held_cycles = 0
        self.outputs_in_reset = []

    def drive_apb(self):
        if self.held is None:
            super().drive_apb()
        else:
            self.drive_held()

    def drive_apb_idle(self):
        if self.held is None:
            super().drive_apb_idle()
        else:
            self.drive_held()

    def drive_held(self):
        addr, data = self.held
        dut = self.dut
        self.apb_idle = False
        dut.i_psel.value = 1
        dut.i_penable.value = int(self.held_cycles > 0)
        dut.i_pwrite.value = int(data is not None)
        dut.i_paddr.value = addr
        dut.i_pwdata.value = data or 0
        dut.i_pstrb.value = 0xF if data is not None else 0
        dut.i_pprot.value = 0
        self.held_cycles += 1

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            self.outputs_in_reset.append(tuple(
                uint(getattr(self.dut, name))
                for name in LOW_IN_RESET + ("o_prdata",)))


@cocotb.test()
async def test_reset_apb_in_flight(dut):
    """Reset in the setup or access phase of a transfer: nothing taken."""
    bench = HeldBench.deferring(dut, "test_reset_apb_in_flight", SEED + 2,
                                max_cycles=1200)
    bench.adc_source = lambda cycle: bench.random_adc(-80, 80)
    await bench.start()
    regs = bench.regs
    h1_addr = regs.bank("SHADOW", "H1")
    loopback = regs.put("CTRL", "LOOPBACK", 1)
    loopback = regs.put("CTRL", "TX_SRC", SRC_PRBS31, loopback)
    reset_h1 = RESET_SET.h1 & 0x3FF

    # (address, write data or None for a read, reset value, setup before reset)
    cases = ((h1_addr, 0x155, reset_h1, True),
             (regs.addr("CTRL"), loopback, 0, True),
             (h1_addr, 0x0AA, reset_h1, False),
             (regs.addr("CTRL"), loopback, 0, False),
             (regs.addr("ID"), None, regs.const("ID_VALUE"), True))
    logged = []
    for number, (addr, data, reset_value, setup_before) in enumerate(cases):
        await bench.set_ctrl(tx_src=int(bench.rng.integers(0, 3)),
                             rx_invert=int(bench.rng.integers(0, 2)))
        await bench.run(int(bench.rng.integers(10, 40)))

        label = (f"case {number}: {'write' if data is not None else 'read'} "
                 f"0x{addr:03x} with its setup phase "
                 f"{'before' if setup_before else 'in'} the reset")
        bench.held = (addr, data)
        bench.held_cycles = 0
        bench.outputs_in_reset = []
        if setup_before:
            await bench.step()
        await bench.reset(int(bench.rng.integers(1, 5)))
        bench.held = None
        for index, name in enumerate(LOW_IN_RESET):
            seen = [outputs[index] for outputs in bench.outputs_in_reset]
            bench.note(not any(seen), f"{label}: {name} in the cycles with "
                       f"i_rst_n low, from the first", 0, seen)

        # o_prdata takes its reset value at the first reset edge
        seen = [outputs[-1] for outputs in bench.outputs_in_reset[1:]]
        bench.note(not any(seen), f"{label}: o_prdata in the cycles with "
                   f"i_rst_n low, from the second", 0,
                   [hex(value) for value in seen])

        # the register read back in the first cycle after the reset
        transfer = await bench.wait(bench.post(addr))
        bench.note(transfer.access_cycle == 1, f"{label}: access phase of "
                   "the first transfer after the reset", "cycle 1",
                   transfer.access_cycle)
        bench.note(transfer.rdata == reset_value,
                   f"{label}: register after the reset", hex(reset_value),
                   hex(transfer.rdata))
        # logged as they come, because a failing assertion ends the run
        for message in list(bench.noted.values())[len(logged):]:
            dut._log.info(message)
            logged.append(message)
        await bench.run(int(bench.rng.integers(20, 60)))

    bench.finish()
