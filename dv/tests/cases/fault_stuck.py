def build(t):
    hist = 3
    hash_ = t.cfg.first("hash") + 1
    huff = t.cfg.first("huff") + 2
    t.stuck(hist, 5, 0, 1)
    t.stuck(hist, 9, 71, 0)
    t.stuck(hist, 9, 72, 1)
    t.stuck(hash_, 7, 64, 1)
    t.stuck(hash_, 3, 10, 0)
    t.stuck(huff, 2, 17, 0)
    t.stuck(huff, 2, 18, 0)
    t.start(post_en=0)

    # reruns go first and are not analyzed, because the analyzed run is repaired
    for macro in (hist, hash_, huff):
        t.run_unanalyzed([macro], lo=1, hi=12)

    # logical space leaves the spare column out, physical space shows it
    t.run([hist, hash_, huff], lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15, phys=True)
