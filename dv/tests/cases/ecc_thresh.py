import cmb_model as cm


def build(t):
    huff, hash_, hist = 21, 17, 6
    t.stuck(huff, 5, 0, 1)
    t.straps(post_en=0)
    t.reset()
    t.boot()

    # events are counted before mem_ready_o, below the reset threshold
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.ecc_ce(2, 5)
    t.ecc_ce(hash_, 2)
    t.check_regs([cm.ECC_THRESH, cm.ECC_CNT0 + 4 * 2, cm.ECC_CNT0 + 4 * hash_, cm.EVENT])

    # threshold 0 counts without a trigger, saturating at 255
    t.write(cm.ECC_THRESH, 0)
    t.ecc_ce(8, 300, gap=0)
    t.check_regs([cm.ECC_CNT0 + 4 * 8, cm.EVENT])

    # a Huffman macro at three events is triggered by its fourth under a threshold
    # lowered to two: a slice of the tables finds the stuck cell and repairs it
    t.write(cm.ECC_THRESH, 4)
    t.read(cm.ECC_THRESH)
    t.release()
    t.qsc_clear()
    t.ecc_ce(huff, 3)
    t.check_regs([cm.ECC_CNT0 + 4 * huff, cm.EVENT])
    t.idle(2000)
    t.qsc_requests(0, 0)
    t.write(cm.ECC_THRESH, 2)
    t.ecc_ce(huff, 1)
    t.window(0, True)
    t.qsc_log([(0, True)])
    t.check_regs([cm.ECC_CNT0 + 4 * huff, cm.EVENT, cm.REPAIR0 + 4 * huff,
                  cm.ORIGIN0 + 4 * huff])
    t.check_analysis(range(16, 24))

    # an uncorrectable event on a history macro: a transparent pass over it at once
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.tt_start(tracked=[hist])
    t.ecc_ue(hist)
    t.tt_wait_passes(hist, 1, 16000)
    for m in range(hist):
        t.read_field(cm.TT_COUNT0 + 4 * m, 0, 16, 0, 0)
    t.tt_stop()
    t.check_regs([cm.ECC_CNT0 + 4 * hist])

    # an uncorrectable event on a hash-head macro keeps its count
    t.qsc_clear()
    t.ecc_ue(hash_)
    t.window(0, True)
    t.qsc_log([(0, True)])
    t.check_regs([cm.ECC_CNT0 + 4 * hash_, cm.EVENT])
