import cmb_model as cm

SMALL = True

# first access cycle of the APB write counted from the clk_i cycle of the TAP's
# Update-DR edge, and that edge's place in the cycle in ps
OFFSETS = range(6, 20)
PHASES = (300, 1000, 1700)

HASH, HUFF = 2, 3
MARCH_STOP = cm.BUILTIN | cm.STOP_ON_FAIL

# register, value written, and the run registers before the write
CHANGES = (
    (cm.ADDR_LO, 14, dict(mask=[HUFF], lo=12)),
    (cm.ADDR_LO, 16, dict(mask=[HUFF], lo=12)),
    (cm.ADDR_LO, 12, dict(mask=[HUFF], lo=16)),
    (cm.ADDR_HI, 11, dict(mask=[HUFF], lo=12)),
    (cm.ADDR_HI, 13, dict(mask=[HUFF], lo=12, hi=11)),
    (cm.MASK, 0, dict(mask=[HUFF], lo=12)),
    (cm.MASK, 1 << HUFF, dict(mask=[], lo=12)),
    (cm.MASK, 1 << HUFF, dict(mask=[HASH], lo=20)),
    (cm.MASK, 1 << HASH, dict(mask=[HUFF], lo=20)),
    (cm.RUN_CFG, MARCH_STOP, dict(mask=[HUFF], lo=16, phys=True)),
    (cm.RUN_CFG, MARCH_STOP | cm.PHYS, dict(mask=[HUFF], lo=16)),
)

# values of the TAP and the APB write of each register that find the order
ORDER_VALUES = {cm.ADDR_LO: (5, 7), cm.ADDR_HI: (100, 200), cm.MASK: (1 << HUFF, 1 << HASH),
                cm.RUN_CFG: (1, 6)}


def prepare(t, registers):
    t.reset()
    t.boot()
    t.configure(stop=True, **registers)


def settle(register):
    def steps(t):
        if t.model.run_busy:
            t.wait_run_polled()
        t.check_results()
        t.read(register)
    return steps


def build(t):
    # A failing row in the range of each run lets the capture name the run's rows.
    # The runs stop on the first fail, which keeps the analyzer and its repairs out.
    t.stuck(HUFF, 13, 2, 1)
    t.stuck(HASH, 21, 5, 1)
    t.straps(post_en=0)
    t.reset()
    t.boot()

    # SIB access alone, for short scans
    t.tap_setup(False, True, False)

    orders = {}
    answers = {}
    for phase in PHASES:
        for offset in OFFSETS:
            # the order of two writes of each register at this place
            for register, values in ORDER_VALUES.items():
                prepare(t, next(c[2] for c in CHANGES if c[0] == register))
                orders[phase, offset, register] = t.race_order(offset, register, *values,
                                                               phase_ps=phase)

            # each write against a START, the START over APB and over the TAP
            for n, (register, value, registers) in enumerate(CHANGES):
                for tap_start in (False, True):
                    prepare(t, registers)
                    write, start = (register, value), (cm.CTRL, cm.START)
                    tap, apb = (start, write) if tap_start else (write, start)
                    placed = t.race(offset, tap, apb, phase_ps=phase)
                    t.answers(placed[0], settle(register), settle(register))
                    answers[phase, offset, n, tap_start] = placed

    t.reset()
    for phase in PHASES:
        for n, (register, _, _) in enumerate(CHANGES):
            for tap_start in (False, True):
                t.race_agree([(offset, orders[phase, offset, register],
                               ORDER_VALUES[register][0], *answers[phase, offset, n, tap_start])
                              for offset in OFFSETS])
