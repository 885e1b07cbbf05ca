CONFIG = "small"
MAX_CYCLES = 20_000


def build(t):
    t.boot()
    t.check_ready(after_test=False)
    entry = t.entry(1, patterns=3, div=1, gap=1, seed=0x1234_5678)
    t.monitor_clear()
    t.sw_run(1, entry)
    t.check_test(0, 1, entry)
    t.outputs(err=0, fence=0, ready=1)
