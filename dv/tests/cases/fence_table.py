import cmb_model as cm


def build(t):
    hash_ = t.cfg.first("hash") + 1
    huff = t.cfg.first("huff") + 2
    others = [0, 7, 15, t.cfg.first("hash"), hash_, t.cfg.first("huff"), huff, 23]

    # multi-bit fails in three rows of a hash and a Huffman macro, one cell of macro 3
    for row in (10, 20, 30):
        t.stuck(hash_, row, 4, 1)
        t.stuck(hash_, row, 5, 1)
        t.stuck(huff, row + 1, 30, 0)
        t.stuck(huff, row + 1, 33, 0)
    t.stuck(3, 12, 8, 1)
    t.start(post_en=0)
    t.eng_write(16, 5, 0xAAAA_5555_0000_FFFF)
    t.eng_write(0, 9, 0x77)

    # stream 5 is fenced already, so it gets no retry
    t.fence_set(1 << 5)
    t.run([hash_], lo=0, hi=63)
    t.wait_analysis([hash_])
    t.fence_check()
    t.check_analysis([hash_])
    t.check_regs([cm.EVENT])

    # every collar drops engine accesses
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_write(16, 5, 0x1234)
    t.eng_write(0, 9, 0x99)
    for m in others:
        t.eng_read(m, 5)
    t.check_regs([cm.PROTO_ERR])

    # March runs still test fenced macros, which stay fenced
    t.run([3, 18, 21], lo=0, hi=63)
    t.wait_analysis([3, 18, 21])
    t.check_analysis([3, 18, 21])
    t.eng_read(3, 12)
    t.eng_read(18, 0)
    t.fence_check()

    # FENCE_CLR of one stream lifts the table fence
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.fence_clear(1 << 0)
    t.fence_check()
    t.eng_read(16, 5)
    t.eng_read(0, 9)
    t.eng_read(20, 40)
    t.eng_read(2, 9)
    t.read(cm.PROTO_ERR)
    t.traffic(17, seed=3, read_pct=45, write_pct=45)
    t.traffic(22, seed=4, read_pct=45, write_pct=45)
    t.traffic(1, seed=5, read_pct=45, write_pct=45)
    t.traffic(4, seed=6, read_pct=45, write_pct=45)
    t.idle(1500)
    for m in (17, 22, 1, 4):
        t.traffic(m, on=False)
    t.traffic_check()

    # a Huffman verdict fences the tables and stream 0 again
    t.write(cm.MCE, 1)
    t.run([huff], lo=0, hi=63)
    t.wait_analysis([huff])
    t.fence_check()
    t.check_analysis([huff])
    t.fence_clear(0xFF)
    t.fence_check()
    t.eng_read(16, 5)
    t.check_regs([cm.EVENT, cm.PROTO_ERR])
