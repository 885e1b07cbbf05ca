(TLR, RTI, SELECT_DR, CAPTURE_DR, SHIFT_DR, EXIT1_DR, PAUSE_DR, EXIT2_DR, UPDATE_DR,
 SELECT_IR, CAPTURE_IR, SHIFT_IR, EXIT1_IR, PAUSE_IR, EXIT2_IR, UPDATE_IR) = range(16)

STATE_NAMES = ("TLR", "RTI", "SELECT_DR", "CAPTURE_DR", "SHIFT_DR", "EXIT1_DR", "PAUSE_DR",
               "EXIT2_DR", "UPDATE_DR", "SELECT_IR", "CAPTURE_IR", "SHIFT_IR", "EXIT1_IR",
               "PAUSE_IR", "EXIT2_IR", "UPDATE_IR")

# next state for TMS low and TMS high
NEXT = {
    TLR: (RTI, TLR), RTI: (RTI, SELECT_DR), SELECT_DR: (CAPTURE_DR, SELECT_IR),
    CAPTURE_DR: (SHIFT_DR, EXIT1_DR), SHIFT_DR: (SHIFT_DR, EXIT1_DR),
    EXIT1_DR: (PAUSE_DR, UPDATE_DR), PAUSE_DR: (PAUSE_DR, EXIT2_DR),
    EXIT2_DR: (SHIFT_DR, UPDATE_DR), UPDATE_DR: (RTI, SELECT_DR),
    SELECT_IR: (CAPTURE_IR, TLR), CAPTURE_IR: (SHIFT_IR, EXIT1_IR),
    SHIFT_IR: (SHIFT_IR, EXIT1_IR), EXIT1_IR: (PAUSE_IR, UPDATE_IR),
    PAUSE_IR: (PAUSE_IR, EXIT2_IR), EXIT2_IR: (SHIFT_IR, UPDATE_IR),
    UPDATE_IR: (RTI, SELECT_DR),
}

SHIFTS = (SHIFT_IR, SHIFT_DR)

# host instructions
IR_LEN = 4
IR_CAPTURE = 0b0101
IR_IDCODE = 0b0001
IR_HUBNET = 0b0111

STATUS_LEN = 16
ACCESS_LEN = 44

# status segment bits
ST_BUSY, ST_TARGET_READY, ST_ACC_ERR = 0, 1, 2
ST_READY, ST_CMD_BUSY, ST_LOADING, ST_HUB_ERR, ST_IRQ = 3, 4, 5, 6, 7
ST_LINK_LOST, ST_SNAP_VALID, ST_LINK_REFUSED = 11, 12, 13

# TCK half period of the testbenches
TCK_HALF_PS = 10_000

# TCK cycles after which a snapshot, a bridge access or a TAP reset has settled
SETTLE = 40

HUB_ID = 0x4855_4201
REG_ID, REG_STATUS, REG_EVENT, REG_IRQ_EN, REG_LINK = 0x000, 0x010, 0x014, 0x018, 0x028
EV_CMD_REJECT, EV_LINK_REFUSED, EV_LINK_LOST = 1 << 9, 1 << 10, 1 << 11


class ModelError(Exception):
    pass


def bits_of(value, length):
    return [(value >> i) & 1 for i in range(length)]


# A register bit is 0, 1 or None, and None stands for a value that the
# interface specification leaves open. It is masked in the expected TDO.
def value_of(bits):
    """Integer of a bit list, or None when a bit is open."""
    if any(b is None for b in bits):
        return None
    return sum(b << i for i, b in enumerate(bits))


def mask_of(bits):
    return sum(1 << i for i, b in enumerate(bits) if b is not None)


def known_of(bits):
    return sum(b << i for i, b in enumerate(bits) if b)


def shift_in(register, tdi):
    return register[1:] + [tdi]


