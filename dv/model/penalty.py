#!/usr/bin/env python3
# =============================================================================
# penalty.py : bit-true against floating-point penalty per stage
# =============================================================================

import argparse
import concurrent.futures
import math
import os
import sys
from dataclasses import replace

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import float_model as fm  # noqa: E402
import qam_float  # noqa: E402
from ber_curves import BITS_PER_SYMBOL, ber_awgn, ebn0_for_ber  # noqa: E402
from dl_model import cpr, foe, ingress, mimo, top  # noqa: E402
from dl_model.mon import ACQ_TRACK  # noqa: E402
from dl_model.params import LLR_W, SLOT_W, build  # noqa: E402
from dl_model.vectors import Cycle, read_input  # noqa: E402

PILOT_PERIOD = 16
PILOT_GROUPS = 12
NUM_TAPS     = 8
NUM_SAMP     = 32
FIRST_FRAME  = 250
EXTRA_FRAMES = 260

# The QAM formats reach DD-LMS after the CMA, RDE and data-aided FOE dwells,
# about 340 superframes after the start, so their count starts later
QAM_FIRST_FRAME  = 420
QAM_EXTRA_FRAMES = 430

# Channel of the penalty target
IMPAIRED = {
    "dispersion_ps2": 500.0,
    "dgd_symbols":    0.25,
    "linewidth_hz":   200e3,
}

# =============================================================================
# Start-up settings of the full build
# =============================================================================
# The link is started as the Monitor specification gives for the full build.
# The table below is written before the datapath reset is released, and for
# 16QAM and 64QAM INGRESS.DC_SHIFT of 14 is committed once the state machine
# is in ACQ_TRACK. The ACQ_FOE_DA timeout of the sequence matters on this
# link: a pilot loop that does not pull in from the header load ends in a
# restart, where the reset value would hold the link in that state.
CTRL        = 0x008
INGRESS     = 0x040
TED_LOOP    = 0x058
FOE_LOOP    = 0x070
ACQ_TIME    = 0x0A0
CTRL_COMMIT = 0x1

# Dwell and timeout per acquisition state, None where the reset value is kept.
# The ACQ_TRACK dwell is the release dwell of 16QAM and 64QAM.
ACQ_TIMES = {
    "qpsk": [(64, 1024), (256, 2048), (1024, 2048), None, (0, 4096), None, None],
    "qam":  [(64, 1024), (256, 2048), (1024, 2048), (256, 2048), (0, 4096), (64, 2048), (192, 0)],
}
TED_GAINS = {"qpsk": (8, 14),  "qam": (8, 14)}
FOE_GAINS = {"qpsk": (10, 18), "qam": (12, 18)}

# Headers summed by the coarse estimate of the QAM formats: the largest
# HDR_AVG, at most 4, whose 2^HDR_AVG superframes span at most 512 steps
HDR_AVG_MAX   = 4
HDR_AVG_STEPS = 512


def header_average(length, symbols):
    value = 0
    while value < HDR_AVG_MAX and (2 << value) * length <= HDR_AVG_STEPS * symbols:
        value += 1
    return value

# INGRESS with DC_SHIFT 14 and every other field at its reset value
INGRESS_TRACK = (1 << 0) | (14 << 4) | (1 << 8) | (10 << 12) | (6 << 20)


def start_up_writes(fmt):
    group = "qpsk" if fmt == "qpsk" else "qam"
    writes = []
    for state, time in enumerate(ACQ_TIMES[group]):
        if time is not None:
            writes.append((ACQ_TIME + 4 * state, (time[1] << 16) | time[0]))
    kp, ki = TED_GAINS[group]
    writes.append((TED_LOOP, (ki << 8) | kp))
    kp, ki = FOE_GAINS[group]
    hdr_avg = header_average(frame_format().length, build("full").symbols) if group == "qam" else 0
    writes.append((FOE_LOOP, (hdr_avg << 20) | (ki << 8) | kp))
    return writes


def tracking_writes(fmt):
    return [] if fmt == "qpsk" else [(INGRESS, INGRESS_TRACK), (CTRL, CTRL_COMMIT)]


