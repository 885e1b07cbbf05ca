import cmb_model as cm
from cmb_model import ModelError

# rising TCK edge this long after a rising clk_i edge when each readback starts
OFFSETS_PS = (100, 360, 620, 880, 1140, 1400, 1660, 1920)

# macro, row of the stuck cell, CAP_INFO of its stop-on-fail run
RUNS = ((21, 2, 0x80002035), (22, 5, 0x80005036))


def build(t):
    for m, row, _ in RUNS:
        t.stuck(m, row, 3, 1)
    t.start(post_en=0, release=False)
    t.tck(10000)
    t.tap_gap(1)

    # each readback follows a run whose capture differs from the last one read,
    # with SIB diag alone and with SIB status beside it for DIAG_PENDING
    for offset in OFFSETS_PS:
        for status in (False, True):
            for m, row, info in RUNS:
                t.run([m], stop=True, lo=0, hi=7)
                if t.model.read(cm.CAP_INFO).value != info:
                    raise ModelError(f"CAP_INFO of the run on macro {m} is not {info:#x}")
                t.tck_align(offset)
                t.tap_read_fail(status)
    t.tap_gap(0)
