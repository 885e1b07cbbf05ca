import random

CONFIG = "mixed"
MAX_CYCLES = 2_000_000
CASES = 80


def build(t):
    t.boot()
    t.qsc_delay(1, 6)
    t.rom_latency(1, 5)
    t.random_runs(CASES, random.Random(32), max_patterns=12, long_patterns=6)
    t.agreements()
