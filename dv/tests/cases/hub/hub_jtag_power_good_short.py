import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19
LINKS = [3, 8, 15]


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def linked(s):
    return [p for p in range(NPORT) if s.root.linked[p]]


def status(s, links):
    s.select(hs.IR_HUBNET)
    return hs.hubnet_fields(s.root, s.hubnet(set(links), sib_status=1))


def idcodes(s, ports):
    s.select(0xF, {p: 1 for p in ports})
    bits, spans = hs.compose(s.root, [0], {p: [0] * 32 for p in ports})
    out = s.scan_dr(bits)
    for p in ports:
        check(hs.value_of(hs.pick(out, spans, p)), 0x2000_0001 | p << 12, f"IDCODE {p}")


def build(s):
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet(set(LINKS), sib_status=1)
    s.idle(hs.SETTLE)
    fields = status(s, LINKS)
    check(fields["status"][hs.ST_LINK_LOST], 0, "LINK_LOST before")
    check(fields["link"], [int(p in LINKS) for p in range(NPORT)], "LINK before")
    s.idle(4)

    # a 3 ns pulse in the low phase of a Run-Test/Idle cycle with TCK running
    s.cycle(0, pulse=(0, 8, 6_000, 3_000))
    check(s.root.in_path(8), 0, "port 8 bypassed at once")
    check(linked(s), LINKS, "links before the next falling edge")
    s.cycle(0)
    check(linked(s), [3, 15], "port 8 parked at the next falling edge")
    check(s.root.lost, 1, "LINK_LOST")
    s.idle(3)

    # the remaining path scans correctly
    out = s.select(0xF)
    check(out, hs.bits_of(0b0101, hs.ROOT_IR[15]) + hs.bits_of(0b0101, hs.ROOT_IR[3])
          + hs.bits_of(0b0101, 4), "IR capture of the remaining path")
    idcodes(s, [3, 15])
    fields = status(s, [3, 15])
    check(fields["status"][hs.ST_LINK_LOST], 1, "LINK_LOST captured")
    check(fields["link"], [int(p in (3, 15)) for p in range(NPORT)], "LINK after")
    fields = status(s, [3, 15])
    check(fields["status"][hs.ST_LINK_LOST], 0, "LINK_LOST cleared by its capture")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST | hs.EV_LINK_REFUSED)
    s.apb_read(hs.REG_LINK)

    # a pulse on a parked port loses nothing
    s.cycle(0, pulse=(0, 9, 6_000, 3_000))
    s.idle(3)
    fields = status(s, [3, 15])
    check(fields["status"][hs.ST_LINK_LOST], 0, "no LINK_LOST for a parked port")

    # a pulse in the middle of a scan bypasses the port at once and parks it
    s.select(hs.IR_HUBNET)
    s.hubnet({3, 8, 15}, sib_status=1)
    s.idle(3)
    s.select(0xF, {3: 1, 8: 1, 15: 1})
    bits, spans = hs.compose(s.root, [0], {p: [0] * 32 for p in (3, 8, 15)})
    s.walk([1, 0, 0])
    s.shift(bits[:40], exit_shift=False)
    s.cycle(0, bits[40], pulse=(0, 3, 7_000, 2_000))
    s.shift(bits[41:])
    s.walk([1, 0])
    s.idle(2)
    check(linked(s), [8, 15], "port 3 parked")
    idcodes(s, [8, 15])
    fields = status(s, [8, 15])
    check(fields["status"][hs.ST_LINK_LOST], 1, "LINK_LOST of the scan")
    s.apb_write(hs.REG_EVENT, hs.EV_LINK_LOST)
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST)
    s.idle(2)
