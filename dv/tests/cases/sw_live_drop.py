import cmb_model as cm


def build(t):
    t.start(post_en=0)
    live = 1 << 1 | 1 << 6
    t.live(live)
    t.emit("qscchk", live, 1)
    t.idle(16)

    # engine traffic on the live streams goes on through the runs
    for seed, m in enumerate((2, 3, 12, 13)):
        t.traffic(m, seed=seed + 30, read_pct=40, write_pct=40)

    # macro 2 is dropped from the run and reported
    t.run([2, 4, 5, 17], lo=0, hi=255)
    t.check_regs([cm.DROPPED, cm.ANA0 + 4 * 2, cm.FAIL_CNT0 + 4 * 2])

    # a mask entirely live ends without a launch
    t.configure([2, 3, 12], lo=0, hi=63)
    t.launch()
    t.wait_run()
    t.check_results([])
    t.check_regs([cm.DROPPED])

    # a START clears DROPPED
    t.run([4], lo=0, hi=15)
    t.check_regs([cm.DROPPED])
    for m in (2, 3, 12, 13):
        t.traffic(m, on=False)
    t.idle(8)
    t.traffic_check()
    t.check_regs([cm.PROTO_ERR])