class PortTap:
    """An IEEE 1149.1 TAP with BYPASS, IDCODE and one data register, the
    behaviour of the testbench's port TAP model."""

    def __init__(self, ir_len, idcode, dr_len=8, dr_code=2, idcode_code=1, ir_capture=0b0101,
                 dr_reset=0):
        if ir_len < 2:
            raise ModelError(f"IR length {ir_len}")
        self.ir_len = ir_len
        self.idcode = idcode
        self.dr_len = dr_len
        self.dr_code = dr_code
        self.idcode_code = idcode_code
        self.ir_capture = ir_capture & ((1 << ir_len) - 1)
        self.dr_reset = dr_reset
        # False for a real block's TAP, whose state the testbench cannot see
        self.bench_model = True
        self.trst_n = 0
        self.resets = 0
        self.reset()

    def reset(self):
        self.state = TLR
        self.ir_shift = [0] * self.ir_len
        self.ir = bits_of(self.idcode_code, self.ir_len)
        self.id_shift = [0] * 32
        self.bypass = [0]
        self.dr_shift = [0] * self.dr_len
        self.dr = bits_of(self.dr_reset, self.dr_len)
        self.out = 0

    def set_trst(self, level):
        if not level:
            if self.trst_n:
                self.resets += 1
            self.reset()
        self.trst_n = level

    def selected(self):
        code = value_of(self.ir)
        if code is None:
            return None
        if code == self.idcode_code:
            return "id"
        if code == self.dr_code:
            return "dr"
        return "bypass"

    def rise(self, tms, tdi):
        if not self.trst_n:
            return
        state = self.state
        sel = self.selected()
        if state == TLR:
            self.ir = bits_of(self.idcode_code, self.ir_len)
            self.dr = bits_of(self.dr_reset, self.dr_len)
        elif state == CAPTURE_IR:
            self.ir_shift = bits_of(self.ir_capture, self.ir_len)
        elif state == SHIFT_IR:
            self.ir_shift = shift_in(self.ir_shift, tdi)
        elif state == UPDATE_IR:
            self.ir = list(self.ir_shift)
        elif state == CAPTURE_DR:
            if sel == "id":
                self.id_shift = bits_of(self.idcode, 32)
            elif sel == "dr":
                self.dr_shift = list(self.dr)
            else:
                self.bypass = [0]
        elif state == SHIFT_DR:
            if sel == "id":
                self.id_shift = shift_in(self.id_shift, tdi)
            elif sel == "dr":
                self.dr_shift = shift_in(self.dr_shift, tdi)
            else:
                self.bypass = [tdi]
        elif state == UPDATE_DR and sel == "dr":
            self.dr = list(self.dr_shift)
        if tms is None:
            raise ModelError("TMS open at a rising edge")
        self.state = NEXT[state][tms]

    def fall(self):
        if not self.trst_n:
            self.out = 0
            return
        sel = self.selected()
        if self.state == SHIFT_IR:
            self.out = self.ir_shift[0]
        elif self.state == SHIFT_DR:
            self.out = {"id": self.id_shift, "dr": self.dr_shift,
                        "bypass": self.bypass}.get(sel, [None])[0]
        else:
            self.out = 0

    def tdo(self):
        return self.out

    def taps(self):
        return [self]

    def chain_length(self):
        """Length of the data register that a DR scan goes through now."""
        return {"id": 32, "dr": self.dr_len, "bypass": 1}[self.selected()]

    def ir_length(self):
        return self.ir_len


