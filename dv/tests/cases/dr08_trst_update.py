import cmb_model as cm


def build(t):
    t.start(post_en=0)
    t.write(cm.SKIP, 0x40)

    # TRST from the edge into Update-DR to two and a half TCK periods later
    for i, delay in enumerate(range(0, 50001, 2500)):
        old = t.model.regs[cm.SKIP]
        new = 0x100 + i
        t.tap_write_trst(cm.SKIP, new, delay)
        t.read_either(cm.SKIP, old, new)
        t.write(cm.SKIP, new)
        t.tap_access(cm.SKIP)
    t.read(cm.EVENT)
