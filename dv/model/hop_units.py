# Hop steps shared by the full-length runners

import numpy as np

from model import Run
from track import TrackSlot


class Holder:
    """The parts of a model run that its table methods read."""

    def __init__(self, build):
        self.tracker = [TrackSlot() for _ in range(build.slots)]
        self.model = self
        self.generations = [0] * build.slots


def clutter_hop(clutter, build, profiles_re, profiles_im, shift):
    """Clutter-filtered channel vectors and summed power of one hop's ramps, in ramp order."""
    y_re = np.zeros((16, build.channels, build.bins), dtype=np.int64)
    y_im = np.zeros_like(y_re)
    power = np.zeros(build.bins, dtype=np.int64)
    for index in range(build.ramps_per_hop):
        tx = index % build.num_tx
        out_re, out_im = clutter.chirp(tx, profiles_re[index], profiles_im[index], shift)
        y_re[index // build.num_tx, 4 * tx:4 * tx + 4] = out_re
        y_im[index // build.num_tx, 4 * tx:4 * tx + 4] = out_im
        power += (out_re * out_re + out_im * out_im).sum(axis=0)
    return y_re, y_im, power


def swap_table(holder, table, state, params):
    """The table for the next hop, and the (old, new) entries of slots with a new generation.

    The state of each such slot is cleared, as every unit clears its own on a new generation.
    """
    if table is None:
        return Run._initial_table(holder, params), []
    new_table = Run._next_table(holder, table, params)
    changed = []
    for i, entry in enumerate(new_table):
        if entry.generation != table[i].generation:
            state[i].clear()
            changed.append((table[i], entry))
    return new_table, changed
