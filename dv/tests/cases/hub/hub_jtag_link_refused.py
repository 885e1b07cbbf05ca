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


def build(s):
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet(set(), sib_status=1)
    s.idle(hs.SETTLE)

    # a port without power good is never linked
    s.ready(0, 5, 0)
    s.idle(2)
    s.select(hs.IR_HUBNET)
    s.hubnet({2, 5, 9}, sib_status=1)
    s.idle(1)
    check(linked(s), [2, 9], "port 5 refused")
    check(s.root.pending[5], 0, "pending bit cleared")
    s.idle(3)
    flags = status(s, [2, 9])
    check(flags[hs.ST_LINK_REFUSED], 1, "LINK_REFUSED")
    check(flags[hs.ST_LINK_LOST], 0, "no LINK_LOST")
    check(status(s, [2, 9])[hs.ST_LINK_REFUSED], 0, "LINK_REFUSED cleared by its capture")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_REFUSED | hs.EV_LINK_LOST)
    s.apb_read(hs.REG_LINK)
    s.apb_write(hs.REG_EVENT, hs.EV_LINK_REFUSED)

    # power good rises in Update-DR: the first falling edge in Run-Test/Idle
    # is the second after the rise and still refuses
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, {2, 5, 9}, sib_status=1))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    s.cycle(1)
    s.ready(0, 5, 1)
    s.cycle(0)
    s.cycle(0)
    check(linked(s), [2, 9], "refused at the second falling edge")
    check(s.root.refused, 1, "LINK_REFUSED")

    # the same with one more edge links the port
    s.select(hs.IR_HUBNET)
    s.hubnet({2, 5, 9}, sib_status=1)
    s.idle(1)
    check(linked(s), [2, 5, 9], "port 5 linked")
    out = s.select(0xF)
    check(len(out), 4 + hs.ROOT_IR[2] + hs.ROOT_IR[5] + hs.ROOT_IR[9], "IR length")

    # power good falls before the falling edge that would link: the fall wins
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, {2, 5, 9, 13}, sib_status=1))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    s.cycle(1)
    s.cycle(0)
    s.pg_pulse(0, 13, width_ps=2_000)
    s.cycle(0)
    check(linked(s), [2, 5, 9], "port 13 refused")
    s.idle(3)
    flags = status(s, [2, 5, 9])
    check(flags[hs.ST_LINK_REFUSED], 1, "LINK_REFUSED of the meeting")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_REFUSED)
    s.idle(2)
