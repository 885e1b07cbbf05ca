import cmb_model as cm
import cmb_stim as cs

LONG = True

CLK_PS = 2084

# TCK half period in ps, phase of a rising TCK edge after a rising clk_i edge, and
# the stride through the rst_ni holds; the first takes every hold and counts
TCK = ((10000, 100, 1), (10417, 900, 6), (12500, 1700, 6))
TRST_OFFSETS = 4

# the power-on rst_ni is released this many cycles after the first status scan
POWER_ON_HOLD = 1500


def holds(half):
    """rst_ni holds from one scan up, which move the release across one scan of
    the two open segments in steps shorter than a TCK period"""
    step = (2 * half - 1) // CLK_PS
    scan = 70 * 2 * half // CLK_PS
    return range(scan, 2 * scan + step, step)


def build(t):
    t.straps(post_en=0)
    t.emit("tckidle", 4)

    # power-on, with the scans started while rst_ni is low
    t.tap_setup(True, True, False)
    t.link_scans(cs.LINK_POWER_ON, cs.LINK_TAKE, cm.SKIP, 0x3C5A, hold=POWER_ON_HOLD)
    t.boot()
    t.read(cm.SKIP)
    t.release()
    t.link_count()

    data = 0x1000
    for half, phase, stride in TCK:
        t.tck(half, 0)
        t.tck_align(phase)
        counted = stride == 1

        # rst_ni with no launch, a GO from the link wait, GOs until one is taken
        for hold in holds(half)[::stride]:
            t.link_scans(cs.LINK_RST, cs.LINK_WATCH, hold=hold)
        t.link_count(waits=int(counted))
        for hold in holds(half)[::stride]:
            data += 1
            t.link_scans(cs.LINK_RST, cs.LINK_EARLY, cm.SKIP, data, hold=hold)
        t.link_count(waits=int(counted), launches=int(counted))
        for hold in holds(half)[::stride]:
            data += 0x80
            t.link_scans(cs.LINK_RST, cs.LINK_RETRY, cm.SKIP, data, hold=hold)
        t.link_count()

        # a GO from the first capture with BUSY clear
        for hold in holds(half)[::8 * stride]:
            data += 1
            t.link_scans(cs.LINK_RST, cs.LINK_TAKE, cm.SKIP, data, hold=hold)
            t.read(cm.SKIP)
        t.boot()

        # trst_ni between scans at several TCK phases
        for k in range(TRST_OFFSETS):
            t.tck_align(100 + k * 2 * half // TRST_OFFSETS)
            t.link_scans(cs.LINK_TRST, cs.LINK_WATCH)
            t.link_scans(cs.LINK_TRST, cs.LINK_EARLY, cm.SKIP, data)
            t.link_scans(cs.LINK_TRST, cs.LINK_RETRY, cm.SKIP, data + 0x100)
            data += 1
            t.link_scans(cs.LINK_TRST, cs.LINK_TAKE, cm.SKIP, data)
            t.read(cm.SKIP)
        t.link_count()
