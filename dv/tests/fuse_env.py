# =============================================================================
# fuse_env.py : eFuse port monitor, array access and fuse checks
# =============================================================================

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint

import hmb_env
from hmb_env import ERR_FUSE, REG
from hmb_model import fuse as fuse_model
from hmb_model.fuse import COLUMN, ROW, Record, RepairWord

FUSE_STATUS = 0x1E0
COUNT_MASK = 0x7FF

# FUSE_PROG timing (interface 12.4)
PULSE_CYCLES = 16
PULSE_GAP = 1
FIRST_PULSE_LATENCY = 11


def first_pulse_max(collars):
    """Latest cycle of the first pulse, counted from the CMD write."""
    return collars + FIRST_PULSE_LATENCY


def pulses_end_max(collars, count):
    """Latest cycle after the CMD write in which the count-th pulse has ended,
    when every pulse belongs to the first record."""
    return first_pulse_max(collars) + count * PULSE_CYCLES + (count - 1) * PULSE_GAP


def pulse_timing_errors(pulses, t0, collars):
    """The first pulse against its latest cycle, and one low cycle before
    each further pulse of the same record."""
    errors = []
    if pulses and pulses[0].start - t0 > first_pulse_max(collars):
        errors.append("first pulse %d cycles after the CMD write, at most %d" % (
            pulses[0].start - t0, first_pulse_max(collars)))
    for before, pulse in zip(pulses, pulses[1:]):
        gap = pulse.start - before.start - before.length
        if pulse.index == before.index and gap != PULSE_GAP:
            errors.append("record %d bit %d after %d low cycles, expected %d" % (
                pulse.index, pulse.bit, gap, PULSE_GAP))
    return errors[:4]


class Pulse:
    __slots__ = ("start", "index", "bit", "length")

    def __init__(self, start, index, bit):
        self.start = start
        self.index = index
        self.bit = bit
        self.length = 0

    def __repr__(self):
        return "pulse(%d.%d, %d cycles @%d)" % (self.index, self.bit, self.length, self.start)


class FuseEnv:
    """eFuse macro side of the testbench: monitor, preload, backdoor read."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.records = fuse_model.records_of(env.build)
        self.senses = []
        self.reads = []
        self.pulses = []
        self.done_edges = []
        self.port_active = []
        self.prog_in_reset = []
        self.releases = []
        self._open = None
        cocotb.start_soon(self._monitor())

    # -------------------------------------------------------------------------
    # Monitor
    # -------------------------------------------------------------------------
    async def _monitor(self):
        dut = self.dut
        done = int(dut.repair_done.value)
        in_reset = True
        while True:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            reset = not int(dut.rst_n.value)
            if in_reset and not reset:
                self.releases.append(cycle)
            in_reset = reset
            if reset and int(dut.efuse_prog.value):
                self.prog_in_reset.append(cycle)
            prog = int(dut.efuse_prog.value)
            addr = int(dut.efuse_addr.value)
            bit = int(dut.efuse_bit.value)
            if int(dut.efuse_sense.value):
                self.senses.append((cycle, addr))
            if int(dut.efuse_rvalid.value):
                self.reads.append((cycle, int(dut.efuse_rdata.value)))
            if prog or int(dut.efuse_sense.value) or addr or bit:
                self.port_active.append(cycle)
            pulse = self._open
            if pulse is not None and (not prog or pulse.index != addr or pulse.bit != bit):
                self._open = None
                pulse = None
            if prog:
                if pulse is None:
                    pulse = Pulse(cycle, addr, bit)
                    self._open = pulse
                    self.pulses.append(pulse)
                pulse.length += 1
            now = int(dut.repair_done.value)
            if now != done:
                self.done_edges.append((cycle, now))
                done = now

    def mark(self):
        """Positions of the monitor lists, for pulses_since and friends."""
        return (len(self.senses), len(self.reads), len(self.pulses), len(self.done_edges))

    def pulses_since(self, mark):
        return self.pulses[mark[2]:]

    def reads_since(self, mark):
        return self.reads[mark[1]:]

    def senses_since(self, mark):
        return self.senses[mark[0]:]

    def done_falls_since(self, mark):
        return [cycle for cycle, value in self.done_edges[mark[3]:] if not value]

    def last_rise(self):
        rises = [cycle for cycle, value in self.done_edges if value]
        return rises[-1] if rises else None

    # -------------------------------------------------------------------------
    # Array access
    # -------------------------------------------------------------------------
    async def preload(self, items, stuck=False):
        """Write record words (index -> word) straight into the array, or
        stuck-at-0 masks when stuck is set."""
        dut = self.dut
        for index, word in sorted(items.items()):
            await RisingEdge(dut.clk)
            dut.efuse_preload_we.value = 1
            dut.efuse_preload_stuck.value = int(stuck)
            dut.efuse_preload_addr.value = index
            dut.efuse_preload_data.value = word
        await RisingEdge(dut.clk)
        dut.efuse_preload_we.value = 0
        dut.efuse_preload_stuck.value = 0

    async def clear_array(self):
        await self.preload({i: 0 for i in range(self.records)})
        await self.preload({i: 0 for i in range(self.records)}, stuck=True)

    async def peek(self, index):
        self.dut.efuse_peek_addr.value = index
        await Timer(10, unit="ps")
        return int(self.dut.efuse_peek_data.value)

    async def array(self):
        """The whole array as a dict of its non-blank records."""
        result = {}
        for index in range(self.records):
            word = await self.peek(index)
            if word:
                result[index] = word
        return result

    # -------------------------------------------------------------------------
    # Reset with fuses
    # -------------------------------------------------------------------------
    async def reset_with(self, items=None, stuck=None, cycles=8, first_addr=REG["STATUS"]):
        """Hold rst_n low, preload the array, then release with an APB access
        in the first cycle after reset."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.rst_n.value = 0
        if items:
            await self.preload(items)
        if stuck:
            await self.preload(stuck, stuck=True)
        await self.env.reset(cycles, first_addr=first_addr)

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    async def status(self):
        word = await self.env.read(FUSE_STATUS)
        return word & COUNT_MASK, (word >> 16) & COUNT_MASK

    async def file(self, collars=None):
        result = {}
        for cid in (range(self.env.nc) if collars is None else collars):
            _, fields, flags = await self.env.rrf_read(cid)
            result[cid] = RepairWord.from_registers(fields, flags)
        return result

    async def write_word(self, cid, word):
        await self.env.rrf_write(cid, word.fields, word.flags)

    async def command(self, opcode, limit=200000):
        """Run a command to its end; returns (cycles, monitor mark at start)."""
        mark = self.mark()
        t0 = await self.env.command(opcode)
        await self.env.wait_idle(limit=limit, poll=8)
        return self.env.cycle - t0, mark


