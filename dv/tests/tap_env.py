# =============================================================================
# tap_env.py : JTAG driver, TAP monitor and register access over the TAP
# =============================================================================

import logging

import cocotb
from cocotb.triggers import Event, FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

import hmb_env

IDCODE = 0x1484D001
IR_CAPTURE = 0x5
IR_IDCODE = 0x1
IR_REG_ACCESS = 0x4
IR_BYPASS = 0xF
IR_W = 4
REG_DR_W = 46
MASK32 = 0xFFFFFFFF

# IEEE 1149.1 controller: next state for tms 0 and tms 1
NEXT_STATE = {
    "TEST_LOGIC_RESET": ("RUN_TEST_IDLE", "TEST_LOGIC_RESET"),
    "RUN_TEST_IDLE": ("RUN_TEST_IDLE", "SELECT_DR"),
    "SELECT_DR": ("CAPTURE_DR", "SELECT_IR"),
    "CAPTURE_DR": ("SHIFT_DR", "EXIT1_DR"),
    "SHIFT_DR": ("SHIFT_DR", "EXIT1_DR"),
    "EXIT1_DR": ("PAUSE_DR", "UPDATE_DR"),
    "PAUSE_DR": ("PAUSE_DR", "EXIT2_DR"),
    "EXIT2_DR": ("SHIFT_DR", "UPDATE_DR"),
    "UPDATE_DR": ("RUN_TEST_IDLE", "SELECT_DR"),
    "SELECT_IR": ("CAPTURE_IR", "TEST_LOGIC_RESET"),
    "CAPTURE_IR": ("SHIFT_IR", "EXIT1_IR"),
    "SHIFT_IR": ("SHIFT_IR", "EXIT1_IR"),
    "EXIT1_IR": ("PAUSE_IR", "UPDATE_IR"),
    "PAUSE_IR": ("PAUSE_IR", "EXIT2_IR"),
    "EXIT2_IR": ("SHIFT_IR", "UPDATE_IR"),
    "UPDATE_IR": ("RUN_TEST_IDLE", "SELECT_DR"),
}
STATES = list(NEXT_STATE)
SHIFT_STATES = ("SHIFT_DR", "SHIFT_IR")

# rising tck edges after trst_n rises that leave the controller in
# Test-Logic-Reset whatever tms is
TRST_EDGES = 2


class Capture:
    """Captured REG_ACCESS register."""

    def __init__(self, raw):
        self.raw = raw
        self.data = raw & MASK32
        self.ready = (raw >> 32) & 1
        self.error = (raw >> 33) & 1
        self.upper = raw >> 34

    def __repr__(self):
        return "capture(data %#x ready %d error %d upper %#x)" % (
            self.data, self.ready, self.error, self.upper)


def reg_word(addr=0, data=0, write=False, start=False):
    return (data & MASK32) | (addr & 0xFFF) << 32 | int(write) << 44 | int(start) << 45


class _HighPin:
    """A pin handle on which every write drives 1."""

    def __init__(self, handle):
        self._handle = handle

    @property
    def value(self):
        return self._handle.value

    @value.setter
    def value(self, _):
        self._handle.value = 1


class TrstHeldHigh:
    """The testbench top with trst_n held high, so that Env.start powers on
    without the TAP reset. Every other name is the top's own."""

    def __init__(self, dut):
        self._dut = dut
        self.trst_n = _HighPin(dut.trst_n)

    def __getattr__(self, name):
        return getattr(self._dut, name)

    def __dir__(self):
        return dir(self._dut)


