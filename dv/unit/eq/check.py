#!/usr/bin/env python3
# =============================================================================
# check.py : bit-true equalizer loop model for tb_eq
# =============================================================================
import math
import sys
from pathlib import Path

import numpy as np

# =============================================================================
# Log decoding
# =============================================================================


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def unpack_complex(word, count, width):
    """Packed {im, re} elements, element 0 at the low end."""
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for k in range(count):
        element = word >> (2 * width * k)
        re[k] = signed(element, width)
        im[k] = signed(element >> width, width)
    return re, im


class Step:
    pass


def read_log(path):
    header = None
    segments = []
    for line in Path(path).read_text().splitlines():
        f = line.split()
        if not f:
            continue
        kind = f[0]
        if kind == "P":
            header = [int(x) for x in f[1:]]
        elif kind == "X":
            segments.append({"length": int(f[1]), "cfg": [], "steps": [],
                             "requests": [], "snaps": [], "loads": 0, "cents": 0})
        elif kind == "G":
            keys = ["num_taps", "num_samp", "mu_shift", "leak_en", "leak_shift", "eq_freeze",
                    "cma_radius", "centroid_en", "centroid_thresh", "centroid_persist"]
            segments[-1]["cfg"].append((int(f[1]), dict(zip(keys, [int(x) for x in f[2:]]))))
        elif kind == "S":
            segments[-1]["steps"].append(f[1:])
        elif kind == "R":
            segments[-1]["requests"].append((int(f[2], 16), int(f[3])))
        elif kind == "N":
            segments[-1]["snaps"].append((int(f[2], 16), int(f[3], 16)))
        elif kind == "L":
            segments[-1]["loads"] += 1
        elif kind == "C":
            segments[-1]["cents"] += 1
    return header, segments


# =============================================================================
# Model
# =============================================================================


