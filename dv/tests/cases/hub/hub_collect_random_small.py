import importlib.util
import os

CONFIG = "small"
SEED = 3
MAX_CYCLES = 200_000

_spec = importlib.util.spec_from_file_location(
    "hub_collect_random_rounds", os.path.join(os.path.dirname(__file__), "hub_collect_random_rounds.py"))
_rounds = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(_rounds)
build = _rounds.build
