import cmb_model as cm


def spread(bits):
    """A MASK value with the given number of bits set, spread over all classes."""
    order = [0, 23, 16, 8, 20, 4, 19, 12, 1, 22, 17, 9, 21, 5, 18, 13, 2, 10, 6, 14, 3, 11, 7, 15]
    return sum(1 << m for m in order[:bits])


def build(t):
    t.start(post_en=0)
    for budget in range(16):
        t.write(cm.BUDGET, budget)
        t.read(cm.BUDGET)
    t.write(cm.BUDGET, 0x12)
    t.read(cm.BUDGET)
    for bits in range(25):
        t.write(cm.MASK, spread(bits))
        t.read(cm.MASK)
    t.read(cm.EVENT)

    # the same limits through the bridge
    for addr, value in ((cm.BUDGET, 0), (cm.BUDGET, 9), (cm.BUDGET, 8), (cm.BUDGET, 1),
                        (cm.MASK, spread(9)), (cm.MASK, spread(8)), (cm.MASK, 0)):
        t.tap_access(addr, value, write=True)
        t.tap_access(addr)
    t.check_regs([cm.BUDGET, cm.MASK, cm.EVENT])

    # a mask of eight macros runs
    t.run(spread(8), lo=0, hi=3)