class Tap:
    """cocotbext-jtag driver for whole scans, plus single tck steps on the
    driver's gated clock for walks the driver cannot make (stops inside a
    scan, resets in a given state)."""

    def __init__(self, dut, period_ns=20, idle=6, absent=False):
        self.dut = dut
        self.absent = absent
        self.period = period_ns
        self.quarter = period_ns / 4
        self.idle = idle
        self.state = "TEST_LOGIC_RESET"
        self.states_seen = set()
        self.violations = []
        self.edges = 0
        self.tdo_low = None
        self.hold = TRST_EDGES
        self.on_exit1 = Event()
        self.driver = None

    async def start(self, offset_ps=250):
        """Start the driver's clock off the clk edges and the monitor."""
        await Timer(offset_ps, unit="ps")
        bus = JTAGBus(self.dut)
        self.driver = JTAGDriver(bus, period=self.period, unit="ns", logging_enabled=False)
        self.driver.log.setLevel(logging.WARNING)
        device = JTAGDevice(name="hmb", idcode=IDCODE, ir_len=IR_W)
        device.add_jtag_reg("IDCODE", 32, IR_IDCODE)
        device.add_jtag_reg("REG_ACCESS", REG_DR_W, IR_REG_ACCESS)
        device.idle_delay = self.idle
        self.device = device
        self.driver.add_device(device)
        self.dut.tdi.value = 0
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._watch_trst())
        return self

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------
    def _violation(self, text):
        if len(self.violations) < 20:
            self.violations.append("%s (state %s, tck edge %d)" % (text, self.state, self.edges))

    async def _watch_trst(self):
        while True:
            await FallingEdge(self.dut.trst_n)
            self.tdo_low = None
            self.hold = TRST_EDGES
            self.state = "TEST_LOGIC_RESET"
            self.states_seen.add(self.state)
            await Timer(1, unit="ns")
            if int(self.dut.tdo_en.value):
                self._violation("tdo_en high with trst_n low")

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.tck)
            self.edges += 1
            if not int(dut.trst_n.value):
                self.state = "TEST_LOGIC_RESET"
            elif self.hold:
                self.hold -= 1
            else:
                self.state = NEXT_STATE[self.state][int(dut.tms.value)]
            self.states_seen.add(self.state)
            cover_state(self.state)
            if self.state == "EXIT1_DR":
                self.on_exit1.set()
            await Timer(self.quarter, unit="ns")
            if self.tdo_low is not None and int(dut.tdo.value) != self.tdo_low:
                self._violation("tdo changed away from a falling tck edge")
            await FallingEdge(dut.tck)
            await Timer(self.quarter, unit="ns")
            self.tdo_low = int(dut.tdo.value)
            tdo_low = self.tdo_low
            shifting = self.state in SHIFT_STATES and int(dut.trst_n.value)
            if self.absent:
                if tdo_low or int(dut.tdo_en.value):
                    self._violation("tdo %d tdo_en %d without a TAP" % (
                        tdo_low, int(dut.tdo_en.value)))
            elif bool(int(dut.tdo_en.value)) != bool(shifting):
                self._violation("tdo_en %d" % int(dut.tdo_en.value))

    # -------------------------------------------------------------------------
    # Single steps
    # -------------------------------------------------------------------------
    async def step(self, tms, tdi=0):
        """One tck cycle; returns tdo sampled in the high phase."""
        self.dut.tms.value = tms
        self.dut.tdi.value = tdi
        self.driver.clock_gated = True
        await RisingEdge(self.dut.tck)
        await Timer(self.quarter, unit="ns")
        tdo = int(self.dut.tdo.value)
        await FallingEdge(self.dut.tck)
        self.driver.clock_gated = False
        return tdo

    async def walk(self, moves):
        for tms in moves:
            await self.step(tms)

    def resync(self):
        """Hand the controller state back to the driver after single steps."""
        tx = self.driver.tx_fsm
        tx.reset_state()
        tx.state = self.state if self.state in ("RUN_TEST_IDLE", "TEST_LOGIC_RESET") \
            else tx.state
        self.driver.rx_fsm.state = self.state

    async def to_reset(self):
        await self.walk([1] * 5)
        self.resync()

    async def reset_by_tms(self):
        """Five tck cycles with tms high from an unknown controller state.
        The monitor follows the controller only from Test-Logic-Reset on, so
        what it saw before is dropped."""
        await self.walk([1] * 5)
        await Timer(self.period, unit="ns")
        self.hold = 0
        self.state = "TEST_LOGIC_RESET"
        self.violations.clear()
        self.resync()

    async def to_idle(self):
        await self.walk([1] * 5 + [0])
        self.resync()

    async def random_walk(self, rng, steps):
        """Random tms with tdi low, so that no update loads REG_ACCESS or
        starts an access."""
        for _ in range(steps):
            await self.step(rng.randrange(2), 0)

    async def scan_bits(self, bits, ir=False):
        """From Run-Test/Idle or Test-Logic-Reset: shift bits (LSB first)
        through IR or DR and stop in Run-Test/Idle; returns the bits seen on
        tdo."""
        if self.state == "TEST_LOGIC_RESET":
            await self.walk([0] * (TRST_EDGES + 1))
        assert self.state == "RUN_TEST_IDLE", "scan from %s" % self.state
        await self.walk([1, 1, 0, 0] if ir else [1, 0, 0])
        out = []
        for index, bit in enumerate(bits):
            out.append(await self.step(int(index == len(bits) - 1), bit))
        await self.walk([1, 0])
        self.resync()
        return out

    async def trst(self, hold_ns=40):
        """trst_n pulse with tck stopped."""
        self.driver.clock_gated = False
        await Timer(hold_ns, unit="ns")
        self.dut.trst_n.value = 0
        await Timer(hold_ns, unit="ns")
        self.dut.trst_n.value = 1
        self.state = "TEST_LOGIC_RESET"
        self.driver.tx_fsm.reset_state()
        self.driver.rx_fsm.reset_state()

    # -------------------------------------------------------------------------
    # Scans through the driver
    # -------------------------------------------------------------------------
    async def ir(self, code):
        """Shift an instruction; returns the captured IR value."""
        bits = [(code >> i) & 1 for i in range(IR_W)]
        out = await self.scan_bits(bits, ir=True)
        self.driver.tx_fsm.ir_val_prev = code
        return sum(bit << i for i, bit in enumerate(out))

    async def dr(self, width):
        """DR scan of the current instruction through the driver, tdi low."""
        return await self.driver.shift_dr(width)

    async def idcode(self):
        return await self.driver.read(IR_IDCODE)

    async def scan_reg(self, addr=0, data=0, write=False, start=False):
        await self.driver.write(IR_REG_ACCESS, reg_word(addr, data, write, start))
        return Capture(self.driver.ret_val)

    async def access(self, addr, data=0, write=False, polls=40):
        """One register access over REG_ACCESS; returns the capture with READY."""
        await self.scan_reg(addr, data, write, start=True)
        cover_access("write" if write else "read")
        for _ in range(polls):
            capture = await self.scan_reg()
            if capture.ready:
                if capture.error:
                    cover_access("refused")
                return capture
        raise AssertionError("REG_ACCESS to %#x not ready after %d scans" % (addr, polls))

    async def read(self, addr):
        capture = await self.access(addr)
        assert not capture.error, "TAP read of %#x refused" % addr
        return capture.data

    async def write(self, addr, data):
        capture = await self.access(addr, data, write=True)
        assert not capture.error, "TAP write of %#x refused" % addr
        assert capture.data == 0, "TAP write captured data %#x" % capture.data


