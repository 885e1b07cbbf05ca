import random

import cmb_hub_model as hm

CONFIG = "default"
MAX_CYCLES = 2_000_000
SEED = 32


def build(t):
    hm.Traffic(t, random.Random(SEED), faults=True).run(40)
