import cmb_model as cm

DROP = 4


def build(t):
    huff = 22
    t.start(post_en=0)
    t.live(cm.ALL_STREAMS)

    # the first slice takes the tables, so the rotation moves on to the streams
    t.qsc_clear()
    t.write(cm.SLICE_PERIOD, 50)
    t.idle(60)
    t.write(cm.SLICE_PERIOD, 0)
    t.window(0, True)
    t.qsc_log([(0, True)])

    # a run on a Huffman macro holds the handshake while a slice falls due, and a
    # second START is written at offsets around the cycle in which the handshake
    # becomes free. Written before that cycle the run goes first, and from it on
    # the slice goes first and the run waits for the next window.
    t.configure([huff], lo=0, hi=7)
    t.qsc_drop_delay(DROP)
    for offset in range(cm.NUM_STREAMS):
        due = (1 << offset, False)
        t.qsc_clear()
        t.launch()
        t.model.finish_run()
        err = t.model.write(cm.CTRL, cm.START)
        t.emit("wrqsc", offset, cm.CTRL, cm.START, err)
        t.write(cm.SLICE_PERIOD, 20)
        t.idle(30)
        t.write(cm.SLICE_PERIOD, 0)
        t.emit("wrqscwait")
        t.wait_run_polled(extra=200)
        t.check_results()
        t.window(*due)
        t.idle(100)
        run = (0, True)
        t.emit("qsceither", 3, *[streams | int(tables) << 8 for streams, tables in
                                 (run, run, due, run, due, run)])
        t.qsc_requests(3, 3)
    t.emit("qscswitch")
    t.qsc_drop_delay(0)
