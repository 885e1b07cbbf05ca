import cmb_model as cm


def build(t):
    hist = 1
    hash_ = t.cfg.first("hash") + 2
    huff = t.cfg.first("huff")

    # within one word: aggressor and victim in the same row
    t.coupling(hist, 3, 5, 3, 9, 0, 0)
    t.coupling(hist, 8, 40, 8, 2, 1, 2)
    t.coupling(hash_, 12, 0, 12, 63, 0, 1)
    t.coupling(huff, 4, 30, 4, 31, 1, 0)

    # across words, up and down the address order
    t.coupling(hist, 10, 0, 2, 0, 0, 2)
    t.coupling(hist, 1, 71, 13, 70, 1, 1)
    t.coupling(hash_, 2, 5, 9, 6, 0, 0)
    t.coupling(huff, 14, 35, 6, 1, 0, 2)
    t.coupling(huff, 5, 7, 11, 8, 1, 1)
    t.start(post_en=0)

    # the rerun goes first and is not analyzed, because the analyzed run is repaired
    t.run_unanalyzed([hist, hash_, huff], prog="up(w0) up(r0,w1,r1) down(r1,w0,r0) up(r0)",
                     lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15)
    t.run([hist, hash_, huff], lo=0, hi=15, phys=True)

    t.fence_check()
    t.read(cm.EVENT)