# Streams taken from the bit-true model, each handed to the float chain
STAGES = [
    ("input",   "none (floating-point chain)"),
    ("ingress", "dl_ingress: DC removal, IQ, skew, AGC"),
    ("interp",  "dl_ted and dl_interp: timing loop, Farrow"),
    ("mimo",    "dl_mimo, dl_err, dl_grad: taps, error, sums"),
    ("foe",     "dl_foe: frequency or pilot loop and NCO"),
    ("cpr",     "dl_cpr: Viterbi-Viterbi or blind phase search"),
    ("beats",   "dl_frame and dl_demap: LLR"),
]


# =============================================================================
# Stimulus
# =============================================================================
def frame_format():
    return fm.FrameFormat(PILOT_PERIOD, PILOT_GROUPS)


# Godard radius E|s|^4 / E|s|^2 of the sent superframe at unit power, with the
# header and pilots on the unit ring and the data spread evenly over the grid
def stream_radius(const, frame):
    return const.frame_radius(frame)


# CMA_RADIUS of the sent superframe at the reference power
def cma_radius(fmt, frame):
    return fm.Constellation(fmt).radius_register(frame)


def make_link(run_dir, ebn0_db, bits, seed, impaired, mu_shift, writes, fmt="qpsk", clock_ppm=0.0):
    frame = frame_format()
    data_bits = int(np.sum(frame.marks() == 0)) * 2 * BITS_PER_SYMBOL[fmt]
    frames = bits // data_bits + (EXTRA_FRAMES if fmt == "qpsk" else QAM_EXTRA_FRAMES)
    fiber_kw = dict(IMPAIRED) if impaired else {}
    if clock_ppm:
        fiber_kw["clock_ppm"] = clock_ppm
    fm.write_input(run_dir, lanes=64, frames=frames, ebn0_db=ebn0_db, seed=seed,
                   pilot_period=PILOT_PERIOD, pilot_groups=PILOT_GROUPS, num_taps=NUM_TAPS,
                   num_samp=NUM_SAMP, mu_shift=mu_shift, rms_lsb=32.0,
                   extra_writes=start_up_writes(fmt) + list(writes),
                   fmt=fmt, cma_radius=cma_radius(fmt, frame), **fiber_kw)


def input_samples(cycles, lanes):
    blocks = [ingress.unpack_block(cycle.tdata, lanes) for cycle in cycles if cycle.valid]
    data = np.concatenate(blocks, axis=1)
    return data[..., 0] + 1j * data[..., 1]


# =============================================================================
# Bit-true run with stage probes
# =============================================================================
class Probe:
    """Records the live output of every stage while the model runs."""

    def __init__(self):
        self.streams = {name: [] for name, _ in STAGES[1:-1]}
        self.saved = []

    def patch(self, owner, name, record):
        original = getattr(owner, name)
        self.saved.append((owner, name, original))

        def call(*args, **kwargs):
            out = original(*args, **kwargs)
            record(args, out)
            return out
        setattr(owner, name, call)

    def __enter__(self):
        streams = self.streams
        self.patch(ingress.Ingress, "process", lambda args, out: streams["ingress"].append(out.data))

        def released(args, out):
            block = args[1]
            if block.live:
                streams["interp"].append(block.samples())
        self.patch(top.Top, "symbol_step", released)

        def equalized(args, out):
            if out is not None and out[1].live:
                streams["mimo"].append(out[0])
        self.patch(mimo.Mimo, "step", equalized)
        self.patch(foe.Foe, "step",
                   lambda args, out: out is not None and out.live and streams["foe"].append(out.data))
        self.patch(cpr.Cpr, "step",
                   lambda args, out: out is not None and out.live and streams["cpr"].append(out.r))
        return self

    def __exit__(self, *exc):
        for owner, name, original in reversed(self.saved):
            setattr(owner, name, original)

    def stream(self, name):
        data = np.concatenate(self.streams[name], axis=1)
        return data[..., 0] + 1j * data[..., 1]


