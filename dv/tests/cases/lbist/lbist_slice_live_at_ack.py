import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 40_000


def build(t):
    t.boot()
    t.qsc_delay(4)
    entry = t.entry(0, patterns=1, seed=0x7A11_CE55, last=True)
    t.rom({0: [entry]})
    t.write(st.SEG_EN, 0b01)
    t.monitor_clear()

    # (flags before, flags from the change, cycles from the rise of the
    # acknowledge to the change); the flags seen at the acknowledge decide
    steps = [(0b01, 0b00, 0), (0b00, 0b01, 0), (0b01, 0b00, 1), (0b00, 0b01, 1),
             (0b01, 0b00, -1), (0b00, 0b01, -1)]
    tests = deferred = 0
    t.write(st.SLICE_PERIOD, 80)
    for before, after, offset in steps:
        t.live(before)
        t.live_at_ack(after, offset)
        seen = after if offset <= 0 else before
        if seen & 1:
            deferred += 1
            t.poll(st.DEFER_CNT, 0xFFFF, deferred, 2_000)
        else:
            tests += 1
            t.wait_tests(tests, 2_000)
        t.idle(8)
        t.read(st.DEFER_CNT, deferred)
    t.write(st.SLICE_PERIOD, 0)
    t.idle(200)

    t.tests(tests)
    for number in range(tests):
        t.check_test(number, 0, entry)
    t.record(0, st.PASS, entry.signature, 0)
    t.check_record(0)
    t.read(st.EVENT, st.EV_SLICE_DONE, 0xFF)