class IjtagTap(PortTap):
    """The memory BIST's TAP: IDCODE, BYPASS and the IJTAG SIB network with
    its status, access and diagnostic segments. Register reads through the
    access segment return the values of `registers` (offset to value), and
    the status snapshot bits are left open."""

    SEGMENTS = (("status", STATUS_LEN), ("access", ACCESS_LEN), ("diag", 186))

    def __init__(self, idcode, ijtag_code=0b0100, registers=None):
        super().__init__(4, idcode, dr_len=1, dr_code=ijtag_code)
        self.bench_model = False
        self.registers = registers if registers is not None else {}
        self.cycles = 0
        self.sibs = [0, 0, 0]
        self.busy_until = None
        self.acc_err = None
        self.acc_addr = None
        self.acc_data = None
        self.layout = None

    # TRST leaves the captured address, data and ACC_ERR open
    def reset(self):
        super().reset()
        self.sibs = [0, 0, 0]
        self.busy_until = None
        self.acc_err = self.acc_addr = self.acc_data = None

    def network_layout(self):
        layout, position = {}, 0
        for sib, (name, length) in zip(self.sibs, self.SEGMENTS):
            layout["sib_" + name] = position
            position += 1
            if sib:
                layout[name] = position
                position += length
        layout["length"] = position
        return layout

    def busy(self):
        return self.busy_until is not None and self.cycles < self.busy_until

    def capture_network(self):
        self.layout = self.network_layout()
        bits = []
        for sib, (name, length) in zip(self.sibs, self.SEGMENTS):
            bits.append(sib)
            if not sib:
                continue
            if name == "status":
                segment = [None] * length
                segment[ST_BUSY] = None if self.busy() else 0
                segment[ST_TARGET_READY] = 1
                segment[ST_ACC_ERR] = None if self.busy() else self.acc_err
            elif name == "access":
                segment = [None if self.busy() else 0, None if self.busy() else self.acc_err]
                segment += ([None] * 10 if self.acc_addr is None
                            else bits_of(self.acc_addr >> 2, 10))
                if self.busy() or self.acc_data is None:
                    segment += [None] * 32
                else:
                    value, care = self.acc_data if isinstance(self.acc_data, tuple) \
                        else (self.acc_data, 0xFFFF_FFFF)
                    segment += [b if care >> i & 1 else None
                                for i, b in enumerate(bits_of(value, 32))]
            else:
                segment = [None] * length
            bits += segment
        return bits

    def update_network(self):
        bits = self.dr_shift
        if "access" in self.layout:
            segment = bits[self.layout["access"]:self.layout["access"] + ACCESS_LEN]
            if segment[0]:
                if self.busy() or segment[1] is None or value_of(segment[2:12]) is None:
                    raise ModelError("memory BIST access launched with open bits or while busy")
                addr = value_of(segment[2:12]) << 2
                if segment[1]:
                    raise ModelError("the model reads the memory BIST only")
                self.acc_addr = addr
                self.busy_until = self.cycles + SETTLE
                self.acc_err = int(addr not in self.registers)
                self.acc_data = None if self.acc_err else self.registers[addr]
        self.sibs = [bits[self.layout["sib_" + name]] for name, _ in self.SEGMENTS]

    def selected(self):
        code = value_of(self.ir)
        if code == self.dr_code:
            return "ijtag"
        return super().selected()

    def rise(self, tms, tdi):
        if self.trst_n and self.selected() == "ijtag":
            state = self.state
            if state == CAPTURE_DR:
                self.dr_shift = self.capture_network()
                self.state = NEXT[state][tms]
                return
            if state == SHIFT_DR:
                self.dr_shift = shift_in(self.dr_shift, tdi)
                self.state = NEXT[state][tms]
                return
            if state == UPDATE_DR:
                self.update_network()
                self.state = NEXT[state][tms]
                return
        if self.trst_n and self.state == TLR:
            self.sibs = [0, 0, 0]
        super().rise(tms, tdi)

    def fall(self):
        self.cycles += 1
        if self.trst_n and self.state == SHIFT_DR and self.selected() == "ijtag":
            self.out = self.dr_shift[0]
        else:
            super().fall()

    def chain_length(self):
        if self.selected() == "ijtag":
            return self.network_layout()["length"]
        return super().chain_length()

    def network_bits(self, sibs, access=None):
        """Shift-in bits of the SIB network as its SIBs stand now."""
        layout = self.network_layout()
        bits = []
        for sib, (name, length) in zip(sibs, self.SEGMENTS):
            bits.append(sib)
            if name in layout:
                bits += access if name == "access" and access is not None else [0] * length
        return bits


class Registers:
    """The hub registers that an access through the bridge can reach in a
    JTAG test. A test with repair work puts its own object in place."""

    def __init__(self, hub):
        self.hub = hub
        self.values = {REG_ID: HUB_ID, REG_STATUS: 1, REG_EVENT: 1, REG_IRQ_EN: 0}
        self.writable = {REG_IRQ_EN: 0xFFF, REG_EVENT: 0}
        self.w1c = {REG_EVENT}

    def read(self, addr):
        if addr == REG_LINK:
            return self.hub.link_register(), False
        if addr == REG_EVENT:
            return self.values[REG_EVENT] | self.hub.link_events, False
        if addr in self.values:
            return self.values[addr], False
        self.values[REG_EVENT] |= EV_CMD_REJECT
        return 0, True

    def write(self, addr, data):
        if addr == REG_EVENT:
            self.values[REG_EVENT] &= ~data
            self.hub.link_events &= ~data
            return False
        if addr in self.writable:
            self.values[addr] = data & self.writable[addr]
            return False
        self.values[REG_EVENT] |= EV_CMD_REJECT
        return True


