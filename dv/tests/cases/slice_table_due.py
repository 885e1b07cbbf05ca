import cmb_model as cm

PERIOD = 100


def build(t):
    opener, table = 14, 18
    t.start(post_en=0)
    t.live(cm.ALL_STREAMS)
    t.configure([opener], lo=0, hi=7)

    # a software run keeps the handshake busy while the slice timer and an
    # uncorrectable event of a hash-head macro fall due, at offsets that put the
    # event on either side of the expiry. The table test goes first, and the
    # tables' own slice is served by the same window.
    rotation = [(0, True)] + [(1 << s, False) for s in range(cm.NUM_STREAMS)]
    for i, offset in enumerate(range(-5, 5)):
        due = rotation[i % len(rotation)]
        t.qsc_clear()
        t.emit("qschold", 1)
        t.launch()
        t.write(cm.SLICE_PERIOD, PERIOD)
        t.idle(PERIOD + offset)
        t.ecc_ue(table)
        t.idle(10)
        t.write(cm.SLICE_PERIOD, 0)
        t.emit("qschold", 0)
        t.wait_run()
        t.check_regs([cm.STATUS, cm.DROPPED])
        t.window(0, True)
        expected = [(1 << t.cfg.stream(opener), False), (0, True)]
        if due != (0, True):
            t.window(*due)
            expected.append(due)
        t.idle(200)
        t.qsc_log(expected)
        t.qsc_requests(len(expected), len(expected))
        t.check_regs([cm.ECC_CNT0 + 4 * table, cm.EVENT])

    # with the handshake free, the first to fall due is requested at once, so as
    # the event moves across the expiry the table test goes from first to second,
    # exactly once.
    for stream, offset in enumerate(range(-6, 2)):
        due = (1 << stream, False)
        t.qsc_clear()
        t.write(cm.SLICE_PERIOD, PERIOD)
        t.idle(PERIOD + offset)
        t.ecc_ue(table)
        t.idle(10)
        t.write(cm.SLICE_PERIOD, 0)
        t.window(0, True)
        t.window(*due)
        t.idle(200)
        tables = (0, True)
        t.emit("qsceither", 2, *[streams | int(tables_bit) << 8 for streams, tables_bit in
                                 (tables, due, due, tables)])
        t.qsc_requests(2, 2)
    t.emit("qscswitch")
    t.check_analysis(range(16, 24), notes=False)
