import cmb_model as cm

SMALL = True


def build(t):
    hist, huff = 0, t.cfg.first("huff")

    # a stuck row in a history and a Huffman macro, both repairable
    t.stuck(hist, 20, 3, 1)
    t.stuck(hist, 20, 12, 0)
    t.stuck(huff, 5, 2, 1)
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()

    # analysis, repair and retest before mem_ready_o
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL])
    for m in range(t.cfg.num_macros):
        t.check_regs([cm.REPAIR0 + 4 * m, cm.ORIGIN0 + 4 * m, cm.FAIL_CNT0 + 4 * m])
    t.check_analysis()
    t.fence_check()

    # the engine reads back what it wrote through the new remap
    t.eng_write(hist, 20, 0xA55A)
    t.eng_write(hist, 21, 0x1234)
    t.eng_read(hist, 20)
    t.eng_read(hist, 21)
    t.eng_write(huff, 5, 0xF0)
    t.eng_read(huff, 5)

    # traffic over the repaired rows and their neighbours
    t.traffic(hist, seed=11, read_pct=45, write_pct=45, lo=16, hi=24)
    t.traffic(huff, seed=12, read_pct=45, write_pct=45, lo=2, hi=8)
    t.idle(2000)
    t.traffic(hist, on=False)
    t.traffic(huff, on=False)
    t.idle(8)
    t.traffic_check()
    t.check_regs([cm.PROTO_ERR])
