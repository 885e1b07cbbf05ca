import random

import cmb_model as cm


def build(t):
    rng = random.Random(11)
    hist, sibling = 6, 7
    stream = 1 << t.cfg.stream(hist)
    width = t.cfg.hist_width
    busy = [0, 3, 9, 12, 16, 21]

    # macro 6 has three must-repair rows, macro 7 holds data under the tester
    for row in (10, 20, 30):
        t.stuck(hist, row, 1, 1)
        t.stuck(hist, row, 2, 1)
    t.start(post_en=0)
    for row in range(512):
        value = rng.getrandbits(width)
        t.poke(sibling, row, value | (value >> (width - 1) & 1) << width)
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 70, read_pct=45, write_pct=45 if m < 16 else 40)

    # the tester is on macro 7 when the run on macro 6 fences the stream
    t.tt_start(0, 2047, target=sibling)
    t.poll(cm.TT_STATUS, 0x1F1, 1 | sibling << 4, 400)
    t.configure([hist], lo=0, hi=63)
    t.launch()
    t.read_field(cm.TT_STATUS, 4, 5, sibling, sibling)
    t.read_field(cm.TT_STATUS, 16, 11, 0, 300)
    t.wait_run()
    t.wait_analysis([hist])
    t.check_results()
    t.check_analysis([hist])
    t.fence_check()

    # the tester has left the stream and passes over both macros
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | sibling << 4, 200)
    t.read_never(cm.TT_STATUS, 0x1F1, 1 | hist << 4, 200)
    t.read_field(cm.TT_COUNT0 + 4 * sibling, 0, 16, 0, 0)
    t.snap(cm.TT_COUNT0 + 4 * sibling)
    t.snap(cm.TT_COUNT0 + 4 * hist)
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.eng_read(sibling, 0)
    t.eng_read(hist, 40)
    t.read(cm.PROTO_ERR)
    t.idle(3000)
    t.same(cm.TT_COUNT0 + 4 * sibling)
    t.same(cm.TT_COUNT0 + 4 * hist)
    t.read_field(cm.TT_STATUS, 0, 1, 1, 1)
    t.tt_stop()
    for m in busy:
        t.traffic(m, on=False)
    t.traffic_check()

    # macro 7 holds its data after the fence is lifted, never ~D
    t.fence_clear(stream)
    t.fence_check()
    for row in range(512):
        t.eng_read(sibling, row)
    t.check_regs([cm.EVENT])
