import cmb_model as cm


def build(t):
    hist = 12
    hash_ = t.cfg.first("hash") + 3
    huff = t.cfg.first("huff") + 1
    t.alias(hist, 3, 7)
    t.alias(hash_, 10, 2)
    t.alias(huff, 0, 15)
    t.alias(huff, 6, 5)
    t.start(post_en=0)

    # the rerun goes first and is not analyzed, because the analyzed run is repaired
    t.run_unanalyzed([hist, hash_, huff], prog="down(w1) up(r1,w0) down(r0,w1) up(r1)",
                     lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15, phys=True)

    t.fence_check()
    t.read(cm.EVENT)
