import cmb_hub_scan as hs

BENCH = "jtag_child"
CHILD = 16


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def child_status(s, links):
    s.select(0xF, {CHILD: (hs.IR_HUBNET, {})})
    captured = s.hubnet(links, sib_status=1, child=CHILD)
    return hs.hubnet_fields(s.root.ports[CHILD], captured)


def build(s):
    root = s.root
    child = root.ports[CHILD]
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({CHILD, 17}, sib_status=1)
    s.idle(1)
    child_status(s, {0, 2, 3})
    s.idle(hs.SETTLE)

    # a short pulse on a child port with TCK running
    s.cycle(0, pulse=(1, 2, 6_000, 3_000))
    s.idle(3)
    check([q for q in range(5) if child.linked[q]], [0, 3], "child port 2 parked")
    fields = child_status(s, {0, 3})
    check(fields["status"][hs.ST_LINK_LOST], 1, "child LINK_LOST")
    check(fields["link"], [1, 0, 0, 1, 0], "child LINK")
    s.select(0xF, {CHILD: (0xF, {0: 1, 3: 1})})
    bits, spans = hs.compose(root, [0], {CHILD: ([0], {0: [0] * 32, 3: [0] * 32})})
    out = s.scan_dr(bits)
    check(hs.value_of(hs.pick(out, spans, CHILD, 0)), 0x3000_0001, "child port 0")
    check(hs.value_of(hs.pick(out, spans, CHILD, 3)), 0x3000_3001, "child port 3")

    # the child hub itself loses power good while TCK is stopped: it is
    # reset through its TRST and parks its own ports
    s.pg_pulse(0, CHILD, width_ps=3_000, stopped_ps=300_000)
    s.idle(3)
    check(root.linked[CHILD], 0, "child parked")
    check(child.linked, [0] * 5, "child ports parked by its reset")
    s.select(hs.IR_HUBNET)
    fields = hs.hubnet_fields(root, s.hubnet({17}, sib_status=1))
    check(fields["status"][hs.ST_LINK_LOST], 1, "root LINK_LOST")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST)
    check(len(s.select(0xF)), 4 + hs.ROOT_IR[17], "IR length")
    s.idle(2)
