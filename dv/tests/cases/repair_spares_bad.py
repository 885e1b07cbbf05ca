import cmb_model as cm


def build(t):
    hist, huff = 9, 21
    hist_width = t.cfg.hist_width
    huff_width = t.cfg.huff_width

    # history macro 9: column 60 fails in three rows, the spare column is stuck
    # in row 1200, spare row 0 is bad in column 2 and spare row 1 in column 60
    for row in (30, 31, 1000):
        t.stuck(hist, row, 60, 0)
    t.stuck(hist, 1200, hist_width, 1)

    # Huffman macro 21: column 9 fails in three rows, the spare column is stuck
    # in row 50, and both spare rows are bad outside column 9
    for row in (2, 77, 400):
        t.stuck(huff, row, 9, 1)
    t.stuck(huff, 50, huff_width, 1)
    t.start(post_en=0)
    t.spare_defect(hist, 0, 2, 1)
    t.spare_defect(hist, 1, 60, 0)
    t.spare_defect(huff, 0, 3, 1)
    t.spare_defect(huff, 1, 20, 0)

    # macro 9: the column test finds row 1200 and the re-analysis takes spare
    # row 0 for it; the spare row test finds both rows bad, and the second
    # re-analysis moves row 1200 to spare row 1, whose bad cell lies in the
    # column that now carries no data
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.IRQ_EN, cm.EV_FENCE)
    t.run([hist], lo=0, hi=2047)
    t.check_analysis([hist])
    t.check_regs([cm.REPAIR0 + 4 * hist, cm.ORIGIN0 + 4 * hist, cm.EVENT])
    t.fence_check()
    t.check_irq()
    for row, data in ((1200, 0xFF_FFFF_FFFF_FFFF_FFFF), (30, 0x00_0000_0000_0000_0000),
                      (1000, 0x10_0000_0000_0000_0000)):
        t.eng_write(hist, row, data)
        t.eng_read(hist, row)

    # macro 21: the same steps, but no spare row can serve row 50 with column 9
    # as the column entry, so the second re-analysis is unrepairable and the
    # table fence closes every stream
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.run([huff], lo=0, hi=511)
    t.check_analysis([huff])
    t.check_regs([cm.REPAIR0 + 4 * huff, cm.ORIGIN0 + 4 * huff, cm.MACRO_FAIL,
                  cm.FAIL_CNT0 + 4 * huff])
    t.fence_check()
    t.check_irq()
    t.read(cm.EVENT)

    # fenced collars drop engine accesses
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_write(huff, 50, 0x1_2345_6789)
    t.eng_read(huff, 50)
    t.eng_read(hist, 1200)
    t.check_regs([cm.PROTO_ERR])
