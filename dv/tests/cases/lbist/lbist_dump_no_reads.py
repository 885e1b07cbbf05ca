import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def start(t, seg, entry):
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.write(st.CTRL, st.START)


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 0
    depth = t.cfg.fifo_depth
    entry = t.entry(seg, patterns=3, div=2, gap=2, dump=True, seed=0xC0DE_D00D)
    dump = lm.run_test(t.cfg, seg, entry).dump
    t.monitor_clear()
    start(t, seg, entry)

    # nobody reads: the unload holds with a full FIFO, the window stays
    t.idle(2_000)
    t.read(st.RUN_STATUS, st.RS_BUSY, st.RS_BUSY | st.RS_DONE)
    busy = st.ST_RUN_BUSY | st.ST_WINDOW | st.ST_TEST_BUSY | st.ST_DUMP_BUSY
    t.read(st.STATUS, busy, busy)
    t.read(st.DUMP_INFO, 1 << 31 | depth << 16 | dump[0][0])
    t.tests(0)
    t.idle(2_000)
    t.read(st.DUMP_INFO, 1 << 31 | depth << 16 | dump[0][0])

    # every slice once and in order
    for position, (index, bits) in enumerate(dump):
        count = min(depth, len(dump) - position)
        t.read(st.DUMP_INFO, 1 << 31 | count << 16 | index)
        t.read(st.DUMP0, bits & 0xFFFF_FFFF)
        t.read(st.DUMP1, bits >> 32)
        t.write(st.DUMP_POP, 1)
        t.idle(4 * entry.div + 8)

    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 2_000)
    t.read(st.RUN_STATUS, st.PASS | st.RS_DONE | seg << 8 | 1 << 16)
    t.read(st.RUN_SIG0, entry.signature)
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
    t.read(st.STATUS, 0, busy)
    t.record(seg, st.PASS, entry.signature, 0)
    t.check_record(seg)
    t.check_test(0, seg, entry, dump=True)
    t.tests(1)

    # a pop of the empty FIFO is ignored
    t.write(st.DUMP_POP, 1)
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
    t.read(st.EVENT, st.EV_RUN_DONE, 0xFF)
