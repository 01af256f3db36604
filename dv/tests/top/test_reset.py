# =============================================================================
# test_reset.py : hard reset in mid-traffic and the first access after it
# =============================================================================

from dataclasses import replace

import cocotb

from nt_ref import MODE_MLSE, RESET_SET, SRC_PRBS31, CoefSet
from nt_regmap import CONTROL_RESET
from nt_tb import Bench, first_rx_cycle, uint

SEED = 501
RESETS = 7
FIRST_ACCESSES = 7
DFE_MASK = 0x03FF03FF
DFE_INDEX = 24


async def first_access(bench, variant):
    """An APB access whose access phase is the first cycle after reset."""
    regs = bench.regs
    dfe_addr = regs.bank("SHADOW", "DFE")
    freeze_addr = regs.addr("ADAPT_FREEZE")
    if variant == 0:
        transfer = bench.post(regs.addr("ID"))
    elif variant == 1:
        value = int(bench.rng.integers(0, 1024))
        transfer = bench.post(dfe_addr, value)
    elif variant == 2:
        transfer = bench.post(regs.addr("CTRL"))
    elif variant == 3:
        ctrl = regs.put("CTRL", "LOOPBACK", 1)
        ctrl = regs.put("CTRL", "TX_SRC", SRC_PRBS31, ctrl)
        transfer = bench.post(regs.addr("CTRL"), ctrl)
    elif variant == 4:
        value = int(bench.rng.integers(0, 1 << 32)) & DFE_MASK
        transfer = bench.post(dfe_addr, value | regs.mask("BANK_DFE", "H2"))
    elif variant == 5:
        transfer = bench.post(regs.bank("LIVE", "DFE"))
    else:
        # H2 opposite to its reset value
        value = int(bench.rng.integers(0, 1 << 28))
        h2 = ~CONTROL_RESET["ADAPT_FREEZE"] & regs.mask("ADAPT_FREEZE", "H2")
        transfer = bench.post(freeze_addr, value | h2)
    await bench.wait(transfer)
    bench.expect(transfer.access_cycle == 1, "access phase of the first "
                 "transfer after reset", "cycle 1", transfer.access_cycle)

    if variant == 0:
        wanted = regs.const("ID_VALUE")
        bench.expect(transfer.rdata == wanted, "ID in the first cycle",
                     hex(wanted), hex(transfer.rdata))
    elif variant in (1, 4):
        seen = await bench.read(dfe_addr)
        wanted = transfer.data & DFE_MASK
        bench.expect(seen == wanted, "SHADOW.DFE written in the first cycle",
                     hex(wanted), hex(seen))
    elif variant == 2:
        bench.expect(transfer.rdata == 0, "CTRL in the first cycle", 0,
                     transfer.rdata)
    elif variant == 3:
        seen = await bench.read(regs.addr("CTRL"))
        bench.expect(seen == transfer.data, "CTRL written in the first cycle",
                     hex(transfer.data), hex(seen))
    elif variant == 5:
        wanted = RESET_SET.bank_words()[DFE_INDEX]
        bench.expect(transfer.rdata == wanted, "LIVE.DFE (h1 and h2 of the "
                     "reset set) in the first cycle", hex(wanted),
                     hex(transfer.rdata))
    else:
        seen = await bench.read(freeze_addr)
        bench.expect(seen == transfer.data, "ADAPT_FREEZE with H2 opposite to "
                     "its reset value in the first cycle", hex(transfer.data),
                     hex(seen))
        await bench.write(freeze_addr, CONTROL_RESET["ADAPT_FREEZE"])


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets at random cycles, bit-exact after each, access at once."""
    bench = Bench.deferring(dut, "test_reset_mid_traffic", SEED, max_cycles=2400)
    bench.adc_source = lambda cycle: bench.random_adc(-80, 80)
    await bench.start()

    for count in range(RESETS):
        mark = len(bench.log)
        await first_access(bench, count % FIRST_ACCESSES)

        # traffic with non-reset settings so the reset has work to do
        await bench.set_ctrl(loopback=int(count % 2),
                             tx_src=int(bench.rng.integers(0, 3)),
                             tx_precode=1, rx_precode=1,
                             rx_invert=int(bench.rng.integers(0, 2)))
        await bench.set_fir(-2, 19, 3, -1)
        mode = MODE_MLSE if count in (2, 5) else 0
        coef = CoefSet.random(bench.rng, mode=mode, tap_scale=12)
        await bench.commit(replace(coef, h2=int(bench.rng.integers(-512, 512))))
        await bench.run(int(bench.rng.integers(20, 90)))

        valid = [entry.cycle for entry in bench.log[mark:] if entry.rx_valid]
        bench.expect(valid and valid[0] == first_rx_cycle(),
                     "first valid host word after reset", first_rx_cycle(),
                     valid[:1])

        # reset on the cycle after a commit write, before the banks change
        if count == 4:
            bench.post_set(CoefSet(h1=77, h2=-77))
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
    """Bench whose APB master can hold one transfer across a reset.

    The held transfer bypasses the queue, so the register mirror of the
    bench never applies it. It stays on the pins up to cycle held_until after
    the reset, or is dropped when the reset ends if held_until is None.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.held = None
        self.held_cycles = 0
        self.held_until = None
        self.outputs_in_reset = []
        self.outputs_after = []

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
        self.apb_idle = False
        self.drive("i_psel", 1)
        self.drive("i_penable", int(self.held_cycles > 0))
        self.drive("i_pwrite", int(data is not None))
        self.drive("i_paddr", addr)
        self.drive("i_pwdata", data or 0)
        self.drive("i_pstrb", 0xF if data is not None else 0)
        self.drive("i_pprot", 0)
        self.held_cycles += 1

    def apb_outputs(self):
        return tuple(uint(getattr(self.dut, name)) for name in
                     ("o_pready", "o_pslverr", "o_prdata"))

    async def tick(self, adc=None, tx=None, reset=False, first=False):
        await super().tick(adc=adc, tx=tx, reset=reset, first=first)
        if reset:
            self.outputs_in_reset.append(tuple(
                uint(getattr(self.dut, name))
                for name in LOW_IN_RESET + ("o_prdata",)))
        elif self.held is not None and self.outputs_in_reset:
            self.outputs_after.append(self.apb_outputs())
            if self.held_until is None or self.cycle >= self.held_until:
                self.held = None


