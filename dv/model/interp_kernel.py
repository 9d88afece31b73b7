#!/usr/bin/env python3
# =============================================================================
# interp_kernel.py : grid distance with the cubic or an ideal interpolator
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from dl_model import cpr as cpr_module  # noqa: E402
from dl_model import interp as interp_module  # noqa: E402
from dl_model.fixed import sat  # noqa: E402
from dl_model.params import build, build_for_data_width  # noqa: E402
from dl_model.top import Top  # noqa: E402
from dl_model.vectors import read_input  # noqa: E402

HALF_TAPS = 16
STATE_TRACK = 6
NO_ROTATION = 16


# =============================================================================
# Windowed-sinc interpolator in place of the Farrow branch
# =============================================================================
def sinc_weights(fraction):
    k = np.arange(-HALF_TAPS + 1, HALF_TAPS + 1)
    t = k - fraction[..., None]
    return np.sinc(t) * (0.5 + 0.5 * np.cos(np.pi * t / (HALF_TAPS + 0.5)))


# The interpolants of a step are computed one step late, when the next block
# supplies the later samples of the window. They land in the same slot of the
# itp pipeline, so the timing of the model does not change.
def sinc_step(self, data, fields, agc_gain=0):
    if not hasattr(self, "blocks"):
        self.blocks = []
        self.previous = None
    self.step_index += 1
    t = self.step_index
    self.blocks = (self.blocks + [data])[-3:]
    lanes = self.lanes

    if self.previous is not None:
        step, prior, prior_gain = self.previous
        before = self.blocks[-3] if len(self.blocks) == 3 else np.zeros_like(data)
        stream = np.concatenate([before, self.blocks[-2], self.blocks[-1]], axis=1)
        values = np.zeros((2, lanes + 2, 2), dtype=np.int64)
        count = prior.count
        if count:
            m = np.arange(count)
            base = np.asarray(prior.base[:count], dtype=np.int64)
            valid = (base >= np.maximum(0, m - 1)) & (base <= np.minimum(lanes - 1, m + m // 4 + 2))
            fraction = np.asarray(prior.mu[:count], dtype=float) / 1024.0
            index = (lanes + base - 2)[:, None] + np.arange(-HALF_TAPS + 1, HALF_TAPS + 1)[None, :]
            y = np.einsum("pmkr,mk->pmr", stream[:, index, :], sinc_weights(fraction))
            values[:, :count] = np.where(valid[None, :, None], sat(np.round(y).astype(np.int64), 10), 0)
        self.itp[step + interp_module.ITP_DELAY] = (prior.count, prior.on_time, values, step, prior_gain,
                                                    prior.lock)
    self.previous = (t, fields, agc_gain)

    idle = (0, 1, np.zeros((2, lanes + 2, 2), dtype=np.int64), t - interp_module.ITP_DELAY, 0, 0)
    presented = self.itp.pop(t, idle)
    return presented[:4], self._pair(presented[:4]), presented[4:]


# =============================================================================
# Replay with the distance of the dl_cpr output to the grid in tracking
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="interpolator kernel check on a run's input")
    parser.add_argument("run_dir")
    parser.add_argument("--kernel", choices=("cubic", "sinc"), default="cubic")
    parser.add_argument("--skip", type=int, default=500, help="tracking blocks left out first")
    args = parser.parse_args()

    cycles, data_bits = read_input(os.path.join(args.run_dir, "input.txt"))
    top = Top(build_for_data_width(data_bits) if data_bits else build("full"))
    if args.kernel == "sinc":
        interp_module.InterpFront.step = sinc_step

    totals = {"blocks": 0, "sum": 0.0, "symbols": 0}
    cpr_step = cpr_module.Cpr.step

    def measured_step(self, foe_out, cfg, lane_fmt=None):
        out = cpr_step(self, foe_out, cfg, lane_fmt)
        if out is not None and out.live and top.dp.mon.state == STATE_TRACK:
            totals["blocks"] += 1
            if totals["blocks"] > args.skip:
                distance = cpr_module.search_distances(out.r, cfg.fmt)[..., NO_ROTATION]
                totals["sum"] += float(np.sum(distance))
                totals["symbols"] += distance.size
        return out

    cpr_module.Cpr.step = measured_step
    for cycle in cycles:
        top.step_cycle(cycle)

    mean = totals["sum"] / max(1, totals["symbols"])
    print(f"{args.kernel}: {totals['blocks']} tracking blocks, mean squared grid distance {mean:.3f} "
          f"over {totals['symbols']} symbols")
    return 0


if __name__ == "__main__":
    sys.exit(main())