# =============================================================================
# Records
# =============================================================================
def record(cid, kind, index, addr):
    return fuse_model.encode(Record(collar=cid, kind=kind, index=index, addr=addr))


def fresh_word(rows=(), cols=(), fused_rows=(), fused_cols=()):
    """File word with fresh valid spares and, optionally, fused ones."""
    word = RepairWord()
    for slot, addr in rows:
        word.spares[slot] = fuse_model.Spare(valid=True, fresh=True, addr=addr)
    for slot, addr in cols:
        word.spares[4 + slot] = fuse_model.Spare(valid=True, fresh=True, addr=addr)
    for slot, addr in fused_rows:
        word.spares[slot] = fuse_model.Spare(valid=True, fused=True, addr=addr)
    for slot, addr in fused_cols:
        word.spares[4 + slot] = fuse_model.Spare(valid=True, fused=True, addr=addr)
    return word


def random_records(descs, count, rng, first=0):
    """Valid records for random collars and spares."""
    items = {}
    for index in range(first, first + count):
        cid = rng.randrange(len(descs))
        desc = descs[cid]
        kinds = ([ROW] if desc.spare_rows else []) + ([COLUMN] if desc.spare_cols else [])
        kind = rng.choice(kinds)
        if kind == ROW:
            items[index] = record(cid, ROW, rng.randrange(desc.spare_rows),
                                  rng.randrange(desc.rows))
        else:
            items[index] = record(cid, COLUMN, rng.randrange(desc.spare_cols),
                                  rng.randrange(desc.width))
    return items


# =============================================================================
# Checks
# =============================================================================
def program_errors(result, pulses, senses):
    """Pulses against the model's program order, each exactly 16 cycles, and a
    sense of every record after its last pulse."""
    errors = []
    want = result.pulses
    have = [(p.index, p.bit) for p in pulses]
    if have != want:
        errors.append("pulses %s, model %s" % (_pulse_text(have), _pulse_text(want)))
    for pulse in pulses:
        if pulse.length != PULSE_CYCLES:
            errors.append("record %d bit %d pulsed for %d cycles, expected %d" % (
                pulse.index, pulse.bit, pulse.length, PULSE_CYCLES))
    for number, (index, _) in enumerate(result.written):
        mine = [p for p in pulses if p.index == index]
        if not mine:
            continue
        end = mine[-1].start + mine[-1].length
        later = [p.start for p in pulses if p.start > end and p.index != index]
        limit = later[0] if later else None
        verified = [c for c, a in senses if a == index and c >= end and
                    (limit is None or c < limit)]
        if not verified:
            errors.append("record %d not sensed between its last pulse and the next record"
                          % index)
    return errors[:8]


def _pulse_text(pairs):
    return " ".join("%d.%d" % pair for pair in pairs[:40]) + (" ..." if len(pairs) > 40 else "")


def file_errors(got, want, label=""):
    errors = []
    for cid in sorted(want):
        if got[cid] != want[cid]:
            errors.append("%scollar %d word %s flags %#x, model %s flags %#x" % (
                label, cid, _fields_text(got[cid]), got[cid].flags,
                _fields_text(want[cid]), want[cid].flags))
    return errors


def _fields_text(word):
    return "[" + " ".join("%04x" % f for f in word.fields) + "]"


