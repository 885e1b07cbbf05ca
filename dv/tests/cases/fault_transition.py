def build(t):
    hist = 6
    hash_ = t.cfg.first("hash")
    huff = t.cfg.first("huff") + 3
    t.transition(hist, 4, 12, 1)
    t.transition(hist, 11, 70, 0)
    t.transition(hash_, 0, 63, 1)
    t.transition(hash_, 6, 64, 0)
    t.transition(huff, 7, 0, 0)
    t.transition(huff, 9, 35, 1)
    t.start(post_en=0)

    # a write-only element after w1 never sees the falling fault; this run goes
    # first and is not analyzed, because the analyzed run below is repaired
    t.run_unanalyzed([hist, hash_, huff], prog="up(w1) up(r1) up(w0) down(r0)", lo=2, hi=13)

    t.run([hist, hash_, huff], lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15, phys=True)
