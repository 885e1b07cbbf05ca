import cmb_model as cm


def build(t):
    t.straps(post_en=1, budget=8)
    # the fuse box answers in the fourth cycle of each request
    t.fuse_latency(3, 3)

    # the first POST gives the cycle of mem_ready_o after the release
    t.reset()
    t.boot(report=True)

    # in the second, the run is programmed during POST and started in the first
    # cycle with mem_ready_o high
    t.reset()
    t.configure([20], lo=0, hi=3)
    t.write(cm.IRQ_EN, cm.EV_RUN_DONE)
    t.boot(wait=False)
    t.write_at(t.event("mem_ready"), 0, cm.CTRL, cm.START)
    t.wait_run()
    t.check_results()
