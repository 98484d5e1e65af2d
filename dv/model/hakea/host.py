"""Request-level model of the register block, queue and result ring."""

from dataclasses import dataclass, field

from . import request
from .params import PRODUCTION, RECORD_BYTES, ROW_ALIGN

REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_IRQ_STATUS = 0x00C
REG_IRQ_ENABLE = 0x010
REG_REQ_ADDR = 0x014
REG_REQ_PUSH = 0x018
REG_REQ_TAG = 0x01C
REG_PUSH_ERR = 0x020
REG_RING_BASE = 0x024
REG_RING_LOG = 0x028
REG_RING_WR = 0x02C
REG_RING_RD = 0x030
REG_TAB_ADDR = 0x034
REG_TAB_DATA = 0x038

ID_VALUE = 0x484B0100

PUSH_FULL = 1
PUSH_MISALIGNED = 2
PUSH_UNSTAGED = 4
PUSH_DISABLED = 8

IRQ_DONE = 1 << 0
IRQ_PUSH_ERR = 1 << 1
IRQ_WRITE_ERR = 1 << 2
IRQ_REQ_FLAGGED = 1 << 3

NO_ERROR_BEAT = 0xFF


class ScriptError(Exception):
    """A script whose outcome the specification leaves open."""


@dataclass
class HostModel:
    # Cycles are not modelled. Where an outcome depends on timing (a full
    # queue, the records already written) the script carries a wait that the
    # testbench performs, and the model takes its condition as given.
    params: object = PRODUCTION
    ops: list = field(default_factory=list)          # script lines
    records: list = field(default_factory=list)      # (n, address, RequestResult, description)
    rows: list = field(default_factory=list)         # row store, index -> row words
    cal_tables: list = field(default_factory=list)
    steer_tables: list = field(default_factory=list)

    cache: dict = field(default_factory=dict)       # request_key -> RequestResult
    collect: dict = None                             # first pass: request_key -> RequestInput

    def __post_init__(self):
        self.steer = None
        self.memory = {}
        self._reset_state()

    def _reset_state(self):
        self.queue_en = False
        self.staged = False
        self.req_addr = 0
        self.tag = 0
        self.push_err = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.ring_base = 0
        self.ring_log = 0
        self.ring_rd = 0
        self.issued = 0            # records issued since reset (n)
        self.completed = 0         # records whose write response arrived
        self.cal = request.identity_cal(self.params)
        self.tab_addr = 0
        self.tab_sel = 0
        self.queued = 0            # requests known to be queued, "space", or None
        self.write_errors = set()
        self.record_offset = len(self.records)

    # SCRIPT PRIMITIVES

    def _emit(self, line):
        self.ops.append(line)

    def outstanding(self):
        """Requests pushed whose write response has not been waited for."""
        return self.issued - self.completed

    def write(self, offset, data, comment=None):
        """APB write; returns the expected PSLVERR."""
        err = self._apply_write(offset, data)
        self._emit("W %03x %08x %d%s" % (offset, data, err, _comment(comment)))
        return err

    def read(self, offset, comment=None):
        value, mask, err = self._apply_read(offset)
        self._emit("R %03x %08x %08x %d%s" % (offset, value, mask, err, _comment(comment)))
        return value

    def comment(self, text):
        self._emit("# " + text)

    def reset(self):
        """Reset the block and the AXI subordinate; only while idle."""
        if self.outstanding():
            raise ScriptError("reset with requests outstanding leaves the records open")
        self._emit("RST")
        self._reset_state()

    def wait_records(self, count):
        """Testbench waits until ``count`` records have their write response."""
        if count > self.issued:
            raise ScriptError("waiting for a record that was never pushed")
        if count and ((count - 1 - self.ring_rd) & 0xFFFF) >= (1 << self.ring_log):
            raise ScriptError("waiting for a record that the full ring holds back")
        self._emit("WAITREC %d" % count)
        for n in range(self.completed, count):
            self.irq_status |= IRQ_DONE
            if self.records[self.record_offset + n][2].flags:
                self.irq_status |= IRQ_REQ_FLAGGED
            if n in self.write_errors:
                self.irq_status |= IRQ_WRITE_ERR
        self.completed = max(self.completed, count)
        if self.completed == self.issued:
            self.queued = 0

    def wait_space(self):
        """Testbench polls STATUS until fewer than HK_QUEUE_DEPTH requests are queued."""
        self._emit("SPACE")
        self.queued = "space"

    def wait_queued(self, count):
        """Testbench polls STATUS until exactly ``count`` requests are queued."""
        self._emit("WAITQ %d" % count)
        self.queued = count

    def place_row(self, address, row_index, error_beat=NO_ERROR_BEAT):
        """Put a row into the testbench memory, with an optional SLVERR beat."""
        if address % ROW_ALIGN:
            raise ScriptError("rows are placed at aligned addresses")
        self.memory[address] = (row_index, error_beat)
        self._emit("M %08x %d %02x" % (address, row_index, error_beat & 0xFF))

    def write_error(self, record_index):
        """The write response of record ``record_index`` (since reset) is SLVERR."""
        self._emit("BERR %d" % record_index)
        self.write_errors.add(record_index)

    def load_table(self, sel, table_index):
        """Write a whole table through TAB_ADDR and TAB_DATA."""
        if self.outstanding():
            raise ScriptError("table load while requests are outstanding")
        table = self.cal_tables[table_index] if sel == 0 else self.steer_tables[table_index]
        self._emit("T %d %d" % (sel, table_index))
        if sel == 0:
            self.cal = list(table)
        else:
            self.steer = list(table)
        self.tab_sel = sel
        self.tab_addr = len(table)

    # REGISTER SEMANTICS

    def _busy(self):
        return self.outstanding() > 0

    def _table_len(self, sel):
        return self.params.row_len if sel == 0 else self.params.steer_words

    def _apply_write(self, offset, data):
        if offset == REG_CTRL:
            self.queue_en = bool(data & 1)
            return 0
        if offset == REG_IRQ_STATUS:
            self.irq_status &= ~data & 0x3FF
            return 0
        if offset == REG_IRQ_ENABLE:
            self.irq_enable = data & 0x3FF
            return 0
        if offset == REG_REQ_ADDR:
            self.req_addr = data
            self.staged = True
            return 0
        if offset == REG_REQ_PUSH:
            return self._push(data)
        if offset == REG_RING_BASE:
            if self._busy():
                return 1
            self.ring_base = data & 0xFFFFFFE0
            return 0
        if offset == REG_RING_LOG:
            if self._busy():
                return 1
            self.ring_log = data & 0xF
            return 0
        if offset == REG_RING_RD:
            self.ring_rd = data & 0xFFFF
            return 0
        if offset == REG_TAB_ADDR:
            self.tab_addr = data & 0xFFF
            self.tab_sel = (data >> 16) & 1
            return 0
        if offset == REG_TAB_DATA:
            if self._busy() or self.tab_addr >= self._table_len(self.tab_sel):
                return 1
            if self.tab_sel == 0:
                self.cal[self.tab_addr] = data
            else:
                if self.steer is None:
                    self.steer = [None] * self.params.steer_words
                self.steer[self.tab_addr] = data
            self.tab_addr += 1
            return 0
        if offset in (REG_ID, REG_STATUS, REG_REQ_TAG, REG_PUSH_ERR, REG_RING_WR):
            return 1
        if 0x040 <= offset <= 0x06C:
            raise ScriptError("corrector registers belong to the corrector scripts")
        return 1

    def _push(self, data):
        causes = 0
        if self.queued is None:
            raise ScriptError("push with an unknown queue level")
        if self.queued != "space" and self.queued == self.params.queue_depth:
            causes |= PUSH_FULL
        if self.staged and self.req_addr % ROW_ALIGN:
            causes |= PUSH_MISALIGNED
        if not self.staged:
            causes |= PUSH_UNSTAGED
        if not self.queue_en:
            causes |= PUSH_DISABLED
        if causes:
            self.push_err = causes
            self.irq_status |= IRQ_PUSH_ERR
            return 1
        if self.req_addr not in self.memory:
            raise ScriptError("push of an address without a row")
        row_index, error_beat = self.memory[self.req_addr]
        if self.steer is None or None in self.steer:
            raise ScriptError("push before the steering table is loaded")
        inp = request.RequestInput(row=self.rows[row_index], cal=list(self.cal), steer=list(self.steer),
                                   lam=(data >> 16) & 0xFFFF, cell=data & 0xFFFF,
                                   tag=self.tag,
                                   read_error=error_beat != NO_ERROR_BEAT)
        result = self.evaluate(inp)
        address = self.ring_base + RECORD_BYTES * (self.issued % (1 << self.ring_log))
        self.records.append((self.issued, address & 0xFFFFFFFF, result,
                             "row %d" % row_index))
        self.issued += 1
        self.tag = (self.tag + 1) & 0xFFFF
        self.staged = False
        self.queued = None
        return 0

    def _apply_read(self, offset):
        full = 0xFFFFFFFF
        if offset == REG_ID:
            return ID_VALUE, full, 0
        if offset == REG_CTRL:
            return int(self.queue_en), full, 0
        if offset == REG_STATUS:
            if self._busy():
                raise ScriptError("STATUS is only checked while idle")
            return (int(self.staged) << 16), full, 0
        if offset == REG_IRQ_STATUS:
            if self._busy():
                raise ScriptError("IRQ_STATUS is only checked while idle")
            return self.irq_status, 0x00F, 0
        if offset == REG_IRQ_ENABLE:
            return self.irq_enable, full, 0
        if offset == REG_REQ_ADDR:
            return self.req_addr, full, 0
        if offset == REG_REQ_PUSH:
            return 0, full, 0
        if offset == REG_REQ_TAG:
            return self.tag, full, 0
        if offset == REG_PUSH_ERR:
            return self.push_err, full, 0
        if offset == REG_RING_BASE:
            return self.ring_base, full, 0
        if offset == REG_RING_LOG:
            return self.ring_log, full, 0
        if offset == REG_RING_WR:
            if self._busy():
                raise ScriptError("RING_WR is only checked while idle")
            return self.completed & 0xFFFF, full, 0
        if offset == REG_RING_RD:
            return self.ring_rd, full, 0
        if offset == REG_TAB_ADDR:
            return (self.tab_sel << 16) | self.tab_addr, full, 0
        if offset == REG_TAB_DATA:
            if self._busy():
                return 0, full, 1
            if self.tab_addr >= self._table_len(self.tab_sel):
                return 0, full, 1
            table = self.cal if self.tab_sel == 0 else self.steer
            value = table[self.tab_addr]
            self.tab_addr += 1
            return value, full, 0
        return 0, full, 1

    def evaluate(self, inp):
        """The request's result; the tag and cell only change the record's first bytes."""
        key = request_key(inp)
        if key in self.cache:
            base = self.cache[key]
        elif self.collect is not None:
            self.collect[key] = inp
            base = request.RequestResult(tag=0, cell=0, flags=0, count=0, scale_exp=0,
                                         angles=[], powers=[])
        else:
            base = request.run_request(inp, self.params)
            self.cache[key] = base
        record = request.pack_record(inp.tag, inp.cell, base.flags, base.angles, base.powers,
                                     base.scale_exp, self.params.peaks)
        return request.RequestResult(tag=inp.tag, cell=inp.cell, flags=base.flags,
                                     count=base.count, scale_exp=base.scale_exp,
                                     angles=base.angles, powers=base.powers, record=record)

    # CONVENIENCE

    def push(self, address, cell, lam, comment=None):
        """Stage an address and push; returns the expected PSLVERR."""
        self.write(REG_REQ_ADDR, address)
        return self.write(REG_REQ_PUSH, ((lam & 0xFFFF) << 16) | (cell & 0xFFFF), comment)

    def push_row(self, row_index, address, cell, lam, error_beat=NO_ERROR_BEAT, comment=None):
        """Place a row, wait for queue space and push it; the push must be accepted."""
        self.place_row(address, row_index, error_beat)
        self.wait_space()
        tag = self.tag
        err = self.push(address, cell, lam, comment)
        if err:
            raise ScriptError("push expected to be accepted was refused")
        return tag

    def drain(self):
        """Wait for every pushed record and consume them all."""
        self.wait_records(self.issued)
        self.write(REG_RING_RD, self.issued & 0xFFFF)


def request_key(inp):
    """Everything but the tag and cell that a request's result depends on."""
    return (tuple(inp.row), tuple(inp.cal), tuple(inp.steer), inp.lam, inp.read_error)


def _comment(text):
    return "" if not text else "  # " + text