def expected_repair(desc, word):
    """The repair a collar applies after loading the image of a file word."""
    return fuse_model.image_repair(desc, fuse_model.chain_image(desc, word))


async def check_port_remap(env, cid, repair, writes=6, rng=None):
    """Functional accesses show the repair at the SRAM port: the spare row of
    the highest matching index on every row tried, and every used spare IO
    written with its IO's data."""
    desc = env.descs[cid]
    rng = rng or random.Random(cid)
    rows = set(range(desc.rows)) if desc.rows <= 64 else \
        set(rng.sample(range(desc.rows), 24))
    rows |= {row for row in repair.rows.values() if row < desc.rows}
    env.clear_ops()
    env.monitor_on = True
    for row in sorted(rows):
        await env.func_access(cid, False, desc.address(row, rng.randrange(desc.mux)))
    datas = []
    for _ in range(writes):
        row = rng.choice(sorted(rows))
        data = rng.getrandbits(desc.width)
        datas.append(data)
        await env.func_access(cid, True, desc.address(row, 0), data)
    env.monitor_on = False
    ops = env.ops[cid]
    env.clear_ops()
    errors = []
    if len(ops) != len(rows) + writes:
        return ["collar %d: %d port accesses for %d functional accesses" % (
            cid, len(ops), len(rows) + writes)]
    pairs = hmb_env.col_spares(repair, desc.width)
    for op in ops:
        row = op.addr >> desc.mux_log2
        spare = hmb_env.row_spare(repair, row)
        if bool(op.spare_en) != (spare is not None) or \
                (spare is not None and op.spare_row != spare):
            errors.append("collar %d row %d: port spare row %s, expected %s" % (
                cid, row, op.spare_row if op.spare_en else "none",
                "none" if spare is None else spare))
    for op, data in zip(ops[len(rows):], datas):
        for j in range(4):
            ios = [io for io, s in pairs if s == j]
            bit = (op.wdata >> (env.dw + j)) & 1
            mask = (op.wmask >> (env.dw + j)) & 1
            want = (data >> ios[0]) & 1 if ios else 0
            if bit != want or mask != int(bool(ios)):
                errors.append("collar %d spare IO %d: data %d mask %d, expected %d %d" % (
                    cid, j, bit, mask, want, int(bool(ios))))
                break
    return errors[:6]


async def check_loaded(env, fuse, array, collars=None, label="", words=None):
    """File, FUSE_STATUS, ERROR.FUSE, the repair registers of every collar and
    the remap of collars after a sense of array, all against the model. words
    is the file before the sense, None after a clk reset. Returns the model's
    sense result and a list of errors."""
    model = fuse_model.sense(array, env.descs, words=words, records=fuse.records)
    errors = []
    got = await fuse.file()
    errors += file_errors(got, model.words, label)
    errors += await hmb_env.image_errors(env, model.words, label, words=got)
    nxt, bad = await fuse.status()
    if (nxt, bad) != (model.next, model.bad):
        errors.append("%sFUSE_STATUS NEXT %d BAD %d, model %d %d" % (
            label, nxt, bad, model.next, model.bad))
    error = await env.read(REG["ERROR"])
    if bool(error & ERR_FUSE) != bool(model.bad):
        errors.append("%sERROR.FUSE %d with %d bad records" % (
            label, bool(error & ERR_FUSE), model.bad))
    if not int(env.dut.repair_done.value):
        errors.append("%srepair_done low" % label)
    for cid in (collars if collars is not None else range(env.nc)):
        repair = expected_repair(env.descs[cid], model.words[cid])
        errors += ["%s%s" % (label, e) for e in await check_port_remap(env, cid, repair)]
    return model, errors


# =============================================================================
# Cover points
# =============================================================================
FUSE_EVENTS = ["sense_power_on", "sense_command", "merge_replace", "bad_check",
               "bad_marker", "bad_collar", "bad_index", "bad_address",
               "record_after_blank",
               "prog_append", "prog_nothing", "prog_full", "prog_fills_array",
               "verify_mismatch", "abort_prog", "abort_sense", "busy_refused",
               "reset_sense", "reset_merge", "reset_prog", "reprogram_after_bad",
               "field_new_row", "field_on_fused_row", "three_rounds",
               "option_absent"]


@CoverPoint("fuse.event.kind", xf=lambda kind: kind, bins=FUSE_EVENTS)
def cover_event(kind):
    pass


@CoverPoint("fuse.record.class", xf=lambda cls, kind: cls, bins=["valid", "bad"])
@CoverPoint("fuse.record.kind", xf=lambda cls, kind: kind, bins=[ROW, COLUMN])
def cover_record(cls, kind):
    pass


@CoverPoint("fuse.status.bad", xf=lambda bad: min(bad, 3), bins=[0, 1, 2, 3])
def cover_bad(bad):
    pass


def cover_array(array, descs):
    for word in array.values():
        kind = fuse_model.classify(word, descs)
        if kind != "blank":
            cover_record(kind, fuse_model.decode(word).kind)
