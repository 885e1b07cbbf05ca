import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19
LINKS = [0, 6, 10, 18]
STOP_PS = 500_000


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def linked(s):
    return [p for p in range(NPORT) if s.root.linked[p]]


def status(s, links):
    s.select(hs.IR_HUBNET)
    return hs.hubnet_fields(s.root, s.hubnet(set(links), sib_status=1))


def build(s):
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet(set(LINKS), sib_status=1)
    s.idle(hs.SETTLE)
    check(status(s, LINKS)["status"][hs.ST_LINK_LOST], 0, "LINK_LOST before")
    s.idle(2)

    # TCK stopped high in Run-Test/Idle, power good of port 6 drops for 3 ns
    s.pg_pulse(0, 6, width_ps=3_000, stopped_ps=STOP_PS)
    check(s.root.in_path(6), 0, "port 6 bypassed while TCK is stopped")
    check(s.root.port_trst(6), 0, "port 6 TRST while TCK is stopped")
    check(linked(s), LINKS, "links before TCK runs again")
    s.cycle(0)
    check(linked(s), [0, 10, 18], "port 6 parked at the first falling edge")
    s.idle(2)

    # the remaining path and the flag
    out = s.select(0xF)
    wanted = []
    for p in (18, 10, 0):
        wanted += hs.bits_of(0b0101, hs.ROOT_IR[p])
    check(out, wanted + hs.bits_of(0b0101, 4), "IR capture of the remaining path")
    s.select(0xF, {0: 1, 10: 1, 18: 1})
    bits, spans = hs.compose(s.root, [0], {p: [0] * 32 for p in (0, 10, 18)})
    out = s.scan_dr(bits)
    for p in (0, 10, 18):
        check(hs.value_of(hs.pick(out, spans, p)), 0x2000_0001 | p << 12, f"IDCODE {p}")
    check(status(s, [0, 10, 18])["status"][hs.ST_LINK_LOST], 1, "LINK_LOST captured")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST)
    s.apb_read(hs.REG_LINK)

    # power good low across the stop and released after TCK runs again
    s.delay(STOP_PS)
    s.ready(0, 18, 0)
    s.delay(STOP_PS)
    s.cycle(0)
    check(linked(s), [0, 10], "port 18 parked")
    s.idle(5)
    s.ready(0, 18, 1)
    s.idle(1)
    check(s.root.sync2[18], 0, "power good one edge after its rise")
    s.idle(1)
    check(s.root.sync2[18], 1, "power good at the second falling edge")
    s.idle(2)

    # the port comes back only when linked again, from reset
    check(linked(s), [0, 10], "port 18 stays parked")
    s.select(hs.IR_HUBNET)
    s.hubnet({0, 10, 18}, sib_status=1)
    s.idle(2)
    s.select(0xF, {18: 1})
    bits, spans = hs.compose(s.root, [0], {18: [0] * 32})
    check(hs.value_of(hs.pick(s.scan_dr(bits), spans, 18)), 0x2001_2001, "IDCODE 18")
    s.idle(2)