# =============================================================================
# Access results
# =============================================================================
async def tap_result(tap, scans=20):
    """The capture of the last TAP access once READY is set."""
    for _ in range(scans):
        capture = await tap.scan_reg()
        if capture.ready:
            return capture
    raise AssertionError("TAP access not complete after %d scans" % scans)


def monotone(outcomes, first, last):
    """Outcomes switch at most once, from first to last."""
    switched = False
    for value in outcomes:
        if value == last:
            switched = True
        elif value != first or switched:
            return False
    return True


# =============================================================================
# APB pins driven directly, for cycle-exact timing
# =============================================================================
async def apb_pin_write(env, addr, data, limit=64):
    """APB write with the setup phase in the current cycle; returns
    (cycle of completion, pslverr)."""
    _, error, _, cycle = await hmb_env.pin_transfer(env, addr, True, data, limit)
    return cycle, error


async def release_reset(env, first_addr):
    """Release rst_n and read first_addr with the setup phase in the first
    cycle after reset; returns the read data."""
    value, _ = await env.release(first_addr)
    return value


# =============================================================================
# Cover points
# =============================================================================
@CoverPoint("tap.state", xf=lambda state: state, bins=STATES)
def cover_state(state):
    pass


@CoverPoint("tap.instruction", xf=lambda name: name,
            bins=["IDCODE", "REG_ACCESS", "BYPASS", "other"])
def cover_instruction(name):
    pass


@CoverPoint("tap.access", xf=lambda kind: kind, bins=["read", "write", "refused"])
def cover_access(kind):
    pass


@CoverPoint("tap.event", xf=lambda kind: kind,
            bins=["trst_stopped", "trst_shift_dr", "trst_access", "rst_access",
                  "rst_then_access", "tck_fast", "tck_slow", "same_register",
                  "same_cmd", "flog_dump", "full_test", "option_absent",
                  "trst_mid_march"])
def cover_event(kind):
    pass

