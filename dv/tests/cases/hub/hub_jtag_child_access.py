import cmb_hub_scan as hs

BENCH = "jtag_child"
CHILD = 16


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def access(s, links, go=0, write=0, addr=0, data=0):
    captured = s.hubnet(links, sib_status=1, sib_access=1,
                        access=hs.access_bits(go, write, addr, data), child=CHILD)
    return hs.hubnet_fields(s.root.ports[CHILD], captured)


def read(s, links, addr):
    access(s, links, 1, 0, addr)
    s.idle(hs.SETTLE)
    fields = access(s, links)
    return fields["access"], fields["status"]


def build(s):
    root = s.root
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet({0, CHILD})
    s.idle(1)

    # open the child's SIBs and link two of its ports
    s.select(0xF, {CHILD: (hs.IR_HUBNET, {})})
    s.hubnet({1, 4}, sib_status=1, sib_access=1, child=CHILD)
    s.idle(hs.SETTLE)
    fields = access(s, {1, 4})
    check(fields["link"], [0, 1, 0, 0, 1], "child LINK")
    check(fields["status"][hs.ST_SNAP_VALID], 1, "child SNAP_VALID")
    check(fields["status"][hs.ST_READY], 1, "child READY")

    # the child's registers two levels deep
    seg, _ = read(s, {1, 4}, hs.REG_ID)
    check(seg[:2], [0, 0], "BUSY and ACC_ERR")
    check(hs.value_of(seg[12:]), hs.HUB_ID, "child ID")
    seg, _ = read(s, {1, 4}, hs.REG_LINK)
    check(hs.value_of(seg[12:]), 0b10010, "child LINK register")
    access(s, {1, 4}, 1, 1, hs.REG_IRQ_EN, 0x0A5)
    s.idle(hs.SETTLE)
    seg, _ = read(s, {1, 4}, hs.REG_IRQ_EN)
    check(hs.value_of(seg[12:]), 0x0A5, "child IRQ_EN")
    seg, _ = read(s, {1, 4}, 0x0FC)
    check(seg[1], 1, "ACC_ERR of a refused read")

    # the root's own register file is untouched
    s.apb_read(hs.REG_IRQ_EN)
    s.apb_read(hs.REG_LINK)
    s.idle(2)
