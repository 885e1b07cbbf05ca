import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19
LINKS = [0, 7, 12, 18]


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def linked(s):
    return [p for p in range(NPORT) if s.root.linked[p]]


def relink(s):
    s.select(hs.IR_HUBNET)
    s.hubnet(set(LINKS))
    s.idle(1)
    check(linked(s), LINKS, "links")


def after_reset(s):
    check(s.root.state, hs.TLR, "state")
    check(s.root.port_trst(7), 0, "port TRST in Test-Logic-Reset")
    s.cycle(0)
    check(linked(s), [], "parked")
    check(s.root.port_trst(7), 0, "port TRST until the falling edge after leaving")
    s.cycle(0)
    check(s.root.port_trst(7), 1, "port TRST released")
    s.idle(2)
    check(len(s.select(0xF)), 4, "IR length")


def build(s):
    s.tms_reset()

    # from Run-Test/Idle
    relink(s)
    s.walk([1, 1, 1])
    after_reset(s)

    # from the middle of a DR scan through the linked ports
    relink(s)
    s.select(0xF, {p: 1 for p in LINKS})
    s.walk([1, 0, 0])
    s.shift([1] * 50, exit_shift=False)
    s.walk([1, 1, 1, 1, 1])
    after_reset(s)

    # from Pause-IR, after a long stay in Test-Logic-Reset
    relink(s)
    s.walk([1, 1, 0, 0, 0, 1, 0])
    check(s.root.state, hs.PAUSE_IR, "state")
    s.walk([1] * 12)
    after_reset(s)

    # pending links written just before the reset are dropped
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, set(LINKS)))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    s.walk([1, 1, 1, 1])
    check(s.root.state, hs.TLR, "state")
    after_reset(s)
    check(s.root.pending, [0] * NPORT, "pending links cleared")

    # IDCODE is selected again by the reset
    s.tms_reset()
    check(hs.value_of(s.scan_dr([0] * 32)), 0x1CB2_0001, "IDCODE after reset")
    s.idle(2)
