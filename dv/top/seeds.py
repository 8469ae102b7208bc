import hashlib
import random

import numpy as np


def seed_of(name):
    return int.from_bytes(hashlib.sha256(name.encode()).digest()[:8], "little")


def named_random(name):
    return random.Random(seed_of(name))


def named_numpy(name):
    return np.random.default_rng(seed_of(name))
