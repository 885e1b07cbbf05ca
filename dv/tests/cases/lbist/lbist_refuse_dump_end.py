import cmb_lbist_model as lm
import cmb_lbist_stim as st

CONFIG = "mixed"
MAX_CYCLES = 400_000

VALID = 1 << 31
INFO_CARE = VALID | 0x7FF
RUN_CARE = st.ST_RUN_BUSY | st.ST_DUMP_BUSY


def program(t, seg, entry):
    for word, value in enumerate(entry.words()[:6]):
        t.write(st.ENTRY0 + 4 * word, value)
    t.write(st.RUN_CFG, seg | 1 << 8)


def start(t):
    t.write(st.CTRL, st.START)
    t.reference()


def run_status(t, seg, done):
    if done:
        return st.PASS | st.RS_DONE | seg << 8 | 1 << 16
    return st.RS_BUSY | seg << 8 | 1 << 16


def read_slice(t, index, bits):
    t.read(st.DUMP_INFO, VALID | index, INFO_CARE)
    t.read(st.DUMP0, bits & 0xFFFF_FFFF)
    t.read(st.DUMP1, bits >> 32 & 0xFF)


def finish(t, seg, entry):
    t.poll(st.RUN_STATUS, st.RS_DONE, st.RS_DONE, 2_000)
    t.read(st.RUN_STATUS, run_status(t, seg, True))
    t.read(st.RUN_SIG0, entry.signature)
    t.record(seg, st.PASS, entry.signature, 0)
    t.check_record(seg)
    t.read(st.DUMP_INFO, 0, VALID)
    t.write(st.EVENT, 0xFF)
    t.idle(30)


def emptied_before_release(t, seg, entry, dump):
    """A one-cell segment whose single slice is popped long before seg_iso_o falls
    (R is 16), so the run is decided in the cycle in which seg_iso_o falls and the
    request falls in the next, with RUN_STATUS and RUN_BUSY. DUMP_BUSY falls with
    seg_iso_o, so it reads clear at offset -1 of the request and RUN_BUSY at 0."""
    index, bits = dump[0]

    # the slice is read in the other passes, because R leaves only 19 cycles here
    def early_pop():
        t.poll(st.DUMP_INFO, VALID | 0x7FF, VALID | index, 500)
        t.write(st.DUMP_POP, 1)

    t.note("dump run emptied before its release")
    start(t)
    early_pop()
    t.learn("req", value=0, limit=2_000)
    finish(t, seg, entry)
    for offset in range(-3, 3):
        done = offset >= 0
        for action in ("status", "run_status", "start", "run_cfg"):
            t.note(f"{action} at offset {offset}")
            start(t)
            early_pop()
            t.place(offset)
            slot = 50 + offset
            if action == "status":
                busy = (0 if done else st.ST_RUN_BUSY) | (st.ST_DUMP_BUSY if offset < -1 else 0)
                t.read_keep(st.STATUS, slot, busy, RUN_CARE)
            elif action == "run_status":
                t.read(st.RUN_STATUS, run_status(t, seg, done))
            else:
                t.cond(slot, st.ST_RUN_BUSY, 0)
                if action == "start":
                    t.write_cond(st.CTRL, st.START, 0, 1)
                else:
                    t.write_cond(st.RUN_CFG, seg | 1 << 8 | 1 << 4, 0, 1)
            if action == "start" and done:
                early_pop()
            finish(t, seg, entry)
            if action == "start":
                t.read(st.EVENT, 0, st.EV_CMD_REJECT)
            elif action == "run_cfg":
                t.read(st.RUN_CFG, seg | 1 << 8 | (1 << 4 if done else 0))
                t.write(st.RUN_CFG, seg | 1 << 8)
    t.cond_both()


