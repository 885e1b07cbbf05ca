import cmb_lbist_stim as st

CONFIG = "small"
MAX_CYCLES = 400_000

OFFSETS = range(-3, 3)
TIMEOUT = 24
RUN_CARE = st.ST_RUN_BUSY | st.ST_LOGIC_READY
STATUS_CARE = 0x1F | 0x7 << 8 | 0xF << 12 | 1 << 16


class Kind:
    """One way for a software run to end. start() writes START and takes the
    reference at it, and the end shows in RUN_STATUS from the cycle that learn()
    takes, plus shift."""

    def __init__(self, t, name, seg, outcome, entry=None, index=None, shift=0):
        self.t = t
        self.name = name
        self.seg = seg
        self.outcome = outcome
        self.entry = entry
        self.index = index
        self.shift = shift
        self.from_regs = entry is not None
        self.waiting = outcome == st.DEFERRED

    @property
    def cfg(self):
        return self.seg | (1 << 8 if self.from_regs else self.index << 4)

    def program(self):
        t = self.t
        words = self.entry.words()[:6] if self.from_regs else [0] * 6
        for word, value in enumerate(words):
            t.write(st.ENTRY0 + 4 * word, value)
        t.write(st.RUN_CFG, self.cfg)

    def start(self):
        self.t.write(st.CTRL, st.START)
        self.t.reference()

    def learn(self):
        self.t.learn("req", value=0, limit=2_000)

    def status(self, done):
        value = self.seg << 8 | int(self.from_regs) << 16 | (self.index or 0) << 12
        if done:
            return value | self.outcome | st.RS_DONE
        return value | st.RS_BUSY

    def finish(self, outcome=None):
        """Wait for the end of the run under way and check it against the model."""
        t = self.t
        outcome = self.outcome if outcome is None else outcome
        if outcome in (st.ABORTED, st.DEFERRED):
            t.sw_finish(self.seg, self.entry, self.index, outcome=outcome, limit=2_000)
            if outcome == st.ABORTED:
                t.records[self.seg].status = st.ABORTED
        else:
            t.sw_finish(self.seg, self.entry, self.index, limit=2_000)
        t.check_record(self.seg)

    def account(self):
        """The record of a run that ended unseen, because the next START followed it."""
        t = self.t
        if self.outcome == st.ABORTED:
            t.records[self.seg].status = st.ABORTED
        elif self.outcome == st.NOT_RUN:
            t.record(self.seg, st.NOT_RUN, 0, self.index or 0)
        elif self.outcome != st.DEFERRED:
            entry = self.entry if self.from_regs else t.rom_entry(self.seg, self.index)
            t.record(self.seg, *t.expect(self.seg, entry), self.index or 0)

    def settle(self):
        self.t.idle(20)

    def aborts(self, offset):
        """Whether an ABORT placed at offset gives ABORTED. A run that reaches the
        compare is past its last strobe or over at every offset of the sweep."""
        return False


class Aborted(Kind):
    def start(self):
        super().start()
        self.t.wait_port("se", self.seg, 1, offset=2, limit=500)
        self.t.write(st.CTRL, st.ABORT)


class Live(Kind):
    def learn(self):
        self.t.learn("ack", limit=2_000)

    def aborts(self, offset):
        # an abort acts in the cycle after its place, offset + 2 from the acknowledge,
        # so -3 meets the acknowledge and -2 the deciding cycle after it
        return offset < -2


class TimedOut(Kind):
    def learn(self):
        self.t.learn_cycles(2 + TIMEOUT)

    def aborts(self, offset):
        # the time-out expires in the cycle before the event, where an abort at -2 acts
        return offset <= -2

    def settle(self):
        # the late grant is given back before the next pass
        t = self.t
        t.qsc_delay(2)
        t.idle(40)
        t.qsc_never()