class Hub:
    """The hub's host TAP, HUBNET register, bridge view and link network."""

    def __init__(self, neng=8, nchild=3, idcode=0x1CB2_0001, ports=None, name="hub"):
        self.neng = neng
        self.nchild = nchild
        self.nport = 2 * neng + nchild
        self.idcode = idcode
        self.name = name
        self.ports = list(ports) if ports is not None else [None] * self.nport
        if len(self.ports) != self.nport:
            raise ModelError(f"{name}: {len(self.ports)} devices for {self.nport} ports")
        self.ready = [1] * self.nport
        self.sync1 = [0] * self.nport
        self.sync2 = [0] * self.nport
        self.registers = Registers(self)
        self.link_events = 0
        self.trst_n = 0
        self.cycles = 0
        self.repair_changed = -SETTLE
        self.reset()
        self.update_ports()

    # reset of the TCK side
    def reset(self):
        self.state = TLR
        self.ir_shift = [0] * IR_LEN
        self.ir = bits_of(IR_IDCODE, IR_LEN)
        self.shift = [0]
        self.out = 0
        self.pending = [0] * self.nport
        self.linked = [0] * self.nport
        self.trst_hold = 1
        self.sib_status = 0
        self.sib_access = 0
        self.lost = 0
        self.refused = 0
        self.fresh_flags = (0, 0)
        self.flag_bits = [0, 0]
        self.layout = None
        self.tlr_left = None
        self.busy_until = None
        self.acc_err = None
        self.acc_addr = None
        self.acc_data = None

    def set_trst(self, level):
        if not level:
            self.reset()
        self.trst_n = level
        self.update_ports()

    def set_ready(self, port, level):
        """port_ready_i of one port, which a low level clears at once."""
        self.ready[port] = level
        if not level:
            self.sync1[port] = 0
            self.sync2[port] = 0
        self.update_ports()

    def in_path(self, port):
        return self.linked[port] and self.sync2[port] and self.ports[port] is not None

    def port_trst(self, port):
        return int(bool(self.trst_n and self.state != TLR and not self.trst_hold
                        and self.sync2[port]))

    def port_tms(self, port, tms):
        return tms if self.linked[port] and self.sync2[port] else 0

    def update_ports(self):
        for port, device in enumerate(self.ports):
            if device is not None:
                device.set_trst(self.port_trst(port))

    def chain(self):
        """TDI of every port and the hub's TDO, from the flops as they stand."""
        value = self.out
        tdis = []
        for port, device in enumerate(self.ports):
            tdis.append(value)
            if self.in_path(port):
                value = device.tdo()
        return tdis, value

    def tdo(self):
        return self.chain()[1]

    def tdo_oe(self):
        return int(self.state in SHIFTS)

    def ir_code(self):
        return value_of(self.ir)

    # HUBNET layout, fixed at Capture-DR from the SIBs
    def hubnet_layout(self):
        layout = {"link": 0, "sib_status": self.nport}
        position = self.nport + 1
        if self.sib_status:
            layout["status"] = position
            position += STATUS_LEN
        layout["sib_access"] = position
        position += 1
        if self.sib_access:
            layout["access"] = position
            position += ACCESS_LEN
        layout["length"] = position
        return layout

    def hubnet_length(self):
        return self.hubnet_layout()["length"]

    def settled(self, since):
        return since is not None and self.cycles - since >= SETTLE

    def status_bits(self):
        regs = self.registers
        status = [0] * STATUS_LEN
        busy = self.busy_until is not None and self.cycles < self.busy_until
        status[ST_BUSY] = None if busy else 0
        status[ST_TARGET_READY] = 1
        status[ST_ACC_ERR] = None if busy else self.acc_err
        if self.settled(self.tlr_left) and self.settled(self.repair_changed):
            snap = regs.read(REG_STATUS)[0]
            status[ST_READY] = snap & 1
            status[ST_CMD_BUSY] = snap >> 1 & 1
            status[ST_LOADING] = snap >> 4 & 1
            status[ST_HUB_ERR] = snap >> 6 & 1
            status[ST_IRQ] = int(bool(regs.read(REG_EVENT)[0] & regs.read(REG_IRQ_EN)[0]))
            status[ST_SNAP_VALID] = 1
        else:
            for bit in (ST_READY, ST_CMD_BUSY, ST_LOADING, ST_HUB_ERR, ST_IRQ, ST_SNAP_VALID):
                status[bit] = None
        status[ST_LINK_LOST], status[ST_LINK_REFUSED] = self.flag_bits
        return status

    def access_bits(self):
        busy = self.busy_until is not None and self.cycles < self.busy_until
        bits = [None if busy else 0, None if busy else self.acc_err]
        bits += [None] * 10 if self.acc_addr is None else bits_of(self.acc_addr >> 2, 10)
        if busy or self.acc_data is None:
            bits += [None] * 32
        else:
            bits += bits_of(self.acc_data, 32)
        return bits

    def capture_hubnet(self):
        layout = self.layout = self.hubnet_layout()
        bits = list(self.linked) + [self.sib_status]
        if "status" in layout:
            bits += self.status_bits()
        bits += [self.sib_access]
        if "access" in layout:
            bits += self.access_bits()
        return bits

    def launch(self, go_bits):
        write, addr, data = go_bits[1], value_of(go_bits[2:12]), value_of(go_bits[12:44])
        busy = self.busy_until is not None and self.cycles < self.busy_until
        if busy or write is None or addr is None or (write and data is None):
            raise ModelError(f"{self.name}: access launched with open bits or while busy")
        addr <<= 2
        self.acc_addr = addr
        self.repair_changed = self.cycles
        self.busy_until = self.cycles + SETTLE
        if write:
            self.acc_err = int(self.registers.write(addr, data))
        else:
            value, error = self.registers.read(addr)
            self.acc_err = int(error)
            self.acc_data = 0 if error else value

    def update_hubnet(self):
        layout = self.layout
        bits = self.shift
        link = bits[:self.nport]
        if any(b is None for b in link):
            raise ModelError(f"{self.name}: LINK written with open bits")
        self.pending = list(link)
        self.sib_status = bits[layout["sib_status"]]
        if "access" in layout:
            segment = bits[layout["access"]:layout["access"] + ACCESS_LEN]
            if segment[0]:
                self.launch(segment)
        self.sib_access = bits[layout["sib_access"]]
        if self.sib_status is None or self.sib_access is None:
            raise ModelError(f"{self.name}: SIB written with an open bit")

    # a rising edge of TCK with the TMS and TDI of the host
    def rise(self, tms, tdi):
        tdis, _ = self.chain()
        for port, device in enumerate(self.ports):
            if device is not None:
                device.rise(self.port_tms(port, tms), tdis[port])
        if not self.trst_n:
            return
        state = self.state
        code = self.ir_code()
        if state == CAPTURE_IR:
            self.ir_shift = bits_of(IR_CAPTURE, IR_LEN)
        elif state == SHIFT_IR:
            self.ir_shift = shift_in(self.ir_shift, tdi)
        elif state == UPDATE_IR:
            self.ir = list(self.ir_shift)
        elif state == CAPTURE_DR:
            if code == IR_IDCODE:
                self.shift = bits_of(self.idcode, 32)
            elif code == IR_HUBNET:
                self.shift = self.capture_hubnet()
                # only a capture that loads the flags clears them
                if "status" in self.layout:
                    self.lost, self.refused = self.fresh_flags
            else:
                self.shift = [0]
        elif state == SHIFT_DR:
            self.shift = shift_in(self.shift, tdi)
        if tms is None:
            raise ModelError("TMS open at a rising edge")
        self.state = NEXT[state][tms]
        if self.state == TLR:
            self.ir = bits_of(IR_IDCODE, IR_LEN)
        self.update_ports()

    # A lost port's pending bit is cleared too, so a TAP that powers up
    # again stays parked until it is linked again.
    def lose(self, port):
        self.linked[port] = 0
        self.pending[port] = 0
        self.lost = 1
        self.link_events |= EV_LINK_LOST

    def refuse(self, port):
        self.pending[port] = 0
        self.refused = 1
        self.link_events |= EV_LINK_REFUSED

    # a falling edge of TCK
    def fall(self):
        if self.trst_n:
            state = self.state
            before = (self.lost, self.refused)
            self.lost = self.refused = 0
            if state == TLR:
                self.pending = [0] * self.nport
                self.linked = [0] * self.nport
                before = (0, 0)
                self.sib_status = self.sib_access = 0
            else:
                if state == UPDATE_DR and self.ir_code() == IR_HUBNET:
                    self.update_hubnet()
                for port in range(self.nport):
                    if self.linked[port] and not self.sync2[port]:
                        self.lose(port)
                    elif state == RTI and self.pending[port] and not self.sync2[port]:
                        self.refuse(port)
                if state == RTI:
                    self.linked = [p & s for p, s in zip(self.pending, self.sync2)]
            # A flag set in the cycle of its capture is kept for the next one,
            # and this capture may or may not show it.
            self.fresh_flags = (self.lost, self.refused)
            self.flag_bits = [1 if old else (None if new else 0)
                              for old, new in zip(before, self.fresh_flags)]
            self.lost = int(before[0] or self.lost)
            self.refused = int(before[1] or self.refused)
            self.trst_hold = int(state == TLR)
            if state == TLR:
                self.tlr_left = None
            elif self.tlr_left is None:
                self.tlr_left = self.cycles
            if state == SHIFT_IR:
                self.out = self.ir_shift[0]
            elif state == SHIFT_DR:
                self.out = self.shift[0]
            else:
                self.out = 0
        for port in range(self.nport):
            self.sync2[port] = self.sync1[port]
            self.sync1[port] = self.ready[port]
        for device in self.ports:
            if device is not None:
                device.fall()
        self.update_ports()
        self.cycles += 1

    # values seen through the HUBNET capture, for the expected scan
    def link_register(self):
        return sum(b << p for p, b in enumerate(self.linked))

    def taps(self):
        result = []
        for device in self.ports:
            if device is not None:
                result += device.taps()
        return result

    def ir_length(self):
        return IR_LEN

    def chain_length(self):
        code = self.ir_code()
        own = 32 if code == IR_IDCODE else self.hubnet_length() if code == IR_HUBNET else 1
        return own + sum(device.chain_length() for _, device in path_devices(self))

    def path_devices(self):
        return [self.ports[p] for p in range(self.nport) if self.in_path(p)]

    def ir_path_length(self):
        return IR_LEN + sum(d.ir_path_length() if isinstance(d, Hub) else d.ir_len
                            for d in self.path_devices())