def ended_by_pop(t, seg, entry, dump):
    """The same run with its slice popped after seg_iso_o has fallen, so the pop
    ends the run. The FIFO is empty from the cycle after the pop acts, which
    decides the run, so RUN_STATUS shows it over from the second cycle after the
    pop. A transfer from the same port can follow the pop's pready_o in the third
    cycle at the earliest."""
    index, bits = dump[0]
    t.note("dump run ended by its last pop")
    for offset in range(3, 7):
        for action in ("status", "run_status", "start"):
            t.note(f"{action} at offset {offset} of the pop")
            start(t)
            t.wait_port("iso", seg, 1, limit=2_000)
            t.wait_port("iso", seg, 0, offset=4, limit=2_000)
            t.read(st.STATUS, st.ST_RUN_BUSY | st.ST_DUMP_BUSY, RUN_CARE)
            read_slice(t, index, bits)
            t.write_now(st.DUMP_POP, 1)
            t.reference()
            t.learn_cycles(0)
            t.place(offset)
            slot = 150 + offset
            if action == "status":
                t.read_keep(st.STATUS, slot, 0, RUN_CARE)
            elif action == "run_status":
                t.read(st.RUN_STATUS, run_status(t, seg, True))
            else:
                t.cond(slot, st.ST_RUN_BUSY, 0)
                t.write_cond(st.CTRL, st.START, 0, 1)

            # a START that was taken runs once more, and the slice is popped again
            if action == "start":
                t.poll(st.DUMP_INFO, VALID, VALID, 1_000)
                read_slice(t, index, bits)
                t.write(st.DUMP_POP, 1)
            finish(t, seg, entry)
            t.read(st.EVENT, 0, st.EV_CMD_REJECT)


def first_slice(t, seg, entry, dump):
    """DUMP_POP at each cycle around the arrival of the first slice of the unload:
    it pops exactly when a DUMP_INFO read at the same offset shows VALID."""
    t.note("DUMP_POP around the first slice")
    load = 5 + entry.gap + t.seg_len(seg) * entry.div
    first = load + 2 * entry.gap + 1 + entry.div - 1
    offsets = range(first - 2, first + 6)
    for offset in offsets:
        start(t)
        t.learn("iso", seg, 1, limit=2_000)
        t.place(offset)
        t.read_keep(st.DUMP_INFO, 250 + offset)
        drain(t, seg, entry, dump, None)
    for offset in offsets:
        t.note(f"DUMP_POP at offset {offset} of the isolation")
        start(t)
        t.learn("iso", seg, 1, limit=2_000)
        t.place(offset)
        t.cond(250 + offset, VALID, VALID)
        t.write(st.DUMP_POP, 1)
        t.read(st.EVENT, 0, st.EV_CMD_REJECT)
        drain(t, seg, entry, dump, 250 + offset)
    t.cond_both()


def drain(t, seg, entry, dump, slot):
    """Read and pop every slice left. With a slot, the head is one further on when
    the read kept there showed VALID, because the earlier pop took slice 0."""
    if slot is None:
        for index, bits in dump:
            t.poll(st.DUMP_INFO, VALID, VALID, 1_000)
            read_slice(t, index, bits)
            t.write(st.DUMP_POP, 1)
    else:
        for step in range(len(dump) - 1):
            t.poll(st.DUMP_INFO, VALID, VALID, 1_000)
            t.cond(slot, VALID, VALID)
            t.read_cond(st.DUMP_INFO, VALID | dump[step + 1][0], INFO_CARE,
                        VALID | dump[step][0], INFO_CARE)
            t.read_cond(st.DUMP0, dump[step + 1][1], 0xFFFF_FFFF, dump[step][1], 0xFFFF_FFFF)
            t.write(st.DUMP_POP, 1)
        t.read_cond(st.DUMP_INFO, 0, VALID, VALID | dump[-1][0], INFO_CARE)
        t.write(st.DUMP_POP, 1)
    finish(t, seg, entry)


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.monitor_clear()

    # the first request after the reset waits for QSC_TIMEOUT cycles of a low
    # acknowledge, which the later passes do not
    t.idle(80)

    seg = 1
    entry = t.entry(seg, patterns=2, dump=True, seed=0xD0E1_0001)
    dump = lm.run_test(t.cfg, seg, entry).dump
    program(t, seg, entry)
    emptied_before_release(t, seg, entry, dump)
    ended_by_pop(t, seg, entry, dump)

    seg = 0
    entry = t.entry(seg, patterns=1, div=8, dump=True, seed=0xD0E1_0002)
    dump = lm.run_test(t.cfg, seg, entry).dump
    program(t, seg, entry)
    first_slice(t, seg, entry, dump)
    t.outputs(err=0, fence=0, ready=1)
