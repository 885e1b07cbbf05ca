import cmb_model as cm


def build(t):
    hist = 0

    # a multi-bit row in wave 1, spare row 0 bad in column 7, and waves 2 to 12
    # rebinding the lanes before the repair runs
    t.stuck(hist, 300, 4, 1)
    t.stuck(hist, 300, 9, 1)
    t.spare_defect(hist, 0, 7, 1)
    t.straps(post_en=1, budget=2)
    t.reset()
    t.boot()

    # spare test, re-analysis on a rebuilt fail map, the entry on spare row 1
    t.check_regs([cm.STATUS, cm.EVENT, cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist,
                  cm.FAIL_CNT0 + 4 * hist, cm.MACRO_FAIL])
    t.check_analysis([hist, hist + 1])
    t.fence_check()

    # the engine is served by spare row 1
    t.eng_write(hist, 300, 0xFF_0000_FFFF_0000_FFFF)
    t.eng_read(hist, 300)
    t.eng_write(hist, 299, 0x01_2345_6789_ABCD_EF01)
    t.eng_read(hist, 299)
    t.eng_read(hist, 300)
