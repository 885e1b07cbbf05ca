import cmb_model as cm


def build(t):
    hash_ = t.cfg.first("hash") + 2
    huff = t.cfg.first("huff") + 1
    busy = (1, 4, 13)

    # multi-bit fails in three rows of a hash and a Huffman macro
    for row in (11, 22, 33):
        t.stuck(hash_, row, 7, 0)
        t.stuck(hash_, row, 8, 0)
        t.stuck(huff, row, 2, 1)
        t.stuck(huff, row, 3, 1)
    t.start(post_en=0)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 80, read_pct=45, write_pct=45)
    t.write(cm.EVENT, cm.EVENT_BITS)
    t.write(cm.IRQ_EN, cm.EV_FENCE)
    for m in busy:
        t.traffic(m, on=False)

    # the hash verdict fences every stream and the tables
    t.run([hash_], lo=0, hi=63)
    t.wait_analysis([hash_])
    t.check_analysis([hash_])
    t.fence_check()
    t.check_regs([cm.EVENT])
    t.check_irq()

    # cleared whole, every stream is fenced again by the next run with a retry each
    t.fence_clear(cm.ALL_STREAMS)
    t.write(cm.MCE, 1)
    t.write(cm.EVENT, cm.EV_FENCE)
    t.fence_check()
    t.eng_write(hash_ + 1, 9, 0x5555)
    t.eng_read(hash_ + 1, 9)
    t.run([hash_], lo=0, hi=63)
    t.wait_analysis([hash_])
    t.fence_check()
    t.check_regs([cm.EVENT])
    t.check_irq()

    # stream 6 alone cleared, which lifts the table fence: the Huffman verdict
    # fences the tables again and retries stream 6 only
    t.fence_clear(1 << 6)
    t.write(cm.MCE, 1)
    t.write(cm.EVENT, cm.EV_FENCE)
    t.fence_check()
    t.eng_read(hash_ + 1, 9)
    t.eng_read(12, 0)
    t.run([huff], lo=0, hi=63)
    t.wait_analysis([huff])
    t.check_analysis([huff])
    t.fence_check()
    t.check_regs([cm.EVENT])

    # every collar drops engine accesses again
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    for m in (0, 5, 12, hash_ + 1, huff + 1):
        t.eng_read(m, 9)
    t.check_regs([cm.PROTO_ERR])

    # the fence cleared, the traffic is served
    t.fence_clear(cm.ALL_STREAMS)
    t.fence_check()
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 90, read_pct=45, write_pct=45)
    t.idle(1000)
    for m in busy:
        t.traffic(m, on=False)
    t.idle(100)
    t.traffic_check()
