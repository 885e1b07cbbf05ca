import cmb_model as cm


def build(t):
    t.start(post_en=0)
    m = 5
    t.traffic(m, seed=11, read_pct=50, write_pct=50)
    t.port_check([m])

    # half of the slots idle at random, then every other cycle idle
    t.tt_pass_time(m)
    t.tt_stop()
    t.tt_counts([m])
    t.traffic_pattern(m)
    t.tt_pass_time(m)
    t.tt_stop()
    t.tt_counts([m])
    t.idle(100)
    t.traffic_check()