def superframes(beats, symbols, fields=4):
    """LLRs of every complete superframe on the port, [pairs][fields]."""
    mask = (1 << LLR_W) - 1
    frames = []
    current = None
    for beat in beats:
        if beat.tuser & 1:
            current = []
        if current is None:
            continue
        for slot in range(symbols):
            if beat.tkeep >> slot & 1:
                word = beat.tdata >> (SLOT_W * slot)
                values = [(word >> (LLR_W * k)) & mask for k in range(fields)]
                current.append([value - (1 << LLR_W) if value >> (LLR_W - 1) else value for value in values])
        if beat.tlast:
            if not beat.tuser & 4 and current:
                frames.append(np.array(current, dtype=np.int64))
            current = None
    return frames


def run_bit_true(run_dir, sizes, fmt="qpsk"):
    cycles, _ = read_input(os.path.join(run_dir, "input.txt"))
    pending = tracking_writes(fmt)
    with Probe() as probe:
        model = top.Top(sizes)
        for cycle in cycles:
            model.step_cycle(cycle)

            # Commit of the tracking settings, two idle cycles per write
            if pending and model.dp.mon.state == ACQ_TRACK:
                for write in pending:
                    model.step_cycle(Cycle(writes=[(*write, 0xF)]))
                    model.step_cycle(Cycle())
                    model.step_cycle(Cycle())
                pending = []
    streams = {name: probe.stream(name) for name in probe.streams}
    streams["input"] = input_samples(cycles, sizes.lanes)
    return streams, superframes(model.beats(), sizes.symbols, 2 * BITS_PER_SYMBOL[fmt])


# =============================================================================
# Attribution
# =============================================================================
def receiver_config(sizes, mu_shift, fmt="qpsk", kernel="cubic"):
    return fm.RxConfig(fmt=fmt, lanes=sizes.lanes, num_taps=NUM_TAPS, num_samp=NUM_SAMP, mu_shift=mu_shift,
                       update_delay=sizes.upd_delay, foe_delay=foe.NCO_DELAY, frame=frame_format(),
                       cma_radius=cma_radius(fmt, frame_format()), interpolator=kernel)


def run_float(args):
    stage, data, symbols, cfg = args
    if stage in dict(CAUSES):
        return cause_counts(args)
    scorer = fm.Scorer(symbols, cfg.fmt, cfg.frame)
    if cfg.fmt != "qpsk":
        return stage, scorer.errors_by_frame(qam_receive(data, cfg, symbols, stage))
    return stage, scorer.errors_by_frame(fm.receive(data, cfg, stage))


# =============================================================================
# Floating-point chain for 16QAM and 64QAM
# =============================================================================
# The equalizer error follows the acquisition states of the block: CMA for
# the CMA dwell, RDE through the RDE dwell, frame lock and the data-aided FOE
# dwell, then DD-LMS on the decisions after a blind phase search over the
# block. The CMA radius is that of the sent superframe, and the error gains
# are those of dl_err relative to CMA at CMA_RADIUS. From frame lock on,
# header and pilot symbols are decided on the unit ring, in the error and in
# the phase search.
FRAME_LOCK_BLOCKS = 64

# DD-LMS error factor of dl_err. 512 gives DD-LMS the mean loop gain of CMA
# at the QPSK radius, where CMA corrects the radial part only.
DD_FACTOR = 512


def frame_offsets(y, known, length):
    """Frame position of every output: (polarization, index of a header start).

    known holds the known symbols of one sent superframe per polarization and
    0 for data. The search takes the largest header correlation over the last
    two superframes of y, so the phase of y does not matter.
    """
    header = known[:, :fm.HEADER]
    span = y[:, -2 * length - fm.HEADER:]
    base = y.shape[1] - span.shape[1]
    offsets = []
    for out in range(2):
        best = None
        for pol in range(2):
            corr = np.abs(np.correlate(span[out], header[pol], mode="valid"))
            peak = int(np.argmax(corr))
            if best is None or corr[peak] > best[2]:
                best = (pol, base + peak, corr[peak])
        offsets.append(best[:2])
    return offsets


def tracked_mask(y, known, length):
    """Known-symbol mask of a whole stream, with the frame position found again
    every superframe, as dl_frame follows a drift of the equalizer delay."""
    count = y.shape[1]
    span = 2 * length + fm.HEADER
    mask = np.zeros((2, count), dtype=bool)
    for end in range(span, count + length, length):
        end = min(end, count)
        offsets = frame_offsets(y[:, :end], known, length)
        begin = max(0, end - length) if end > span else 0
        mask[:, begin:end] = known_mask(offsets, known, np.arange(begin, end))
    return mask