class Model:
    def __init__(self, header):
        (self.lanes, self.max_taps, self.delay, self.lead, self.lat_mimo, self.carrier,
         self.lat_err, self.lat_grad) = header
        self.sym = self.lanes // 2
        self.centre = self.max_taps // 2
        self.hist = self.centre - 1
        self.tail = self.hist + 2
        self.win = self.lanes + self.max_taps - 2
        self.dl_depth = 2 ** math.ceil(math.log2(self.delay - self.lat_grad + 1))
        n = np.arange(self.sym)[:, None]
        m = np.arange(self.max_taps)[None, :]
        self.index = 2 * n + self.max_taps - 1 - m

    # Settings
    def taps_used(self, num_taps):
        n = max(8, min(num_taps, self.max_taps)) & ~3
        half = n // 2
        m = np.arange(self.max_taps)
        used = (m >= self.centre - half) & (m < self.centre + half)
        front = (m > self.centre - half) & (m < self.centre)
        back = (m > self.centre) & (m < self.centre + half)
        return used, front, back

    def lanes_used(self, num_samp, block=0):
        n = max(4, min(num_samp, self.sym))
        offset = ((block * 40503) % 65536) >> (16 - (self.sym.bit_length() - 1))
        mask = np.zeros(self.sym, dtype=bool)
        for k in range(n):
            mask[((k * self.sym) // n + offset) % self.sym] = True
        return mask, (4096 // n + 1) // 2

    # Window
    def windows(self, blocks):
        """win[b] for every block with a successor, each (2, W) re and im."""
        tail = np.zeros((2, 2, self.tail), dtype=np.int64)
        hists = []
        for blk in blocks:
            t = tail
            if blk.shift == 1:
                h = np.concatenate([t[:, :, 4:], blk.dropped], axis=2)
            elif blk.shift == 2:
                h = t[:, :, :self.hist]
            else:
                h = t[:, :, 2:]
            hists.append(h)
            z = np.concatenate([h, blk.data], axis=2)
            tail = z[:, :, -self.tail:]
        wins = []
        for b in range(len(blocks) - 1):
            nxt = blocks[b + 1]
            if nxt.shift == 1:
                look = np.concatenate([nxt.dropped, nxt.data], axis=2)[:, :, :self.hist]
            elif nxt.shift == 2:
                look = nxt.data[:, :, 2:2 + self.hist]
            else:
                look = nxt.data[:, :, :self.hist]
            wins.append(np.concatenate([hists[b], blocks[b].data, look], axis=2))
        return wins

    # Units
    def mimo(self, win, bank, num_taps):
        used, _, _ = self.taps_used(num_taps)
        hr = np.where(used, bank[0], 0)
        hi = np.where(used, bank[1], 0)
        y = np.zeros((2, 2, self.sym), dtype=np.int64)
        for i in range(2):
            acc_re = np.zeros(self.sym, dtype=np.int64)
            acc_im = np.zeros(self.sym, dtype=np.int64)
            for j in range(2):
                xr = win[0, j][self.index]
                xi = win[1, j][self.index]
                acc_re += (hr[i, j][None, :] * xr - hi[i, j][None, :] * xi).sum(axis=1)
                acc_im += (hr[i, j][None, :] * xi + hi[i, j][None, :] * xr).sum(axis=1)
            y[0, i] = np.clip((acc_re + 128) >> 8, -512, 511)
            y[1, i] = np.clip((acc_im + 128) >> 8, -512, 511)
        return y

    @staticmethod
    def rotation(theta):
        index = ((theta + 128) & 0xFFFF) >> 8
        angle = 2 * np.pi * index / 256
        return (np.floor(256 * np.cos(angle) + 0.5).astype(np.int64),
                np.floor(256 * np.sin(angle) + 0.5).astype(np.int64))

    def error(self, y, radius, theta):
        re, im = y[0], y[1]
        power = re * re + im * im
        dev = (power >> 6) - radius
        u_re, u_im = re * dev, im * dev
        cosine, sine = self.rotation(theta)
        v_re = u_re * cosine - u_im * sine
        v_im = u_re * sine + u_im * cosine
        e_re = np.clip((v_re + (1 << 17)) >> 18, -128, 127)
        e_im = np.clip((v_im + (1 << 17)) >> 18, -128, 127)
        return np.stack([e_re, e_im])

    def gradient(self, win, e, cfg, block=0):
        used, _, _ = self.taps_used(cfg["num_taps"])
        lanes, norm = self.lanes_used(cfg["num_samp"], block)
        er = np.where(lanes, e[0], 0)
        ei = np.where(lanes, e[1], 0)
        g = np.zeros((2, 2, 2, self.max_taps), dtype=np.int64)
        for i in range(2):
            for j in range(2):
                xr = win[0, j][self.index]
                xi = win[1, j][self.index]
                g_re = (er[i][:, None] * xr + ei[i][:, None] * xi).sum(axis=0)
                g_im = (ei[i][:, None] * xr - er[i][:, None] * xi).sum(axis=0)
                g[0, i, j] = np.where(used, g_re, 0)
                g[1, i, j] = np.where(used, g_im, 0)
        g = (g * norm + (1 << 10)) >> 11
        mu = max(8, min(cfg["mu_shift"], 16))
        if mu <= 14:
            delta = g << (14 - mu)
        else:
            delta = (g + (1 << (mu - 15))) >> (mu - 14)
        return np.clip(delta, -(1 << 23), (1 << 23) - 1)

    def update(self, acc, delta, cfg):
        used, _, _ = self.taps_used(cfg["num_taps"])
        leak = (acc >> cfg["leak_shift"]) if cfg["leak_en"] else 0
        new = np.clip(acc - delta - leak, -(1 << 23), (1 << 23) - 1)
        return np.where(used, new, 0)

    @staticmethod
    def taps(acc):
        return np.clip((acc + (1 << 13)) >> 14, -512, 511)

    @staticmethod
    def shifted(bank, shift):
        out = np.zeros_like(bank)
        if shift == 1:
            out[..., 2:] = bank[..., :-2]
        else:
            out[..., :-2] = bank[..., 2:]
        return out

    def imbalance(self, bank, cfg):
        used, front, back = self.taps_used(cfg["num_taps"])
        energy = bank[0] * bank[0] + bank[1] * bank[1]
        diff = 0
        for i in range(2):
            total = [energy[i, j][used].sum() for j in range(2)]
            dom = 0 if total[0] >= total[1] else 1
            diff += energy[i, dom][back].sum() - energy[i, dom][front].sum()
        return int(diff)


# =============================================================================
# Replay of one segment
# =============================================================================


def decode_steps(model, seg):
    blocks = []
    for f in seg["steps"]:
        b = Step()
        b.index = int(f[0])
        b.seq = int(f[1], 16)
        b.shift = int(f[2])
        b.shift_taps = int(f[3])
        dre, dim = unpack_complex(int(f[4], 16), 4, 10)
        b.dropped = np.stack([dre.reshape(2, 2), dim.reshape(2, 2)])
        xre, xim = unpack_complex(int(f[5], 16), 2 * model.lanes, 10)
        b.data = np.stack([xre.reshape(2, model.lanes), xim.reshape(2, model.lanes)])
        b.eq_run, b.eq_init = int(f[6]), int(f[7])
        b.snap_req, b.snap_target = int(f[8]), int(f[9], 16)
        b.load_req, b.load_target = int(f[10]), int(f[11], 16)
        tre, tim = unpack_complex(int(f[12], 16), 4 * model.max_taps, 10)
        b.load_taps = np.stack([tre.reshape(2, 2, model.max_taps), tim.reshape(2, 2, model.max_taps)])
        b.position = int(f[13], 16)
        b.out_seq = int(f[14], 16)
        yre, yim = unpack_complex(int(f[15], 16), 2 * model.sym, 10)
        b.out = np.stack([yre.reshape(2, model.sym), yim.reshape(2, model.sym)])
        b.err_valid = int(f[16])
        b.err_seq = int(f[17], 16)
        ere, eim = unpack_complex(int(f[18], 16), 2 * model.sym, 8)
        b.err = np.stack([ere.reshape(2, model.sym), eim.reshape(2, model.sym)])
        b.coef_load = int(f[19])
        b.coef_tag = int(f[20], 16)
        cre, cim = unpack_complex(int(f[21], 16), 4 * model.max_taps, 10)
        b.coef = np.stack([cre.reshape(2, 2, model.max_taps), cim.reshape(2, 2, model.max_taps)])
        are, aim = unpack_complex(int(f[22], 16), 4 * model.max_taps, 10)
        b.active = np.stack([are.reshape(2, 2, model.max_taps), aim.reshape(2, 2, model.max_taps)])
        word = int(f[23], 16)
        b.theta = np.array([(word >> (16 * k)) & 0xFFFF for k in range(2 * model.sym)],
                           dtype=np.int64).reshape(2, model.sym)
        blocks.append(b)
    return blocks


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.shown = 0

    def check(self, what, ok):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.shown < 20:
                print(f"FAIL {what}")
                self.shown += 1


def replay(model, seg, number, tally):
    blocks = decode_steps(model, seg)
    count = len(blocks)
    commits = sorted(seg["cfg"], key=lambda x: x[0])

    def cfg_at(block):
        chosen = commits[0][1]
        for target, cfg in commits:
            if block >= target:
                chosen = cfg
        return chosen

    wins = model.windows(blocks)
    edel = model.lat_mimo + model.carrier
    D = model.delay
    mt = model.max_taps

    acc = np.zeros((2, 2, 2, mt), dtype=np.int64)
    active = np.zeros((2, 2, 2, mt), dtype=np.int64)
    bank = {}
    actives = {}
    outputs = {}
    errors = {}
    requests = []
    snaps = []
    loads = 0
    loaded_for = set()
    landings = 0
    count_state = 0
    last_behind = 0
    hold = False
    hold_until = 0
    discard_live = False
    discard_target = 0

    for q in range(count - 1):
        blk = blocks[q]
        landing = blk.shift != 0 and blk.shift_taps == 1

        # dl_mimo active bank and output of block q
        offered = q >= D + 1 or q in loaded_for
        pick = bank[q] if (offered and q in bank) else active
        active = model.shifted(pick, blk.shift) if landing else pick.copy()
        actives[q] = active
        outputs[q] = model.mimo(wins[q], active, cfg_at(q)["num_taps"])

        # dl_err of block q
        theta = blocks[q + edel].theta if q + edel < count else np.zeros((2, model.sym), np.int64)
        errors[q] = model.error(outputs[q], cfg_at(q)["cma_radius"], theta)

        # dl_grad accumulators for tag q + 1
        n = q + 1 - D
        applied = False
        if n >= 0:
            t0 = n + D - model.lat_grad
            valid = (n + edel < count and blocks[n + edel].eq_run == 1 and t0 + 1 >= model.dl_depth)
            gcfg = cfg_at(n)
            discard = discard_live and (n + D >= discard_target) and not (n >= discard_target)
            applied = valid and not gcfg["eq_freeze"] and not discard
        if discard_live and n >= discard_target:
            discard_live = False

        if blk.load_req and blk.load_target == q + 1:
            acc = np.stack([blk.load_taps[0] << 14, blk.load_taps[1] << 14])
            loads += 1
            loaded_for.add(q + 1)
        elif blk.eq_init:
            acc = np.zeros_like(acc)
            acc[0, 0, 0, model.centre] = 256 << 14
            acc[0, 1, 1, model.centre] = 256 << 14
        elif landing:
            acc = model.shifted(acc, blk.shift)
        elif applied:
            delta = model.gradient(wins[n], errors[n], cfg_at(n), n)
            acc = model.update(acc, delta, cfg_at(n))
        if landing:
            landings += 1
        bank[q + 1] = model.taps(acc)

        # Centroid decision on the bank presented in step q
        if q in bank:
            ccfg = cfg_at(q - D)
            valid = q >= D + 1
            held = hold and not (q >= hold_until)
            diff = model.imbalance(bank[q], ccfg)
            over = abs(diff) > 16 * ccfg["centroid_thresh"]
            behind = 1 if diff >= 0 else 0
            counted = valid and ccfg["centroid_en"] and not held and over
            if not counted:
                nxt = 0
            elif count_state != 0 and last_behind == behind:
                nxt = min(count_state + 1, 255)
            else:
                nxt = 1
            persist = max(1, ccfg["centroid_persist"])
            fire = counted and nxt >= persist
            if fire:
                target = q + 7 + model.lead
                requests.append((target & 0xFFFF, 2 if behind else 1))
                hold, hold_until = True, target + D
                discard_live, discard_target = True, target
                count_state = 0
            else:
                count_state = nxt
                if not held:
                    hold = False
            if counted:
                last_behind = behind

        # Snapshot
        if blk.snap_req and blk.snap_target == q:
            snaps.append((q, active.copy()))

    # Comparison of the logged steps
    tag = f"segment {number}"
    for q, blk in enumerate(blocks):
        b = q - model.lat_mimo
        if 1 <= b < count - 1:
            tally.check(f"{tag} out seq step {q}", blk.out_seq == b)
            ok = np.array_equal(blk.out, outputs[b])
            tally.check(f"{tag} out block {b}", ok)
        b = q - edel - model.lat_err
        if 1 <= b < count - 1:
            tally.check(f"{tag} err seq step {q}", blk.err_seq == b)
            valid = blocks[b + edel].eq_run
            tally.check(f"{tag} err valid block {b}", blk.err_valid == valid)
            tally.check(f"{tag} err block {b}", np.array_equal(blk.err, errors[b]))
        if (q >= D + 1 or q in loaded_for) and q in bank:
            tally.check(f"{tag} coef load step {q}", blk.coef_load == 1 and blk.coef_tag == q)
            tally.check(f"{tag} coef taps tag {q}", np.array_equal(blk.coef, bank[q]))
        if q >= 1 and q - 1 in actives:
            tally.check(f"{tag} active bank block {q - 1}", np.array_equal(blk.active, actives[q - 1]))

    tally.check(f"{tag} request count {len(requests)} vs {len(seg['requests'])}",
                len(requests) == len(seg["requests"]))
    for k, (want, seen) in enumerate(zip(requests, seg["requests"])):
        tally.check(f"{tag} request {k} {want} vs {seen}", want == seen)
    tally.check(f"{tag} snapshot count", len(snaps) == len(seg["snaps"]))
    for (q, taps), (seq, word) in zip(snaps, seg["snaps"]):
        tre, tim = unpack_complex(word, 4 * mt, 10)
        seen = np.stack([tre.reshape(2, 2, mt), tim.reshape(2, 2, mt)])
        tally.check(f"{tag} snapshot {q}", seq == q and np.array_equal(seen, taps))
    tally.check(f"{tag} load done count", loads == seg["loads"])
    tally.check(f"{tag} cent_shift count", landings == seg["cents"])
    return blocks, requests, outputs


# =============================================================================
# Centroid shifts against the unshifted stream
# =============================================================================


def check_unshifted(model, blocks, tally, first, tag):
    """Frozen taps: every output equals the filter on the unshifted stream."""
    stream = {}
    for blk in blocks:
        for lane in range(model.lanes):
            stream[blk.position + lane] = blk.data[:, :, lane]
        if blk.shift == 1:
            stream[blk.position - 2] = blk.dropped[:, :, 0]
            stream[blk.position - 1] = blk.dropped[:, :, 1]
    load = next(b.load_taps for b in blocks if b.load_req)
    used, _, _ = model.taps_used(8)
    base = blocks[0].position
    shifts = 0
    for q in range(first, len(blocks) - model.lat_mimo - 1):
        blk = blocks[q + model.lat_mimo]
        shifts += blocks[q].shift_taps
        start = base + q * model.lanes
        y = np.zeros((2, 2, model.sym), dtype=np.int64)
        for i in range(2):
            acc_re = np.zeros(model.sym, dtype=np.int64)
            acc_im = np.zeros(model.sym, dtype=np.int64)
            for n in range(model.sym):
                for j in range(2):
                    for m in np.nonzero(used)[0]:
                        x = stream[start + 2 * n + model.centre - m][:, j]
                        acc_re[n] += load[0, i, j, m] * x[0] - load[1, i, j, m] * x[1]
                        acc_im[n] += load[0, i, j, m] * x[1] + load[1, i, j, m] * x[0]
            y[0, i] = np.clip((acc_re + 128) >> 8, -512, 511)
            y[1, i] = np.clip((acc_im + 128) >> 8, -512, 511)
        tally.check(f"{tag} unshifted output block {q}", np.array_equal(blk.out, y))
    tally.check(f"{tag} centroid shifts executed", shifts >= 4)


def main():
    build = Path(sys.argv[1]) if len(sys.argv) > 1 else Path(".")
    header, segments = read_log(build / "eq_log.txt")
    model = Model(header)
    tally = Tally()
    for number, seg in enumerate(segments, start=1):
        blocks, requests, _ = replay(model, seg, number, tally)
        if len(requests) > 1 and seg["cfg"][0][1]["eq_freeze"]:
            # Sustained imbalance: one request per landing plus D updates
            spacing = model.delay + seg["cfg"][0][1]["centroid_persist"] + 6 + model.lead
            for a, b in zip(requests, requests[1:]):
                tally.check(f"segment {number} request spacing", (b[0] - a[0]) & 0xFFFF == spacing)
            first = next(q for q, b in enumerate(blocks) if b.load_req) + 45
            check_unshifted(model, blocks, tally, first, f"segment {number}")
    print(f"TEST tb_eq model: {tally.passed} passed, {tally.failed} failed")
    sys.exit(1 if tally.failed else 0)


if __name__ == "__main__":
    main()
