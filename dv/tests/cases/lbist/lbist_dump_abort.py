import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 60_000


def start(t, seg, entry):
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)
    t.write(st.CTRL, st.START)


def aborted(t, seg):
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 500)
    t.read(st.RUN_STATUS, st.ABORTED | st.RS_DONE | seg << 8 | 1 << 16)
    t.read(st.RUN_SIG0, 0)
    t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
    t.idle(40)
    busy = st.ST_RUN_BUSY | st.ST_WINDOW | st.ST_TEST_BUSY | st.ST_DUMP_BUSY
    t.read(st.STATUS, 0, busy)
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_ABORTED, 0xFF)
    t.write(st.EVENT, 0xFF)
    t.record(seg, st.ABORTED, 0, 0)
    t.check_record(seg)
    t.read(st.SEG_SIG0(seg), t.records[seg].signature)


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 0
    depth = t.cfg.fifo_depth
    plain = t.entry(seg, patterns=2, div=2, seed=0x0F0F_3C3C)
    entry = t.entry(seg, patterns=2, div=4, gap=3, dump=True, seed=0xA5A5_1234)
    dump = lm.run_test(t.cfg, seg, entry).dump
    t.monitor_clear()
    t.sw_run(seg, plain)
    t.write(st.EVENT, 0xFF)

    # abort with the FIFO full and nothing read
    start(t, seg, entry)
    t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | depth << 16, 2_000)
    t.idle(50)
    t.write(st.IRQ_EN, st.EV_ABORTED)
    t.write(st.CTRL, st.ABORT)
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 500)
    t.outputs(irq=1)
    aborted(t, seg)
    t.outputs(irq=0)
    t.write(st.IRQ_EN, 0)
    t.tests(2)

    # an abort in a known cycle of the stall: the stalled cycle stands for
    # the stopping strobe, so the release starts in the next one
    length = t.seg_len(seg)
    made = length * entry.patterns + depth
    held = lm.strobe_cycles(t.cfg, seg, entry)[made]
    for wait in (1, 7, 30):
        t.monitor_clear()
        start(t, seg, entry)
        t.wait_port("iso", seg, 1, offset=held + wait - 3, limit=2_000)
        t.write(st.CTRL, st.ABORT)
        aborted(t, seg)
        t.check_release(0, seg, held + wait + 1, strobes=made)
        t.mark("abort_stalled")
    t.monitor_clear()

    # abort after two slices have been read, stalled again
    start(t, seg, entry)
    t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | depth << 16, 2_000)
    for index, bits in dump[:2]:
        t.read(st.DUMP_INFO, 1 << 31 | index, 1 << 31 | 0x7FF)
        t.read(st.DUMP0, bits & 0xFFFF_FFFF)
        t.write(st.DUMP_POP, 1)
        t.idle(20)
    t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | depth << 16, 500)
    t.read(st.DUMP_INFO, 1 << 31 | depth << 16 | dump[2][0])
    t.idle(20)
    t.write(st.CTRL, st.ABORT)
    aborted(t, seg)
    t.tests(1)

    # the handshake and the segment are free: a full dump run passes
    start(t, seg, entry)
    t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 2_000)
    for index, bits in dump:
        t.poll(st.DUMP_INFO, 1 << 31, 1 << 31, 500)
        t.read(st.DUMP_INFO, 1 << 31 | index, 1 << 31 | 0x7FF)
        t.read(st.DUMP0, bits & 0xFFFF_FFFF)
        t.read(st.DUMP1, bits >> 32)
        t.write(st.DUMP_POP, 1)
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 2_000)
    t.read(st.RUN_STATUS, st.PASS | st.RS_DONE | seg << 8 | 1 << 16)
    t.read(st.RUN_SIG0, entry.signature)
    t.record(seg, st.PASS, entry.signature, 0)
    t.check_record(seg)
    t.check_test(1, seg, entry, dump=True)
    t.tests(2)
    t.outputs(err=0, fence=0, ready=1)