def known_mask(offsets, known, positions):
    """True for the header and pilot symbols of each output at the given positions."""
    mask = np.zeros((2, len(positions)), dtype=bool)
    length = known.shape[1]
    for out, (pol, start) in enumerate(offsets):
        mask[out] = known[pol, (positions - start) % length] != 0
    return mask


class QamEqualizer(fm.Equalizer):
    def __init__(self, cfg, known):
        self.const = fm.Constellation(cfg.fmt)
        super().__init__(cfg, stream_radius(self.const, cfg.frame))
        ratio = cfg.cma_radius / self.radius
        self.step = ratio ** 2 * 2.0 ** (-12 - cfg.mu_shift)
        self.limit = 127 * 1024 / (math.sqrt(64 * ratio) * ratio) if cfg.err_saturate else 0.0
        self.dd_gain = DD_FACTOR / ratio
        self.radii = qam_float.ring_radii(self.const)
        self.rde_start = cfg.eq_start + cfg.dwell[2]
        self.lock = self.rde_start + 1024 + FRAME_LOCK_BLOCKS
        self.dd_start = self.lock + 256
        self.test = (np.arange(32) / 32 - 0.5) * qam_float.QUARTER
        self.phase = np.zeros(2)
        self.known = known
        self.offsets = None
        self.history = []

    def block_phase(self, y, known):
        """Blind phase search over the block, within an eighth turn of the last phase."""
        rotated = y[:, None, :] * np.exp(-1j * (self.phase[:, None, None] + self.test[None, :, None]))
        decided = np.where(known[:, None, :], self.const.ring_decide(rotated), qam_float.decide(self.const, rotated))
        distance = np.sum(np.abs(rotated - decided) ** 2, axis=-1)
        self.phase = self.phase + self.test[np.argmin(distance, axis=-1)]
        return self.phase

    def error(self, block, y, known):
        if block < self.rde_start:
            return y * (np.abs(y) ** 2 - self.radius)
        if block < self.dd_start:
            nearest = self.radii[np.argmin(np.abs(np.abs(y)[..., None] - self.radii), axis=-1)]
            nearest = np.where(known, 1.0, nearest)
            return y * (np.abs(y) ** 2 - nearest ** 2)
        turn = np.exp(1j * self.phase)[:, None]
        rotated = y / turn
        decided = np.where(known, self.const.ring_decide(rotated), qam_float.decide(self.const, rotated))
        return self.dd_gain * (y - decided * turn)

    def block_known(self, block):
        symbols = self.cfg.symbols
        if self.offsets is None:
            return np.zeros((2, symbols), dtype=bool)
        return known_mask(self.offsets, self.known, np.arange(block * symbols, (block + 1) * symbols))

    def block_error(self, block, y, pick):
        # Frame position at lock and again every superframe, so that a drift
        # of the equalizer delay is followed as dl_frame does
        length = self.known.shape[1]
        keep = (2 * length + fm.HEADER) // self.cfg.symbols + 2
        self.history = (self.history + [y])[-keep:]
        superframe = max(1, length // self.cfg.symbols)
        if block >= self.lock and (block - self.lock) % superframe == 0:
            offsets = frame_offsets(np.concatenate(self.history, axis=1), self.known, length)
            first = block + 1 - len(self.history)
            self.offsets = [(pol, start + first * self.cfg.symbols) for pol, start in offsets]
        known = self.block_known(block)
        if block >= self.dd_start - 64:
            self.block_phase(y, known)
        if block >= self.dd_start:
            return self.error(block, y[:, pick], known[:, pick])
        return self.error(block, y, known)[:, pick]


def frame_known(symbols, frame):
    """Known symbols of the first sent superframe, 0 for data."""
    marks = frame.marks()
    return np.where(marks[None, :] > 0, symbols[:, :frame.length], 0)


def qam_receive(samples, cfg, symbols, stage="input"):
    """Floating-point chain of a QAM format from the given stage on.

    Timing, equalizer, frequency loop and phase search, as fm.receive does for
    QPSK. A stream that starts after the equalizer takes its frame position
    from its own last two superframes.
    """
    const = fm.Constellation(cfg.fmt)
    known = frame_known(symbols, cfg.frame)
    first = fm.STAGES.index(stage)
    x = samples
    if first <= fm.STAGES.index("ingress"):
        x = fm.timing_recovery(fm.dc_agc(x), cfg)
    if first <= fm.STAGES.index("interp"):
        equalizer = QamEqualizer(cfg, known)
        x = equalizer.run(fm.normalize(x) * cfg.eq_input_scale)
    # The QAM links carry no frequency offset, so the float chain runs no
    # frequency loop. The fourth-power loop of the QPSK chain adds a phase
    # jitter that 64QAM does not bear (BER 2.7e-2 against 3.9e-3 without it
    # on the reduced-build link), and the pilot loop is the bit-true one.
    if first <= fm.STAGES.index("foe"):
        mask = tracked_mask(x, known, cfg.frame.length)
        x, _ = qam_float.bps(fm.normalize(x), const, cfg.cpr_window, known=mask)
    return fm.normalize(x)


def sent_labels(symbols, fmt, frame):
    """Bits c[0 .. m-1] per data symbol of the sent superframes, [pol][frame][pair][m].

    The rail labels are those of the Soft Demapping chapter, so they can be
    compared with the LLR signs on the port.
    """
    const = fm.Constellation(fmt)
    side = 1 << const.dim_bits
    frames = symbols.shape[1] // frame.length
    data = symbols[:, :frames * frame.length].reshape(2, frames, frame.length)[:, :, frame.marks() == 0]
    rails = []
    for value in (data.real, data.imag):
        index = np.clip(np.round((value / const.scale + side - 1) / 2), 0, side - 1).astype(np.int64)
        label = (index ^ (index >> 1)) ^ (side // 2)
        rails += [(label >> (const.dim_bits - 1 - k)) & 1 for k in range(const.dim_bits)]
    return np.stack(rails, axis=-1).astype(bool)


def beat_errors(sent, frames, bits):
    """Errors per transmitted superframe of the port superframes, [pairs][2*bits] LLRs."""
    result = {}
    index = None
    count = sent.shape[1]
    for llr in frames:
        if llr.shape[0] != sent.shape[2]:
            continue
        decided = np.stack([llr[:, :bits], llr[:, bits:]]) < 0
        if index is None or index >= count or np.mean(decided != sent[:, index]) > 0.25:
            misses = np.sum(decided[:, None] != sent, axis=(0, 2, 3))
            if misses.min() >= 0.25 * decided.size:
                index = None
                continue
            index = int(np.argmin(misses))
        errors = int(np.sum(decided != sent[:, index]))
        old = result.get(index, (0, 0))
        result[index] = (old[0] + errors, old[1] + decided.size)
        index += 1
    return result


# =============================================================================
# Distance of the floating-point chain from the AWGN curve
# =============================================================================
CAUSES = [
    ("ideal",     "least-squares 2x2 taps, ideal timing and phase"),
    ("cma",       "CMA taps instead of least squares"),
    ("timing",    "Gardner loop and Farrow instead of ideal timing"),
    ("window",    "Viterbi-Viterbi window instead of a long average"),
    ("frequency", "frequency loop ahead of the window"),
    ("lane_dc",   "DC estimate per lane as in dl_ingress"),
]
LONG_WINDOW = 1024
DC_SHIFT    = 10


def lane_dc(x, lanes, shift):
    """Subtract a running mean per lane, time constant 2^shift blocks."""
    count = x.shape[1] // lanes
    blocks = x[:, :count * lanes].reshape(2, count, lanes)
    out = np.empty_like(blocks)
    mean = np.zeros((2, lanes), dtype=complex)
    for block in range(count):
        out[:, block] = blocks[:, block] - mean
        mean += (blocks[:, block] - mean) * 2.0 ** -shift
    return out.reshape(2, -1)


def least_squares(x, symbols, cfg, train=1 << 16):
    """2x2 T/2 filter of num_taps taps fitted to the sent symbols."""
    taps = cfg.num_taps
    count = min(symbols.shape[1], (x.shape[1] - taps) // 2)
    n = np.arange(taps // 2, count)
    index = 2 * n[:, None] + taps // 2 - np.arange(taps)[None, :]
    rows = np.concatenate([x[0][index], x[1][index]], axis=1)
    fit = slice(len(n) // 4, len(n) // 4 + train)
    weights, *_ = np.linalg.lstsq(rows[fit], symbols[:, n[fit]].T, rcond=None)
    out = np.zeros((2, count), dtype=complex)
    out[:, n] = (rows @ weights).T
    return out


def cause_counts(args):
    cause, samples, symbols, cfg = args
    const = fm.Constellation("qpsk")
    if cause == "lane_dc":
        samples = lane_dc(samples, cfg.lanes, DC_SHIFT)
    x = fm.dc_agc(samples)
    if cause == "ideal":
        r = least_squares(x, symbols, cfg)
    else:
        if cause != "cma":
            x = fm.timing_recovery(x, cfg)
        y = fm.Equalizer(cfg, const.radius_cma).run(fm.normalize(x) * cfg.eq_input_scale)
        if cause in ("frequency", "lane_dc"):
            y = fm.frequency_recovery(y, cfg)
        window = LONG_WINDOW if cause in ("cma", "timing") else cfg.cpr_window
        r, _ = fm.viterbi_viterbi(fm.normalize(y), window)
    return cause, fm.Scorer(symbols, "qpsk", cfg.frame).errors_by_frame(r)


def penalty_db(ebn0_db, errors, bits, fmt="qpsk"):
    if bits == 0 or not 0 < errors / bits < 0.1:
        return float("nan")
    return ebn0_db - ebn0_for_ber(fmt, errors / bits)


def measure(run_dir, ebn0_db, stages, causes, jobs, mu_shift, fmt="qpsk", kernel="cubic"):
    """Errors and bits of every chain over the same transmitted superframes.

    Counting starts at superframe FIRST_FRAME, about six superframes after
    the bit-true model reports tracking.
    """
    sizes = build("full")
    symbols = np.load(os.path.join(run_dir, "tx_symbols.npy"))
    cfg = receiver_config(sizes, mu_shift, fmt, kernel)
    scorer = fm.Scorer(symbols, fmt, cfg.frame)
    counts = {}
    if any(stage != "input" for stage in stages):
        streams, frames = run_bit_true(run_dir, sizes, fmt)
        if fmt == "qpsk":
            counts["beats"] = scorer.beat_errors(frames)
        else:
            counts["beats"] = beat_errors(sent_labels(symbols, fmt, cfg.frame), frames, BITS_PER_SYMBOL[fmt])
    else:
        cycles, _ = read_input(os.path.join(run_dir, "input.txt"))
        streams = {"input": input_samples(cycles, sizes.lanes)}
    # The last cause before lane_dc is the whole chain, the same run as input
    work = [(stage, streams[stage], symbols, cfg) for stage in stages if stage != "beats"]
    work += [(cause, streams["input"], symbols, cfg) for cause in causes if cause != "frequency"]
    with concurrent.futures.ProcessPoolExecutor(max_workers=jobs) as pool:
        for stage, result in pool.map(run_float, work):
            counts[stage] = result
    if "frequency" in causes:
        counts["frequency"] = counts["input"]

    span = range(FIRST_FRAME if fmt == "qpsk" else QAM_FIRST_FRAME, scorer.frames)
    result = {}
    for stage in list(stages) + list(causes):
        errors, bits = fm.total(counts[stage], span)
        result[stage] = (errors, bits, penalty_db(ebn0_db, errors, bits, fmt))
    return result


def report(result, ebn0_db, fmt="qpsk"):
    print(f"{fmt} Eb/N0 {ebn0_db:.2f} dB, AWGN BER {float(ber_awgn(fmt, ebn0_db)):.3e}")
    for title, rows in (("bit-true up to", STAGES), ("float chain", CAUSES)):
        print(f"{title:<14} {'stage':<48} {'errors':>8} {'bits':>9} {'BER':>10} {'penalty':>8} {'loss':>7}")
        previous = None
        for stage, label in rows:
            if stage not in result:
                continue
            errors, bits, penalty = result[stage]
            loss = penalty - previous if previous is not None else penalty
            ber = errors / bits if bits else float("nan")
            print(f"{stage:<14} {label:<48} {errors:>8} {bits:>9} {ber:>10.3e} {penalty:>8.2f} {loss:>7.2f}")
            previous = penalty
        print()


def required_ebn0(points):
    """Eb/N0 at BER 1e-3 from (Eb/N0, BER) points, log-linear between neighbours."""
    points = sorted((e, b) for e, b in points if b > 0)
    for (e0, b0), (e1, b1) in zip(points, points[1:]):
        if b0 >= 1e-3 >= b1:
            t = (np.log10(b0) - (-3)) / (np.log10(b0) - np.log10(b1))
            return e0 + t * (e1 - e0)
    return None


# =============================================================================
# Command line
# =============================================================================
def main():
    parser = argparse.ArgumentParser(description="stage penalties of the bit-true model")
    parser.add_argument("--dir", default="build/penalty", help="work folder")
    parser.add_argument("--ebn0", type=float, nargs="+", default=[7.0])
    parser.add_argument("--bits", type=int, default=1 << 21)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--impaired", action="store_true",
                        help="residual dispersion, DGD and laser phase noise")
    parser.add_argument("--target", action="store_true",
                        help="compare the Eb/N0 for BER 1e-3 of the two models (0.5 dB limit)")
    parser.add_argument("--mu", type=int, default=13, help="equalizer step shift")
    parser.add_argument("--float-only", action="store_true",
                        help="run the floating-point variants only, on an existing sample file")
    parser.add_argument("--write", action="append", default=[], metavar="ADDR=DATA",
                        help="extra register write before the datapath reset, hexadecimal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--fmt", default="qpsk", choices=sorted(BITS_PER_SYMBOL),
                        help="format; 16QAM and 64QAM run without frequency offset")
    parser.add_argument("--ppm", type=float, default=0.0,
                        help="sample clock offset of the link in ppm, positive for a fast clock")
    parser.add_argument("--kernel", default="cubic", choices=["cubic", "sinc"],
                        help="interpolator of the floating-point timing loop")
    args = parser.parse_args()
    writes = [tuple(int(v, 16) for v in item.split("=")) for item in args.write]

    stages = ["input", "beats"] if args.target else [name for name, _ in STAGES]
    causes = [] if args.target or args.fmt != "qpsk" else [name for name, _ in CAUSES]
    if args.float_only:
        stages = ["input"]
    points = {"input": [], "beats": []}
    for ebn0_db in args.ebn0:
        prefix = "" if args.fmt == "qpsk" else f"{args.fmt}_"
        suffix = ("_impaired" if args.impaired else "") + (f"_{args.ppm:g}ppm" if args.ppm else "")
        run_dir = os.path.join(args.dir, f"{prefix}ebn0_{ebn0_db:g}{suffix}")
        if not args.float_only:
            make_link(run_dir, ebn0_db, args.bits, args.seed, args.impaired, args.mu, writes, args.fmt, args.ppm)
        result = measure(run_dir, ebn0_db, stages, causes, args.jobs, args.mu, args.fmt, args.kernel)
        report(result, ebn0_db, args.fmt)
        for stage in points:
            if stage not in result:
                continue
            errors, bits, _ = result[stage]
            if bits < args.bits // 2:
                print(f"FAIL {stage}: {bits} bits counted, fewer than half of {args.bits}")
                return 1
            points[stage].append((ebn0_db, errors / bits))

    if not args.target:
        return 0
    reference = required_ebn0(points["input"])
    design = required_ebn0(points["beats"])
    bound = ebn0_for_ber(args.fmt, 1e-3)
    if reference is None or design is None:
        found = ", ".join(f"{name} {value:.2f} dB" for name, value in
                          (("floating-point", reference), ("bit-true", design)) if value is not None)
        print("FAIL BER 1e-3 is not bracketed by the Eb/N0 points" + (f" ({found})" if found else ""))
        return 1
    gap = design - reference
    print(f"{args.fmt} Eb/N0 for BER 1e-3: AWGN {bound:.2f} dB, floating-point {reference:.2f} dB, "
          f"bit-true {design:.2f} dB, difference {gap:.2f} dB (limit 0.50 dB)")
    print(("PASS" if gap <= 0.5 else "FAIL") + " penalty target")
    return 0 if gap <= 0.5 else 1


if __name__ == "__main__":
    sys.exit(main())