def bench_model(device):
    return isinstance(device, PortTap) and device.bench_model


def state_char(device):
    return f"{device.state:x}" if bench_model(device) else "-"


class Session:
    """Drives a root hub model and writes the testbench's vector file.

    Commands other than a TCK cycle act in the high phase of TCK, between a
    rising edge and the next falling edge. The hubs are indexed in the order
    of `hubs`, the root first.
    """

    def __init__(self, root, hubs=None, name="case"):
        self.root = root
        self.hubs = hubs if hubs is not None else [root]
        self.name = name
        self.lines = [f"N {name}"]
        self.slots = [(h, p) for h in range(len(self.hubs)) for p in range(self.hubs[h].nport)]
        layout = " ".join(self.slot_ir(h, p) for h, p in self.slots)
        self.lines.append(f"T {len(self.slots)} {layout}")
        self.count = 0

    def slot_ir(self, hub, port):
        device = self.hubs[hub].ports[port]
        return str(device.ir_len) if bench_model(device) else "-"

    # One TCK cycle starts at a falling edge, where the host drives TMS and
    # TDI, and ends at the rising edge that samples them and TDO.
    def cycle(self, tms, tdi=0, pulse=None):
        """pulse=(hub, port, delay_ps, width_ps) drops that power good in the
        low phase of this cycle, after the checks and before the rising edge."""
        root = self.root
        if pulse is not None:
            hub, port, delay, width = pulse
            if delay <= TCK_HALF_PS // 2 or delay + width >= TCK_HALF_PS:
                raise ModelError(f"pulse at {delay} ps for {width} ps leaves the low phase")
            self.lines.append(f"B {hub} {port} {delay} {width}")
        root.fall()
        state = root.state
        tdo = root.tdo() if state in SHIFTS else None
        states = "".join(state_char(self.hubs[h].ports[p]) for h, p in self.slots)
        parked = "".join("0" if self.hubs[h].in_path(p) else "1" for h, p in self.slots)
        trst = "".join(str(self.hubs[h].port_trst(p)) for h, p in self.slots)
        exp, mask = (0, 0) if tdo is None else (tdo, 1)
        self.lines.append(f"C {tms} {tdi} {exp} {mask} {root.tdo_oe()} {states} {parked} {trst}")
        if pulse is not None:
            self.hubs[hub].set_ready(port, 0)
            self.hubs[hub].set_ready(port, 1)
        root.rise(tms, tdi)
        self.count += 1
        return tdo

    def idle(self, cycles=1):
        for _ in range(cycles):
            self.cycle(0)

    def tms_reset(self):
        for _ in range(5):
            self.cycle(1)
        self.cycle(0)

    def walk(self, tms_bits):
        for tms in tms_bits:
            self.cycle(tms)

    def shift(self, bits, exit_shift=True):
        """Shift bits from Shift-IR or Shift-DR, leaving for Exit1 on the last."""
        out = []
        for i, bit in enumerate(bits):
            out.append(self.cycle(int(exit_shift and i == len(bits) - 1), bit))
        return out

    def scan(self, kind, bits, end=RTI):
        """A scan from Run-Test/Idle back to Run-Test/Idle (or to Select-DR
        with end=SELECT_DR), returning the expected TDO of every bit."""
        if self.root.state != RTI:
            raise ModelError(f"scan from state {STATE_NAMES[self.root.state]}")
        self.walk([1, 1, 0, 0] if kind == "ir" else [1, 0, 0])
        out = self.shift(bits)
        self.cycle(1)
        self.cycle(1 if end == SELECT_DR else 0)
        return out

    def scan_ir(self, bits):
        return self.scan("ir", bits)

    def scan_dr(self, bits):
        return self.scan("dr", bits)

    # asynchronous pins, in the high phase of TCK
    def ready(self, hub, port, level):
        self.lines.append(f"P {hub} {port} {level}")
        self.hubs[hub].set_ready(port, level)

    def sample(self):
        """Check the port TRSTs and TAP states now, in the high phase."""
        states = "".join(state_char(self.hubs[h].ports[p]) for h, p in self.slots)
        trst = "".join(str(self.hubs[h].port_trst(p)) for h, p in self.slots)
        self.lines.append(f"S {states} {trst}")

    def delay(self, ps):
        self.lines.append(f"D {ps}")

    def pg_pulse(self, hub, port, width_ps=3000, stopped_ps=0):
        if stopped_ps:
            self.delay(stopped_ps)
        self.ready(hub, port, 0)
        self.delay(width_ps)
        self.sample()
        self.ready(hub, port, 1)
        if stopped_ps:
            self.delay(stopped_ps)
        self.sample()

    def trst(self, level):
        self.lines.append(f"R {level}")
        self.root.set_trst(level)

    def trst_pulse(self, width_ps=3000):
        self.trst(0)
        self.delay(width_ps)
        self.trst(1)

    def clk_wait(self, cycles):
        self.lines.append(f"K {cycles}")

    def apb_write(self, addr, data, hub=0):
        self.clk_wait(16)
        self.lines.append(f"W {hub} {addr:x} {data:08x}")
        self.hubs[hub].registers.write(addr, data)
        # the snapshot follows only with TCK running
        self.hubs[hub].repair_changed = self.hubs[hub].cycles

    def apb_read(self, addr, mask=0xFFFF_FFFF, hub=0, value=None):
        """An APB read expecting the model's value, or the given one."""
        self.clk_wait(16)
        if value is None:
            value, _ = self.hubs[hub].registers.read(addr)
        self.lines.append(f"Q {hub} {addr:x} {value & mask:08x} {mask:08x}")
        return value

    def select(self, code, codes=None):
        """IR scan of the path, returning the expected capture."""
        return self.scan_ir(ir_vector(self.root, code, codes))

    def hubnet(self, links, sib_status=0, sib_access=0, access=None, child=None):
        """DR scan of a HUBNET register with the rest of the path in BYPASS.

        With child=port the root is in BYPASS and the child hub on that port
        is in HUBNET. Every other TAP is scanned through the register it has
    selected. Returns the captured HUBNET bits of that hub."""
        hub = self.root if child is None else self.root.ports[child]
        own = hubnet_bits(hub, links, sib_status, sib_access, access)
        if child is None:
            bits, spans = compose(self.root, own)
            return pick(self.scan_dr(bits), spans)
        bits, spans = compose(self.root, [0], {child: (own, {})})
        return pick(self.scan_dr(bits), spans, child, "own")

    # repair side of the system testbench
    def apb_poll(self, addr, value, mask, limit, hub=0):
        self.lines.append(f"U {hub} {addr:x} {value & mask:08x} {mask:08x} {limit}")

    def engine_reset(self, level):
        self.lines.append(f"G {level}")

    def wait_mem_ready(self, limit):
        self.lines.append(f"M {limit}")

    def fuse_word(self, word, value):
        self.lines.append(f"F {word} {value:08x}")

    def text(self):
        return "\n".join(self.lines + ["E", ""])

    def write(self, path):
        with open(path, "w") as handle:
            handle.write(self.text())



