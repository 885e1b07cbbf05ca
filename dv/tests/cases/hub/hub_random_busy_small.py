import random

import cmb_hub_model as hm

CONFIG = "small"
MAX_CYCLES = 2_000_000
SEED = 31


def build(t):
    hm.Traffic(t, random.Random(SEED), faults=True).run(40)
