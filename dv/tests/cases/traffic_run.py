import cmb_model as cm


def build(t):
    t.stuck(1, 40, 8, 1)
    t.stuck(16, 3, 63, 0)
    t.start(post_en=0)
    busy = [4, 5, 6, 7, 12, 13, 14, 15, 17, 19, 21, 23]
    for seed, m in enumerate(busy):
        t.traffic(m, seed=seed + 100, read_pct=45, write_pct=45 if m < 16 else 40)

    # runs next to the traffic
    t.run([0, 1, 2, 3, 16, 20], lo=0, hi=127)
    t.run([0, 1, 16], lo=30, hi=60, phys=True, stop=True, skip=1)
    t.run([8, 9, 10, 11, 18, 22], lo=1000, hi=1030)

    # engine accesses to a macro of the run are dropped, the others are served
    t.write(cm.PROTO_ERR, 0xFFFFFF)
    t.configure([0, 20], lo=0, hi=2047)
    t.launch()

    # the run launches only after its grant
    t.idle(24)
    t.eng_write(0, 5, 0xAB)
    t.eng_read(0, 5)
    t.eng_read(20, 7)
    t.eng_write(2, 5, 0xCD_1234)
    t.eng_read(2, 5)
    t.read(cm.PROTO_ERR)
    t.wait_run()
    t.check_results()
    t.check_regs([cm.PROTO_ERR, cm.EVENT])
    t.idle(500)
    t.traffic_check()