def ir_vector(hub, code, codes=None):
    """Shift-in bits of an IR scan: the device nearest TDO first, each LSB
    first, the hub's own code last. A port missing from codes gets BYPASS,
    and a child hub's entry is a pair of its code and its own codes."""
    codes = codes or {}
    bits = []
    for port in reversed(range(hub.nport)):
        if not hub.in_path(port):
            continue
        device = hub.ports[port]
        entry = codes.get(port)
        if isinstance(device, Hub):
            sub_code, sub_codes = entry if entry is not None else (0xF, {})
            bits += ir_vector(device, sub_code, sub_codes)
        else:
            bits += bits_of((1 << device.ir_len) - 1 if entry is None else entry, device.ir_len)
    return bits + bits_of(code, IR_LEN)


def path_devices(hub):
    """Every TAP in the scan path from the TDO end, child hubs as a hub."""
    result = []
    for port in reversed(range(hub.nport)):
        if hub.in_path(port):
            result.append((port, hub.ports[port]))
    return result


def access_bits(go=0, write=0, addr=0, data=0):
    return [go, write] + bits_of(addr >> 2, 10) + bits_of(data, 32)


def hubnet_bits(hub, links, sib_status=0, sib_access=0, access=None):
    """Shift-in bits of the hub's HUBNET register as its SIBs stand now."""
    layout = hub.hubnet_layout()
    if isinstance(links, int):
        links = bits_of(links, hub.nport)
    else:
        links = [int(p in links) for p in range(hub.nport)]
    bits = links + [sib_status]
    if "status" in layout:
        bits += [0] * STATUS_LEN
    bits += [sib_access]
    if "access" in layout:
        bits += access if access is not None else [0] * ACCESS_LEN
    return bits


