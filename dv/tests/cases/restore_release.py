import cmb_model as cm


def build(t):
    hist, sibling = 5, 12
    restored = 1 << 31 | 77 << 20 | 1 << 7 | 30

    # a stuck cell under the row to be restored, and one under the column
    t.stuck(hist, 77, 9, 1)
    t.stuck(hist, 300, 30, 0)
    t.straps(post_en=0)
    t.reset()
    t.boot()

    # restore a repair and a fence while waiting for the release
    t.write(cm.REPAIR0 + 4 * hist, restored, err=0)
    t.write(cm.REPAIR0 + 4 * 16, 1 << 31 | 1024 << 20 & 0x7FF00000 | 1 << 7 | 65, err=1)
    t.write(cm.REPAIR0 + 4 * 20, 1 << 19 | 600 << 8, err=1)
    t.fence_set(1 << t.cfg.stream(sibling))
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist, cm.REPAIR0 + 4 * 16,
                  cm.ORIGIN0 + 4 * 16, cm.FENCE, cm.EVENT, cm.STATUS])
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.release()
    t.check_regs([cm.STATUS, cm.EVENT])
    t.fence_check()

    # the restored remap and column serve the engine
    for row, data in ((77, 0xFF_FFFF_FFFF_FFFF_FFFF), (300, 0x00_0000_0040_0000_0000),
                      (301, 0x55_AAAA_5555_AAAA_5555)):
        t.eng_write(hist, row, data)
        t.eng_read(hist, row)
    t.run([hist], lo=0, hi=2047)
    t.check_analysis([hist])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist])

    # the restored fence holds after RELEASE
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_write(sibling, 3, 0x1234)
    t.eng_read(sibling, 3)
    t.check_regs([cm.PROTO_ERR, cm.FENCE])

    # REPAIR writes are refused outside WAIT_RELEASE
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.REPAIR0 + 4 * hist, 0, err=1)
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.EVENT])
    t.fence_check()