# The master's behaviour across the reset: setup phase before the reset or in
# its first or last cycle, and the access phase dropped at the end of the
# reset or still presented until it completes in cycle 1.
SETUP_BEFORE, SETUP_FIRST, SETUP_LAST = "before", "first", "last"


@cocotb.test()
async def test_reset_apb_in_flight(dut):
    """Reset in the setup or access phase of a transfer, then cycle 1."""
    bench = HeldBench.deferring(dut, "test_reset_apb_in_flight", SEED + 2,
                                max_cycles=1600)
    bench.adc_source = lambda cycle: bench.random_adc(-80, 80)
    await bench.start()
    regs = bench.regs
    h1_addr = regs.bank("SHADOW", "DFE")
    loopback = regs.put("CTRL", "LOOPBACK", 1)
    loopback = regs.put("CTRL", "TX_SRC", SRC_PRBS31, loopback)
    reset_h1 = RESET_SET.bank_words()[DFE_INDEX]
    id_value = regs.const("ID_VALUE")

    # (address, write data or None, reset value, setup, kept to cycle 1)
    cases = ((h1_addr, 0x155, reset_h1, SETUP_BEFORE, False),
             (regs.addr("CTRL"), loopback, 0, SETUP_BEFORE, False),
             (h1_addr, 0x0AA, reset_h1, SETUP_FIRST, False),
             (regs.addr("CTRL"), loopback, 0, SETUP_FIRST, False),
             (regs.addr("ID"), None, id_value, SETUP_BEFORE, False),
             (h1_addr, 0x01550133, reset_h1, SETUP_BEFORE, True),
             (regs.addr("ID"), None, id_value, SETUP_BEFORE, True),
             (h1_addr, 0x02AA01CC, reset_h1, SETUP_LAST, True),
             (regs.addr("ID"), None, id_value, SETUP_LAST, True))
    logged = []
    for number, (addr, data, reset_value, setup, kept) in enumerate(cases):
        await bench.set_ctrl(tx_src=int(bench.rng.integers(0, 3)),
                             rx_invert=int(bench.rng.integers(0, 2)))
        await bench.run(int(bench.rng.integers(10, 40)))

        kind = "write" if data is not None else "read"
        label = (f"case {number}: {kind} 0x{addr:03x} with its setup phase "
                 f"{setup} the reset"
                 + (", kept to cycle 1" if kept else ""))
        bench.held_cycles = 0
        bench.held_until = 1 if kept else None
        bench.outputs_in_reset = []
        bench.outputs_after = []
        cycles = int(bench.rng.integers(2, 5))
        if setup == SETUP_BEFORE:
            bench.held = (addr, data)
            await bench.step()
            await bench.reset(cycles)
        elif setup == SETUP_FIRST:
            bench.held = (addr, data)
            await bench.reset(cycles)
        else:
            await bench.reset(cycles - 1)
            bench.held = (addr, data)
            await bench.tick(tx=bench.random_host(), reset=True)
        if not kept:
            bench.held = None

        # gated outputs from the first reset cycle, o_prdata from the second
        for index, name in enumerate(LOW_IN_RESET):
            seen = [outputs[index] for outputs in bench.outputs_in_reset]
            bench.note(not any(seen), f"{label}: {name} in the cycles with "
                       f"i_rst_n low, from the first", 0, seen)
        seen = [outputs[-1] for outputs in bench.outputs_in_reset[1:]]
        bench.note(not any(seen), f"{label}: o_prdata in the cycles with "
                   f"i_rst_n low, from the second", 0,
                   [hex(value) for value in seen])

        if kept:
            # cycle 0 waits, cycle 1 completes: an error for an access phase
            # presented in reset, a normal transfer for a setup in its last
            # cycle
            while bench.held is not None:
                await bench.step()
            normal = setup == SETUP_LAST
            wanted = [(0, 0, 0),
                      (1, 0, id_value if data is None else 0) if normal
                      else (1, 1, 0)]
            bench.note(bench.outputs_after == wanted,
                       f"{label}: (o_pready, o_pslverr, o_prdata) in cycles "
                       f"0 and 1", wanted, bench.outputs_after)
            if normal and data is not None:
                reset_value = data

        # the register read back in the first cycle free for a transfer
        transfer = await bench.wait(bench.post(addr))
        first = 3 if kept else 1
        bench.note(transfer.access_cycle == first, f"{label}: access phase "
                   "of the next transfer after the reset", f"cycle {first}",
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
