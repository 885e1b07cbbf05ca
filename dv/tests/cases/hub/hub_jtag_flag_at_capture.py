import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def build(s):
    root = s.root
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({12}, sib_status=1)
    s.idle(hs.SETTLE)

    # power good of the linked port drops in the high phase of the
    # Capture-DR cycle, so LINK_LOST is set in the cycle of its capture
    s.select(hs.IR_HUBNET)
    bits = hs.compose(root, hs.hubnet_bits(root, {12}, sib_status=1))[0]
    s.walk([1, 0])
    check(root.state, hs.CAPTURE_DR, "state")
    s.pg_pulse(0, 12, width_ps=2_000)
    s.cycle(0)
    check(root.linked[12], 0, "port 12 parked at the Capture-DR falling edge")
    check(root.flag_bits[0], None, "LINK_LOST open in its own capture")
    # the port left the path at once, so the hub's own bits come out first
    captured = s.shift(bits)
    s.walk([1, 0])
    check(captured[:NPORT], [0] * NPORT, "LINK without port 12")

    # the flag is kept for the next capture, which clears it
    s.idle(2)
    captured = s.hubnet({12}, sib_status=1)
    check(hs.hubnet_fields(root, captured)["status"][hs.ST_LINK_LOST], 1, "LINK_LOST kept")
    s.idle(1)
    check(root.linked[12], 1, "port 12 linked again")
    captured = s.hubnet({12}, sib_status=1)
    check(hs.hubnet_fields(root, captured)["status"][hs.ST_LINK_LOST], 0, "LINK_LOST cleared")
    s.apb_read(hs.REG_EVENT, hs.EV_LINK_LOST)
    s.idle(2)
