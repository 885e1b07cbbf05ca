import cmb_model as cm

LONG = True

PERIOD = 30000


def build(t):
    live = 1 << 2 | 1 << 5
    t.start(post_en=0)
    t.live(live)
    t.emit("qscchk", live, 1)
    for seed, m in enumerate((4, 5, 10, 11)):
        t.traffic(m, seed=seed + 60, read_pct=40, write_pct=40)

    # a rewrite of SLICE_PERIOD restarts the timer
    t.qsc_clear()
    t.write(cm.SLICE_PERIOD, PERIOD)
    t.read(cm.SLICE_PERIOD)
    t.idle(PERIOD - 10000)
    t.write(cm.SLICE_PERIOD, PERIOD)
    t.idle(PERIOD - 300)
    t.qsc_requests(0, 0)
    t.emit("qscwait", 1, 800)

    # the tables, then streams 0 to 7, then the tables; live streams move the rotation
    order = [(0, True)] + [(1 << s, False) for s in range(8)] + [(0, True)]
    for streams, tables in order:
        t.model.window_run(streams, tables)
    t.repair_notes()
    t.emit("qscwait", len(order), PERIOD * (len(order) + 1))
    t.qsc_log(order)
    t.emit("qscfree", 20000)

    # SLICE_PERIOD 0 stops the slices
    t.write(cm.SLICE_PERIOD, 0)
    t.idle(2 * PERIOD)
    t.qsc_requests(len(order), len(order))

    # a new period counts from its write, and the rotation goes on with stream 0
    t.qsc_clear()
    t.write(cm.SLICE_PERIOD, 8000)
    t.idle(7700)
    t.qsc_requests(0, 0)
    t.emit("qscwait", 1, 800)
    t.qsc_log([(1, False)])
    t.model.window_run(1, False)
    t.write(cm.SLICE_PERIOD, 0)
    t.emit("qscfree", 30000)
    t.idle(200)

    for m in (4, 5, 10, 11):
        t.traffic(m, on=False)
    t.idle(8)
    t.traffic_check()
    t.check_regs([cm.PROTO_ERR, cm.MACRO_FAIL])
