import cmb_model as cm


def build(t):
    # the strap sets BUDGET at each reset release, 0 and values above eight select eight
    for strap in (0, 1, 5, 8, 9, 12, 15, 3):
        t.straps(post_en=0, budget=strap)
        t.reset()
        t.read(cm.BUDGET)
        t.boot()
        t.read(cm.BUDGET)
    t.write(cm.BUDGET, 6)
    t.read(cm.BUDGET)
