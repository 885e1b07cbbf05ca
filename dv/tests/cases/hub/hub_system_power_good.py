import cmb_hub_scan as hs
import cmb_model as cm

BENCH = "system"
MAX_CYCLES = 20_000

CHILD = 4
MBIST, LBIST = 0, 2
IJTAG = 0b0100


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def session(name):
    return hs.system_bench(name)


def idcodes(s, child_links):
    root = s.root
    codes = {q: 1 for q in child_links}
    s.select(0xF, {CHILD: (hs.IR_IDCODE, codes)})
    bits, spans = hs.compose(root, [0], {CHILD: ([0] * 32, {q: [0] * 32 for q in child_links})})
    out = s.scan_dr(bits)
    check(hs.value_of(hs.pick(out, spans, CHILD, "own")), hs.CHILD_IDCODE, "child hub")
    return {q: hs.value_of(hs.pick(out, spans, CHILD, q)) for q in child_links}


def child_status(s, links):
    s.select(0xF, {CHILD: (hs.IR_HUBNET, {})})
    return hs.hubnet_fields(s.root.ports[CHILD],
                            s.hubnet(set(links), sib_status=1, child=CHILD))


def mbist_id(s):
    mbist = s.root.ports[CHILD].ports[MBIST]
    s.select(0xF, {CHILD: (0xF, {MBIST: IJTAG})})
    bits = mbist.network_bits([0, 1, 0])
    s.scan_dr(hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})[0])
    bits = mbist.network_bits([0, 1, 0], hs.access_bits(1, 0, cm.ID))
    s.scan_dr(hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})[0])
    s.idle(hs.SETTLE)
    bits = mbist.network_bits([0, 0, 0], hs.access_bits())
    full, spans = hs.compose(s.root, [0], {CHILD: ([0], {MBIST: bits})})
    out = hs.pick(s.scan_dr(full), spans, CHILD, MBIST)
    segment = out[mbist.layout["access"]:mbist.layout["access"] + hs.ACCESS_LEN]
    check(segment[:2], [0, 0], "memory BIST access: BUSY and ACC_ERR")
    return hs.value_of(segment[12:])


def build(s):
    root = s.root
    child = root.ports[CHILD]
    mbist = child.ports[MBIST]
    mbist.registers = {cm.ID: 0x434D_4201}
    s.engine_reset(1)
    s.wait_mem_ready(400_000)

    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({CHILD})
    s.idle(1)
    child_status(s, {MBIST, LBIST})
    s.idle(hs.SETTLE)
    ids = idcodes(s, [MBIST, LBIST])
    check(ids, {MBIST: hs.MBIST_IDCODE, LBIST: hs.LBIST_IDCODE}, "IDCODEs")
    check(mbist_id(s), 0x434D_4201, "memory BIST ID")

    # power good of the memory BIST's TAP drops for 3 ns while TCK is stopped
    s.pg_pulse(1, MBIST, width_ps=3_000, stopped_ps=400_000)
    check(child.port_trst(MBIST), 0, "memory BIST TRST")
    s.cycle(0)
    check([q for q in range(5) if child.linked[q]], [LBIST], "memory BIST parked")
    s.idle(3)
    ids = idcodes(s, [LBIST])
    check(ids, {LBIST: hs.LBIST_IDCODE}, "remaining path")
    fields = child_status(s, {LBIST})
    check(fields["status"][hs.ST_LINK_LOST], 1, "child LINK_LOST")
    check(fields["link"], [0, 0, 1, 0, 0], "child LINK")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST, hub=1, value=hs.EV_LINK_LOST)

    # linked again, the memory BIST's TAP comes back from reset
    s.idle(2)
    child_status(s, {MBIST, LBIST})
    s.idle(2)
    check(mbist.resets, 1, "memory BIST TAP reset once")
    ids = idcodes(s, [MBIST, LBIST])
    check(ids, {MBIST: hs.MBIST_IDCODE, LBIST: hs.LBIST_IDCODE}, "IDCODEs again")
    check(mbist_id(s), 0x434D_4201, "memory BIST ID again")
    s.idle(4)
