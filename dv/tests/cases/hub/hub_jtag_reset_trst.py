import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19
LINKS = [2, 5, 11, 16]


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


def reset_done(s):
    check(linked(s), [], "parked by TRST")
    check(s.root.pending, [0] * NPORT, "pending links cleared")
    s.idle(3)
    check(len(s.select(0xF)), 4, "IR length")
    s.tms_reset()
    check(hs.value_of(s.scan_dr([0] * 32)), 0x1CB2_0001, "IDCODE")


def build(s):
    s.tms_reset()

    # TRST in the middle of a DR scan through the linked ports
    relink(s)
    s.select(0xF, {p: 1 for p in LINKS})
    s.walk([1, 0, 0])
    s.shift([1, 0] * 20, exit_shift=False)
    s.trst_pulse(3_000)
    check(s.root.state, hs.TLR, "host reset")
    check([s.root.ports[p].state for p in LINKS], [hs.TLR] * len(LINKS), "linked TAPs reset")
    check([s.root.port_trst(p) for p in range(NPORT)], [0] * NPORT, "port TRST")
    reset_done(s)

    # TRST in Shift-IR, held low for several TCK cycles that carry TMS
    relink(s)
    s.walk([1, 1, 0, 0])
    s.shift([1] * 7, exit_shift=False)
    s.trst(0)
    s.walk([1, 0, 1, 1, 0, 0])
    s.trst(1)
    reset_done(s)

    # TRST between Update-DR and Run-Test/Idle
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, set(LINKS)))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    s.cycle(1)
    s.trst_pulse(1_000)
    s.walk([0, 0])
    reset_done(s)
    s.idle(2)
