import cmb_hub_scan as hs

BENCH = "jtag"


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def build(s):
    s.tms_reset()

    # IDCODE is selected by the reset
    check(hs.value_of(s.scan_dr([0] * 32)), 0x1CB2_0001, "IDCODE")
    check(hs.value_of(s.select(0xF)), 0b0101, "IR capture")

    # every code but IDCODE and HUBNET is a one-bit BYPASS capturing zero
    for code in (0x0, 0x2, 0x3, 0x4, 0x5, 0x6, 0x8, 0xA, 0xE, 0xF):
        s.select(code)
        check(s.scan_dr([1, 1, 0]), [0, 1, 1], f"BYPASS under {code:04b}")
    s.select(hs.IR_IDCODE)
    check(hs.value_of(s.scan_dr([1] * 32)), 0x1CB2_0001, "IDCODE selected by its code")

    # HUBNET with both SIBs closed: LINK and the two SIB bits
    s.select(hs.IR_HUBNET)
    captured = s.hubnet(set())
    check(len(captured), 19 + 2, "HUBNET length")
    check(captured, [0] * 21, "HUBNET capture")

    # a Pause-DR in the middle of a scan keeps the register
    s.walk([1, 0, 0])
    out = s.shift([0] * 10, exit_shift=False)
    s.walk([1, 0, 0, 0, 1, 0])
    out += s.shift([0] * 11)
    s.walk([1, 0])
    check(out, [0] * 21, "HUBNET across Pause-DR")
    s.idle(4)
