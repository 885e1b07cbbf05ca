import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 100_000


def abort_at(t, seg, entry, cycle):
    """Abort a run from the entry registers so that it acts in cycle I + cycle
    (cycle >= 3)."""
    t.sw_start(seg, entry)
    t.wait_port("iso", seg, 1, offset=cycle - 3, limit=2_000)
    t.write(st.CTRL, st.ABORT)


def stop_after(t, seg, entry, cycle):
    """E relative to I and the strobes made for an abort acting in I + cycle."""
    if cycle < 5:
        return cycle, 0
    strobes = lm.strobe_cycles(t.cfg, seg, entry)
    done = [s for s in strobes if s < cycle]
    return strobes[len(done)] + 1, len(done) + 1


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 1
    entry = t.entry(seg, patterns=2, div=2, gap=1, seed=0xAB0A_AB0A)
    rom_entry = t.entry(seg, patterns=1, seed=0xAB0A_0001, last=True)
    t.rom({seg: [rom_entry]})
    t.monitor_clear()
    t.sw_run(seg, entry)
    tests = 1
    t.write(st.EVENT, 0xFF)

    # waiting for the acknowledge: no record, the late grant is given back
    t.qsc_delay(30)
    t.sw_start(seg, entry)
    t.wait_port("req", 1, 1, offset=5, limit=500)
    t.write(st.CTRL, st.ABORT)
    t.sw_finish(seg, entry, outcome=st.ABORTED, limit=10)
    t.mark("abort_waiting")
    t.wait_port("req", 0, 0, limit=100)
    t.qsc_window(req_to_ack=30, ack_to_fall=1)

    # in the cycle of the acknowledge
    t.qsc_delay(10)
    t.sw_start(seg, entry)
    t.wait_port("req", 1, 1, offset=7, limit=500)
    t.write(st.CTRL, st.ABORT)
    t.sw_finish(seg, entry, outcome=st.ABORTED, limit=100)
    t.qsc_window(req_to_ack=10, ack_to_fall=1)
    t.qsc_delay(2)
    t.check_record(seg)
    t.tests(tests)
    t.read(st.EVENT, st.EV_ABORTED | st.EV_RUN_DONE, 0xFF)
    t.write(st.EVENT, 0xFF)

    # while the entry is fetched from a slow ROM: no record, all six words answered
    t.rom_latency(8, 8)
    t.sw_start(seg, index=0)
    t.wait_port("ack", limit=500)
    t.write(st.CTRL, st.ABORT)
    t.sw_finish(seg, index=0, outcome=st.ABORTED, limit=200)
    t.mark("abort_fetching")
    t.idle(20)
    t.read(st.STATUS, 0, st.ST_WINDOW | st.ST_RUN_BUSY | st.ST_TEST_BUSY)
    t.rom_latency(1, 1)
    t.check_record(seg)
    t.tests(tests)

    # isolating, in the load, in a capture, on a strobe of the unload and on
    # the last strobe: the status is recorded as ABORTED, the signature stays
    for cycle in (3, 4, 5, 8, 12, 17, 20, 27, 41):
        t.note(f"abort_in_cycle_I+{cycle}")
        abort_at(t, seg, entry, cycle)
        t.sw_finish(seg, entry, outcome=st.ABORTED, limit=500)
        e, strobes = stop_after(t, seg, entry, cycle)
        t.check_release(tests, seg, e, strobes=strobes)
        if cycle < 5:
            t.mark("abort_isolating")
        elif cycle < lm.test_cycles(t.cfg, seg, entry)["B"][0]:
            t.mark("abort_load")
        else:
            t.mark("abort_patterns")
        t.record(seg, st.ABORTED, 0, 0)
        t.check_record(seg)
        t.read(st.SEG_SIG0(seg), entry.signature)
        t.read(st.RUN_SIG0, 0)
        t.idle(10)
        t.read(st.STATUS, 0, st.ST_WINDOW | st.ST_RUN_BUSY | st.ST_TEST_BUSY)
        t.read(st.EVENT, st.EV_ABORTED | st.EV_RUN_DONE, 0xFF)
        t.write(st.EVENT, 0xFF)
        tests += 1
        t.tests(tests)

    # past the last strobe the abort is ignored and the compare decides
    for cycle in (42, 44, 48):
        t.note(f"abort_in_cycle_I+{cycle}")
        abort_at(t, seg, entry, cycle)
        t.sw_finish(seg, entry)
        t.check_test(tests, seg, entry)
        t.mark("abort_past_last")
        t.read(st.EVENT, st.EV_RUN_DONE, 0xFF)
        t.write(st.EVENT, 0xFF)
        tests += 1

    # a dump run aborted past its last strobe keeps its outcome and flushes the FIFO
    dump = t.entry(seg, patterns=1, div=1, dump=True, seed=0xAB0A_D0D0)
    bad = t.entry(seg, patterns=1, div=1, dump=True, seed=0xAB0A_D0D1)
    bad.signature ^= 1
    depth = t.cfg.fifo_depth
    for case in (dump, bad):
        t.sw_start(seg, case)
        t.poll(st.DUMP_INFO, 1 << 31 | 0x7 << 16, 1 << 31 | depth << 16, 2_000)
        t.write(st.DUMP_POP, 1)
        t.wait_port("iso", seg, 0, limit=2_000)
        t.read(st.DUMP_INFO, 1 << 31 | depth << 16 | 1, 1 << 31 | 0x7 << 16 | 0x7FF)
        t.read(st.RUN_STATUS, st.RS_BUSY, 0x1F)
        t.write(st.CTRL, st.ABORT)
        t.sw_finish(seg, case, limit=200)
        t.read(st.DUMP_INFO, 0, 1 << 31 | 0x7 << 16)
        t.check_test(tests, seg, case, dump=True)
        tests += 1
    t.outputs(err=1, fence=1)
    t.read(st.EVENT, st.EV_RUN_DONE | st.EV_FAIL, 0xFF)
    t.tests(tests)
