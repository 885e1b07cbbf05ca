def build(t):
    hist = 15
    hash_ = t.cfg.first("hash") + 3
    huff = t.cfg.first("huff") + 3
    t.stuck(hist, 2047, 3, 1)
    t.stuck(hist, 1023, 4, 0)
    t.stuck(hash_, 1023, 5, 1)
    t.stuck(huff, 511, 6, 1)
    t.stuck(huff, 0, 35, 0)
    t.start(post_en=0)

    # logical span of the deepest macro, the others ignore the rows past their depth
    t.run([hist, hash_, huff])
    t.run([hash_, huff], phys=True, lo=1000)
    t.run([hist, huff], phys=True, lo=2040)