def hubnet_fields(hub, captured):
    """Split a captured HUBNET register by the layout of its capture."""
    layout = hub.layout
    fields = {"link": captured[:hub.nport], "sib_status": captured[layout["sib_status"]],
              "sib_access": captured[layout["sib_access"]]}
    if "status" in layout:
        fields["status"] = captured[layout["status"]:layout["status"] + STATUS_LEN]
    if "access" in layout:
        fields["access"] = captured[layout["access"]:layout["access"] + ACCESS_LEN]
    return fields


def compose(hub, own, devices=None):
    """Shift-in bits of a DR scan and where each register sits in them.

    own is the hub's own register, devices maps a port to its bits, or for a
    child hub to a pair of the child's own bits and its devices. A port left
    out is in BYPASS. The spans map "own" and each port to (start, end), or
    a child's port to (start, end, spans)."""
    devices = devices or {}
    bits, spans = [], {}
    for port, device in path_devices(hub):
        entry = devices.get(port, [0] * device.chain_length())
        start = len(bits)
        if isinstance(entry, tuple):
            sub_bits, sub_spans = compose(device, *entry)
            bits += sub_bits
            spans[port] = (start, len(bits), sub_spans)
        else:
            bits += entry
            spans[port] = (start, len(bits))
    spans["own"] = (len(bits), len(bits) + len(own))
    return bits + list(own), spans


