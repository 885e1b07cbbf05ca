import cmb_model as cm


def build(t):
    hist, huff = 3, 21

    # a stuck row in a history and a Huffman macro, both repairable
    t.stuck(hist, 100, 5, 1)
    t.stuck(hist, 100, 40, 0)
    t.stuck(huff, 7, 2, 1)
    t.straps(post_en=1, budget=8)
    t.reset()
    t.boot()

    # spare test, apply and retest before mem_ready_o
    t.check_regs([cm.STATUS, cm.EVENT, cm.MACRO_FAIL])
    for m in (hist, huff, hist + 1, huff - 1):
        t.check_regs([cm.REPAIR0 + 4 * m, cm.ORIGIN0 + 4 * m, cm.FAIL_CNT0 + 4 * m])
    t.check_analysis([hist, huff, hist + 1])
    t.fence_check()

    # the engine reads back what it wrote through the new remap
    t.eng_write(hist, 100, 0xA5_5A5A_A5A5_5A5A_A5A5)
    t.eng_write(hist, 101, 0x12_3456_789A_BCDE_F012)
    t.eng_read(hist, 100)
    t.eng_read(hist, 101)
    t.eng_write(huff, 7, 0xF_0F0F_0F0F)
    t.eng_read(huff, 7)

    # traffic over the repaired row and its neighbours
    t.traffic(hist, seed=11, read_pct=45, write_pct=45, lo=96, hi=104)
    t.traffic(huff, seed=12, read_pct=45, write_pct=45, lo=4, hi=10)
    t.idle(3000)
    t.traffic(hist, on=False)
    t.traffic(huff, on=False)
    t.idle(8)
    t.traffic_check()
    t.check_regs([cm.PROTO_ERR])
