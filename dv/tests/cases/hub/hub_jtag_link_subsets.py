import random

import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def subsets():
    draw = random.Random(0x4855_4202)
    yield [0]
    yield [18]
    yield [10]
    yield list(range(NPORT))
    yield [0, 18]
    yield list(range(0, NPORT, 2))
    yield list(range(1, NPORT, 2))
    for _ in range(14):
        yield sorted(draw.sample(range(NPORT), draw.randint(1, 8)))
    yield []


def link(s, ports):
    s.select(hs.IR_HUBNET)
    s.hubnet(set(ports))
    s.idle(1)
    check([p for p in range(NPORT) if s.root.linked[p]], ports, "links in effect")


def check_path(s, ports, step):
    irs = [hs.ROOT_IR[p] for p in ports]
    length = 4 + sum(irs)
    check(s.root.ir_path_length(), length, "IR length")

    # IR capture: each TAP's 01 pattern, port with the highest index first
    out = s.scan_ir([1] * length)
    wanted = []
    for p in reversed(ports):
        wanted += hs.bits_of(0b0101, hs.ROOT_IR[p])
    check(out, wanted + hs.bits_of(0b0101, 4), "IR capture")

    # IDCODE of every linked port, hub in BYPASS
    s.select(0xF, {p: 1 for p in ports})
    bits, spans = hs.compose(s.root, [0], {p: [0] * 32 for p in ports})
    out = s.scan_dr(bits)
    for p in ports:
        check(hs.value_of(hs.pick(out, spans, p)), 0x2000_0001 | p << 12, f"IDCODE {p}")

    # data register of each port: write a pattern, then read it back
    s.select(0xF, {p: hs.DR_CODE for p in ports})
    data = {p: hs.bits_of((0x5A3C_96E1 * (p + step + 1)) >> 3, hs.dr_length(p)) for p in ports}
    s.scan_dr(hs.compose(s.root, [1], data)[0])
    bits, spans = hs.compose(s.root, [0], {p: [0] * hs.dr_length(p) for p in ports})
    out = s.scan_dr(bits)
    for p in ports:
        check(hs.pick(out, spans, p), data[p], f"data register {p}")

    # LINK as captured
    s.select(hs.IR_HUBNET)
    check(s.hubnet(set(ports))[:NPORT], [int(p in ports) for p in range(NPORT)], "LINK")


def build(s):
    s.tms_reset()
    for step, ports in enumerate(subsets()):
        link(s, ports)
        check_path(s, ports, step)
        s.idle(2)
