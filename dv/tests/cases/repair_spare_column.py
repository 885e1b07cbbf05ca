import cmb_model as cm
from cmb_model import Repair

LONG = True


def build(t):
    hist, hash_, huff, many = 4, 17, 23, 12
    hist_width = t.cfg.hist_width
    hash_width = t.cfg.hash_width
    huff_width = t.cfg.huff_width

    # column 17 of macro 4 fails in three rows, so the repair needs the spare
    # column, whose cell in row 700 is stuck
    for row in (10, 200, 1500):
        t.stuck(hist, row, 17, 1)
    t.stuck(hist, 700, hist_width, 0)

    # the same on a hash-head macro, with the stuck spare column cell in a row
    # that a fuse entry already serves from spare row 0
    t.fuse(hash_, Repair(1, 300, 0, 0, 0, 0).word())
    for row in (5, 6, 900):
        t.stuck(hash_, row, 40, 0)
    t.stuck(hash_, 300, hash_width, 1)

    # two stuck spare column cells on a Huffman macro, three on history macro 12
    for row in (3, 4, 5):
        t.stuck(huff, row, 11, 0)
    t.stuck(huff, 100, huff_width, 1)
    t.stuck(huff, 200, huff_width, 0)
    for row in (600, 601, 602):
        t.stuck(many, row, 33, 1)
    for row in (7, 900, 1900):
        t.stuck(many, row, hist_width, 1)
    t.start(post_en=0)

    # macro 4: the spare column test records row 700, the re-analysis covers it
    # with spare row 0, the spare rows pass their test, then apply and retest
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([hist], lo=0, hi=2047)
    t.check_analysis([hist])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist, cm.FAIL_CNT0 + 4 * hist,
                  cm.MACRO_FAIL, cm.EVENT])
    t.fence_check()

    # the engine is served by the column entry and spare row 0
    for row, data in ((700, 0xFF_FFFF_FFFF_FFFF_FFFF), (10, 0x00_0000_0000_0000_0000),
                      (200, 0x5A_5A5A_5A5A_5A5A_5A5A), (701, 0x80_0000_0000_0000_0001)):
        t.eng_write(hist, row, data)
        t.eng_read(hist, row)
    t.eng_read(hist, 700)

    # macro 17: the spare column defect lies in a remapped row, so the
    # re-analysis keeps the proposal and no spare row is added
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([hash_], lo=0, hi=1023)
    t.check_analysis([hash_])
    t.check_regs([cm.REPAIR0 + 4 * hash_, cm.ORIGIN0 + 4 * hash_, cm.EVENT])
    t.fence_check()
    for row, data in ((300, 0xFFFF_FFFF_FFFF_FFFF), (5, 0x0000_0000_0000_0000),
                      (900, 0x0000_0100_0000_0000)):
        t.eng_write(hash_, row, data)
        t.eng_read(hash_, row)

    # macro 23: both bad rows of the spare column take a spare row each
    t.run([huff], lo=0, hi=511)
    t.check_analysis([huff])
    t.check_regs([cm.REPAIR0 + 4 * huff, cm.ORIGIN0 + 4 * huff])
    t.fence_check()

    # later runs over the repaired macros are clean
    t.run([hist, hash_, huff], lo=0, hi=2047)
    t.check_analysis([hist, hash_, huff])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.REPAIR0 + 4 * hash_, cm.REPAIR0 + 4 * huff])

    # macro 12: with three bad rows the spare column cannot be used, so the
    # re-analysis is unrepairable and stream 6 is fenced
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([many], lo=0, hi=2047)
    t.check_analysis([many])
    t.check_regs([cm.REPAIR0 + 4 * many, cm.ORIGIN0 + 4 * many, cm.EVENT])
    t.fence_check()
