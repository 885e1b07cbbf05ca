import cmb_hub_scan as hs

BENCH = "jtag_child"
CHILD = 16


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def build(s):
    root = s.root
    child = root.ports[CHILD]
    s.tms_reset()

    # link the child and two root ports around it
    s.select(hs.IR_HUBNET)
    s.hubnet({3, CHILD, 18})
    s.idle(1)
    check(root.ir_path_length(), 4 + hs.ROOT_IR[3] + 4 + hs.ROOT_IR[18], "IR length")
    s.select(0xF, {3: 1, 18: 1, CHILD: (hs.IR_IDCODE, {})})
    bits, spans = hs.compose(root, [0], {3: [0] * 32, 18: [0] * 32, CHILD: ([0] * 32, {})})
    out = s.scan_dr(bits)
    check(hs.value_of(hs.pick(out, spans, CHILD, "own")), hs.CHILD_IDCODE, "child IDCODE")
    check(hs.value_of(hs.pick(out, spans, 3)), 0x2000_3001, "root port 3")
    check(hs.value_of(hs.pick(out, spans, 18)), 0x2001_2001, "root port 18")

    # the child links three of its ports
    for links in ([1], [0, 2, 4], [0, 1, 2, 3, 4], [3]):
        s.select(0xF, {CHILD: (hs.IR_HUBNET, {})})
        s.hubnet(set(links), child=CHILD)
        s.idle(1)
        check([q for q in range(5) if child.linked[q]], links, "child links")
        length = 4 + hs.ROOT_IR[3] + hs.ROOT_IR[18] + 4 + sum(hs.CHILD_IR[q] for q in links)
        out = s.select(0xF, {CHILD: (0xF, {})})
        check(len(out), length, "IR length two levels deep")

        # IDCODEs two levels deep, with the hubs and root ports in BYPASS
        s.select(0xF, {CHILD: (0xF, {q: 1 for q in links})})
        bits, spans = hs.compose(root, [0], {CHILD: ([0], {q: [0] * 32 for q in links})})
        out = s.scan_dr(bits)
        for q in links:
            check(hs.value_of(hs.pick(out, spans, CHILD, q)), 0x3000_0001 | q << 12,
                  f"child port {q}")

        # data registers two levels deep
        s.select(0xF, {CHILD: (0xF, {q: hs.DR_CODE for q in links})})
        data = {q: hs.bits_of(0x2D5A_1E3C >> q, hs.dr_length(q + 3)) for q in links}
        s.scan_dr(hs.compose(root, [0], {CHILD: ([0], data)})[0])
        bits, spans = hs.compose(root, [0], {CHILD: ([0], {q: [0] * len(data[q])
                                                           for q in links})})
        out = s.scan_dr(bits)
        for q in links:
            check(hs.pick(out, spans, CHILD, q), data[q], f"child data register {q}")

    # the root's reset reaches the child's ports through the child's TRST
    s.tms_reset()
    check(child.linked, [0] * 5, "child ports parked")
    check(root.linked, [0] * 19, "root ports parked")
    s.idle(2)
    check(len(s.select(0xF)), 4, "IR length")
    s.idle(2)
