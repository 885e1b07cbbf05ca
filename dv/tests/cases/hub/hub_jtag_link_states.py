import cmb_hub_scan as hs

BENCH = "jtag"
NPORT = 19


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def linked(s):
    return [p for p in range(NPORT) if s.root.linked[p]]


def steps(s, tms_bits, links, states=None):
    """TCK cycles that must leave the links alone, visiting the given states."""
    for tms in tms_bits:
        s.cycle(tms)
        check(linked(s), links, f"links in {hs.STATE_NAMES[s.root.state]}")
        if states is not None:
            states.add(s.root.state)


def shift_checked(s, bits, links, states):
    out = []
    for i, bit in enumerate(bits):
        out.append(s.cycle(int(i == len(bits) - 1), bit))
        check(linked(s), links, "links in a shift")
        states.add(s.root.state)
    return out


def change(s, old, new):
    """Write new pending links, then pass every state but Test-Logic-Reset
    and Run-Test/Idle before the links may change."""
    visited = set()
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, set(new)))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    steps(s, [1], old, visited)
    check(s.root.state, hs.UPDATE_DR, "state")

    # IR column, with a pause, loading HUBNET again through the old path
    steps(s, [1, 1, 0, 0], old, visited)
    ir = hs.ir_vector(s.root, hs.IR_HUBNET)
    out = shift_checked(s, ir[:3], old, visited)
    steps(s, [0, 1, 0], old, visited)
    out += shift_checked(s, ir[3:], old, visited)
    check(len(out), 4 + sum(hs.ROOT_IR[p] for p in old), "IR length of the old path")
    steps(s, [1], old, visited)

    # DR column with a pause, writing the same pending links again
    steps(s, [1, 0, 0], old, visited)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, set(new)))[0]
    captured = shift_checked(s, bits[:5], old, visited)
    steps(s, [0, 0, 1, 0], old, visited)
    captured += shift_checked(s, bits[5:], old, visited)
    steps(s, [1], old, visited)
    check(s.root.state, hs.UPDATE_DR, "state")
    missing = set(range(16)) - visited - {hs.TLR, hs.RTI}
    check(sorted(missing), [], "states not visited")

    # the first falling edge in Run-Test/Idle changes them
    s.cycle(0)
    check(linked(s), old, "links at the rising edge into Run-Test/Idle")
    s.cycle(0)
    check(linked(s), new, "links in Run-Test/Idle")


def build(s):
    s.tms_reset()
    old = [1, 4, 9]
    s.select(hs.IR_HUBNET)
    s.hubnet(set(old))
    s.idle(1)
    check(linked(s), old, "first links")

    for new in ([2, 4, 11, 17], [0, 18], [], [3, 5, 6, 7, 8, 10, 12, 13, 14, 15, 16]):
        change(s, old, new)
        out = s.select(0xF)
        check(len(out), 4 + sum(hs.ROOT_IR[p] for p in new), "IR length of the new path")
        old = new
        s.idle(2)

    # pending links that meet Test-Logic-Reset before Run-Test/Idle are dropped
    s.select(hs.IR_HUBNET)
    bits = hs.compose(s.root, hs.hubnet_bits(s.root, {0, 1, 2}))[0]
    s.walk([1, 0, 0])
    s.shift(bits)
    steps(s, [1, 1, 1, 1], old)
    check(s.root.state, hs.TLR, "state")
    s.idle(3)
    check(linked(s), [], "links after Test-Logic-Reset")
    check(len(s.select(0xF)), 4, "IR length after Test-Logic-Reset")
    s.idle(2)
