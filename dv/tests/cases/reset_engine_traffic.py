import cmb_model as cm

TRAFFIC = (2, 3, 8, 17, 21)


def build(t):
    t.start(post_en=0)
    t.tap_setup(True, True, False)

    # rst_ni at several points after the Update-DR of a TAP write, with APB reads
    # and engine traffic running, then an APB and a TAP access in the first cycle
    # after the release
    firsts = ((cm.ADDR_HI, 0x155, True), (cm.SKIP, 0x99, True), (cm.ID, 0, False),
              (cm.MASK, 0x3, True), (cm.CMP_MASK0, 0xF0F0, True))
    for i, pre in enumerate((0, 2, 5, 12, 40)):
        for seed, m in enumerate(TRAFFIC):
            t.traffic(m, seed=10 * i + seed + 1, read_pct=45, write_pct=45)
        t.idle(200)
        t.apb_background(cm.ID)
        if i % 2:
            t.reset_accesses(cm.MASK, tap_addr=cm.SKIP, tap_data=0x77, first=firsts[i], pre=pre)
        else:
            t.reset_accesses(cm.SKIP, 0x1234 + i, write=True, tap_addr=cm.SKIP, tap_data=0x77,
                             first=firsts[i], pre=pre)

        # the APB access was taken, the late TAP write was refused and the one in
        # flight was lost with the reset
        t.check_regs([cm.SKIP, cm.ADDR_HI, cm.MASK, cm.CMP_MASK0])
        t.boot()
        t.release()
        t.tap_status()
        t.tap_access(cm.SKIP)
        t.tap_access(cm.ADDR_LO, 0x21, write=True)
        t.read(cm.ADDR_LO)

        # words written since the reset read back
        t.eng_sequence(2, [("w", 100 + i, 0xAB_CDEF_0123_4567_89AB), ("r", 100 + i)])
        t.eng_sequence(17, [("w", 5, 0x1111_2222_3333_4444), ("r", 5)])
        t.engine_fill(4, 0, 127, seed=i + 3)
        t.engine_scan(4, 0, 127)
        for seed, m in enumerate(TRAFFIC):
            t.traffic(m, seed=10 * i + seed + 6, read_pct=45, write_pct=45)
        t.idle(500)
        for m in TRAFFIC:
            t.traffic(m, on=False)
        t.idle(8)
        t.traffic_check()
        t.check_regs([cm.STATUS, cm.EVENT, cm.PROTO_ERR])
