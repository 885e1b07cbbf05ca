import random

import cmb_hub_model as hm

CONFIG = "default"
MAX_CYCLES = 2_000_000
SEED = 12


def build(t):
    hm.Traffic(t, random.Random(SEED), faults=False).run(50, hm.Traffic.KINDS[:-1])