def replay(kind, offset, action, slot):
    t = kind.t
    kind.start()
    t.place(offset + kind.shift)
    done = offset >= 0
    if action == "status":
        t.read_keep(st.STATUS, slot, st.ST_LOGIC_READY | (0 if done else st.ST_RUN_BUSY), RUN_CARE)
    elif action == "run_status":
        t.read(st.RUN_STATUS, kind.status(done), STATUS_CARE)
    elif action == "abort":
        t.write(st.CTRL, st.ABORT)
    else:
        t.cond(slot, st.ST_RUN_BUSY, 0)
        if action == "start":
            t.write_cond(st.CTRL, st.START, 0, 1)
        elif action == "run_cfg":
            t.write_cond(st.RUN_CFG, kind.cfg ^ 1, 0, 1)
        else:
            t.write_cond(st.ENTRY0 + 4, 0x5A5A_0001, 0, 1)

    # an accepted START runs the same configuration once more, without the abort,
    # and an abort of a waiting run leaves no record
    aborted = action == "abort" and kind.aborts(offset)
    if action == "start" and done:
        kind.account()
        kind.finish(st.PASS if isinstance(kind, Aborted) else None)
    elif aborted:
        t.sw_finish(kind.seg, kind.entry, kind.index, outcome=st.ABORTED, limit=2_000)
        t.check_record(kind.seg)
    else:
        kind.finish()
    if action == "start":
        t.read(st.EVENT, 0 if done else st.EV_CMD_REJECT, st.EV_CMD_REJECT)
    elif action == "abort":
        t.read(st.EVENT, st.EV_ABORTED if aborted else 0, st.EV_CMD_REJECT | st.EV_ABORTED)
    elif action == "run_cfg":
        t.read(st.RUN_CFG, kind.cfg ^ 1 if done else kind.cfg)
    elif action == "entry":
        t.read(st.ENTRY0 + 4, 0x5A5A_0001 if done else kind.entry.seed if kind.from_regs else 0)
    t.write(st.EVENT, 0xFF)
    kind.settle()
    kind.program()


def build(t):
    t.boot()
    t.qsc_delay(2)
    t.set_qsc_timeout(TIMEOUT)

    # the first request after the reset waits for QSC_TIMEOUT cycles of a low
    # acknowledge, which the later passes do not
    t.idle(80)
    seg = 1
    listed = t.entry(seg, patterns=2, seed=0x4E2D_0001)
    loose = t.entry(seg, patterns=3, div=2, seed=0x4E2D_0002)
    t.rom({0: [t.entry(0, patterns=1, seed=0x4E2D_0003), t.entry(0, patterns=1, seed=0x4E2D_0004)],
           1: [t.entry(1, patterns=1, seed=0x4E2D_0005), listed]})
    t.rom_error(0, 1, 3)
    kinds = [
        Kind(t, "PASS from the ROM", seg, st.PASS, index=1),
        Kind(t, "NOT_RUN for a ROM error", 0, st.NOT_RUN, index=1),
        Aborted(t, "ABORTED in the load", seg, st.ABORTED, entry=loose),
        Live(t, "DEFERRED for a live segment", seg, st.DEFERRED, entry=loose, shift=2),
        TimedOut(t, "DEFERRED for a time-out", seg, st.DEFERRED, entry=loose),
    ]
    for number, kind in enumerate(kinds):
        t.note(f"a run that ends {kind.name}")
        if isinstance(kind, Live):
            t.live(1 << seg)
        if isinstance(kind, TimedOut):
            t.qsc_never()
        kind.program()
        kind.start()
        kind.learn()
        kind.finish()
        t.write(st.EVENT, 0xFF)
        kind.settle()
        for offset in OFFSETS:
            slot = 100 * number + 50 + offset
            actions = ["status", "run_status", "start", "run_cfg", "entry"]
            if kind.waiting or kind.outcome == st.PASS:
                actions.append("abort")
            for action in actions:
                t.note(f"{action} at offset {offset}")
                replay(kind, offset, action, slot)
        t.cond_both()
        t.live(0)
        t.qsc_delay(2)
    t.outputs(err=1, fence=1)
