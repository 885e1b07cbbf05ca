import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def linked(s):
    return [p for p in range(NPORT) if s.root.linked[p]]


def status(s, links):
    s.select(hs.IR_HUBNET)
    return hs.hubnet_fields(s.root, s.hubnet(set(links), sib_status=1))["status"]


def update_then_drop(s, links, port, held):
    """Write links with port among them, drop its power good after the rising
    edge into Run-Test/Idle and hold it low across the falling edge there."""
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, set(links) | {port}, sib_status=1))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    s.cycle(1)
    s.cycle(0)
    check(s.root.state, hs.RTI, "state")
    s.ready(0, port, 0)
    s.idle(held)
    s.ready(0, port, 1)
    check(linked(s), sorted(links), f"port {port} refused")
    s.idle(3)


def build(s):
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({2, 9}, sib_status=1)
    s.idle(hs.SETTLE)
    status(s, [2, 9])
    s.apb_write(hs.REG_EVENT, hs.EV_LINK_LOST | hs.EV_LINK_REFUSED)

    # the same links and one more port whose power good is low at the edge
    for held in (1, 5):
        update_then_drop(s, [2, 9], 11, held)
        flags = status(s, [2, 9])
        check(flags[hs.ST_LINK_REFUSED], 1, "LINK_REFUSED")
        check(flags[hs.ST_LINK_LOST], 0, "no LINK_LOST")
        s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST | hs.EV_LINK_REFUSED)
        s.apb_write(hs.REG_EVENT, hs.EV_LINK_LOST | hs.EV_LINK_REFUSED)

    # new links in the same update
    update_then_drop(s, [13, 16, 18], 11, 3)
    flags = status(s, [13, 16, 18])
    check(flags[hs.ST_LINK_REFUSED], 1, "LINK_REFUSED with new links")
    check(flags[hs.ST_LINK_LOST], 0, "no LINK_LOST with new links")
    s.idle(2)
