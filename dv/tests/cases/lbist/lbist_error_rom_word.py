import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.rom_latency(1, 4)
    seg = 1
    entries = [t.entry(seg, patterns=2, div=2, seed=0x600D_5EED),
               t.entry(seg, patterns=3, gap=2, seed=0x0DD5_EED5, last=True)]
    t.rom({seg: entries})
    t.monitor_clear()
    tests = 0

    # an error on any one of the six words, with the others answered late
    for index in range(len(entries)):
        for word in range(6):
            t.rom_error(seg, index, word, True)
            t.sw_run(seg, index=index)
            t.read(st.EVENT, st.EV_FAIL | st.EV_RUN_DONE, 0xFF)
            t.outputs(err=1, fence=1)
            t.read(st.STATUS, st.ST_ERR | st.ST_FENCE, st.ST_ERR | st.ST_FENCE | st.ST_TEST_BUSY)
            t.tests(tests)
            t.write(st.ERR, 0x3)
            t.write(st.EVENT, 0xFF)
            t.outputs(err=0, fence=0, irq=0)
            t.rom_error(seg, index, word, False)

        # the same entry without the error
        t.sw_run(seg, index=index)
        t.check_test(tests, seg, entries[index])
        tests += 1
        t.outputs(err=0, fence=0)

    # a slice that meets a ROM error is NOT_RUN and starts its list again
    t.write(st.SEG_EN, 1 << seg)
    t.rom_error(seg, 1, 5, True)
    t.write(st.SLICE_PERIOD, 200)
    t.wait_tests(tests + 1, 5_000)
    t.poll(st.EVENT, st.EV_FAIL, st.EV_FAIL, 2_000)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(20)
    t.record(seg, st.PASS, entries[0].signature, 0)
    t.record(seg, st.NOT_RUN, 0, 1)
    t.check_record(seg)
    t.read(st.SEG_STATUS(seg), 0, 0xF00)
    t.read(st.EVENT, st.EV_FAIL | st.EV_SLICE_DONE, st.EV_FAIL | st.EV_SLICE_DONE | st.EV_DEFER)
    t.read(st.DEFER_CNT, 0)
    t.outputs(err=1, fence=1)
    t.tests(tests + 1)

    # in POST the error ends the segment's list, and POST goes on
    t.write(st.ERR, 0x3)
    t.rom({0: [t.entry(0, patterns=1, seed=0x600D_0001),
               t.entry(0, patterns=2, seed=0x600D_0002, last=True)],
           seg: entries})
    for word in (0, 3, 5):
        t.rom_error(0, 1, word, True)
        t.rom_error(seg, 0, 5 - word, True)
        t.post()
        t.rom_error(0, 1, word, False)
        t.rom_error(seg, 0, 5 - word, False)
    t.post()