def pick(out, spans, *keys):
    """The bits of one register from a scan's output: pick(out, spans, 16, 2)
    is port 2 of the child hub on port 16."""
    for i, key in enumerate(keys):
        span = spans[key]
        if i < len(keys) - 1:
            out = out[span[0]:span[1]]
            spans = span[2]
        else:
            return out[span[0]:span[1]]
    return out[spans["own"][0]:spans["own"][1]]


# the JTAG testbench: port TAP models on every port, and in the child bench
# a small hub with its own TAP models on port 2*neng
ROOT_IR = (4, 5, 7, 4, 3, 6, 4, 8, 4, 5, 2, 7, 4, 6, 3, 5, 4, 6, 5)
CHILD_IR = (4, 7, 3, 5, 6)
CHILD_IDCODE = 0x1CB2_1001
DR_CODE = 2


def dr_length(port):
    return 1 + (7 * port) % 23


def root_tap(port):
    return PortTap(ROOT_IR[port], 0x2000_0001 | port << 12, dr_length(port))


def child_tap(port):
    return PortTap(CHILD_IR[port], 0x3000_0001 | port << 12, dr_length(port + 3))


def jtag_bench(child=False, name="case"):
    devices = [root_tap(p) for p in range(len(ROOT_IR))]
    hubs = []
    if child:
        sub = Hub(neng=2, nchild=1, idcode=CHILD_IDCODE,
                  ports=[child_tap(q) for q in range(len(CHILD_IR))], name="child")
        devices[16] = sub
        hubs = [sub]
    root = Hub(ports=devices, name="root")
    return Session(root, [root] + hubs, name)


# the system testbench: a small root with TAP models on ports 0 to 3 and a
# small child on port 4, whose port 0 is the memory BIST of engine 0 and
# port 2 its logic BIST
SYSTEM_IR = {0: 4, 1: 5, 2: 3, 3: 6, 6: 7, 8: 4, 9: 5}
MBIST_IDCODE = 0x1CB0_0001
LBIST_IDCODE = 0x1CB1_0001


def system_tap(slot):
    return PortTap(SYSTEM_IR[slot], 0x4000_0001 | slot << 12, dr_len=1 + (5 * slot) % 13)


def system_bench(name="case"):
    lbist = PortTap(4, LBIST_IDCODE, dr_len=1, dr_code=0b0110)
    lbist.bench_model = False
    child_ports = [IjtagTap(MBIST_IDCODE), system_tap(6), lbist, system_tap(8), system_tap(9)]
    child = Hub(neng=2, nchild=1, idcode=CHILD_IDCODE, ports=child_ports, name="child")
    root = Hub(neng=2, nchild=1, ports=[system_tap(p) for p in range(4)] + [child], name="root")
    return Session(root, [root, child], name)
