import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 200_000


def build(t):
    t.boot()
    t.qsc_delay(2)
    seg = 0
    entry = t.entry(seg, patterns=2, div=2, gap=2, seed=0x5EE9_0001, last=True)
    t.rom({seg: [entry]})
    t.sw_run(seg, index=0)
    t.write(st.EVENT, 0xFF)

    # The abort walks from the acknowledge through the fetch, the isolation and
    # into the load, one cycle at a time, for a ROM entry and for the entry
    # registers. Where it lands decides whether the status is recorded, so only
    # the outcome, the signature and the fail count of the record are checked.
    for latency in (1, 4):
        t.rom_latency(latency, latency)
        for from_regs in (False, True):
            for offset in range(24):
                t.note(f"abort_{offset}_cycles_after_the_acknowledge")
                if from_regs:
                    t.sw_start(seg, entry)
                else:
                    t.sw_start(seg, index=0)
                t.wait_port("ack", offset=offset, limit=2_000)
                t.write(st.CTRL, st.ABORT)
                if from_regs:
                    t.sw_finish(seg, entry, outcome=st.ABORTED, limit=400)
                else:
                    t.sw_finish(seg, index=0, outcome=st.ABORTED, limit=400)
                t.read(st.RUN_SIG0, 0)
                t.read(st.SEG_STATUS(seg), 0, 0xFFFF_0000)
                t.read(st.SEG_SIG0(seg), entry.signature)
                t.idle(30)
                t.read(st.STATUS, 0, st.ST_WINDOW | st.ST_RUN_BUSY | st.ST_TEST_BUSY)
                t.read(st.EVENT, st.EV_ABORTED | st.EV_RUN_DONE, 0xFF)
                t.write(st.EVENT, 0xFF)
    t.outputs(err=0, fence=0, ready=1)

    # nothing is left behind
    t.monitor_clear()
    t.sw_run(seg, index=0)
    t.check_test(0, seg, entry)
    t.sw_run(seg, entry)
    t.check_test(1, seg, entry)
