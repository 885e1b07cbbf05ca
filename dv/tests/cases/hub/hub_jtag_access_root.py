import cmb_hub_scan as hs

BENCH = "jtag"
LINKS = {1, 13}


def check(seen, wanted, what):
    if seen != wanted:
        raise hs.ModelError(f"{what}: model gives {seen}, expected {wanted}")


def access(s, go=0, write=0, addr=0, data=0):
    captured = s.hubnet(LINKS, sib_status=1, sib_access=1,
                        access=hs.access_bits(go, write, addr, data))
    return hs.hubnet_fields(s.root, captured)


def read(s, addr):
    access(s, 1, 0, addr)
    s.idle(hs.SETTLE)
    fields = access(s)
    return fields["access"], fields["status"]


def build(s):
    s.tms_reset()
    s.select(hs.IR_HUBNET)
    s.hubnet(LINKS, sib_status=1, sib_access=1)
    s.idle(hs.SETTLE)

    # ID through the bridge, with the status of a quiet loaded hub
    seg, status = read(s, hs.REG_ID)
    check(seg[:2], [0, 0], "BUSY and ACC_ERR")
    check(hs.value_of(seg[2:12]), hs.REG_ID >> 2, "address")
    check(hs.value_of(seg[12:]), hs.HUB_ID, "ID")
    check(status[hs.ST_TARGET_READY], 1, "TARGET_READY")
    check(status[hs.ST_READY], 1, "READY")
    check(status[hs.ST_SNAP_VALID], 1, "SNAP_VALID")

    # LINK as the repair side sees it
    seg, _ = read(s, hs.REG_LINK)
    check(hs.value_of(seg[12:]), sum(1 << p for p in LINKS), "LINK register")

    # a write, then its read back, and IRQ in the snapshot
    access(s, 1, 1, hs.REG_IRQ_EN, 0x1)
    s.idle(hs.SETTLE)
    seg, status = read(s, hs.REG_IRQ_EN)
    check(hs.value_of(seg[12:]), 0x1, "IRQ_EN")
    s.idle(hs.SETTLE)
    fields = access(s)
    check(fields["status"][hs.ST_IRQ], 1, "IRQ of LOAD_DONE")
    s.apb_write(hs.REG_IRQ_EN, 0)

    # an unmapped offset is refused
    seg, _ = read(s, 0x0FC)
    check(seg[1], 1, "ACC_ERR of a refused read")
    s.apb_read(hs.REG_EVENT, hs.EV_CMD_REJECT)
    seg, _ = read(s, hs.REG_ID)
    check(seg[1], 0, "ACC_ERR cleared by the next launch")

    # both SIBs closed again
    captured = s.hubnet(LINKS)
    check(len(captured), 19 + 2 + 16 + 44, "length with both SIBs open")
    check(len(s.hubnet(LINKS)), 19 + 2, "length with both SIBs closed")
    s.idle(2)
