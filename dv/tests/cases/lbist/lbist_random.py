import random

CONFIG = "small"
MAX_CYCLES = 600_000
CASES = 120


def build(t):
    t.boot()
    t.qsc_delay(1, 6)
    t.rom_latency(1, 5)
    t.random_runs(CASES, random.Random(31))
    t.agreements()
