#!/usr/bin/env python3
# =============================================================================
# float_model.py : floating-point transmitter, fiber and receive chain
# =============================================================================

import argparse
import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np
from scipy import signal

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ber_curves import BITS_PER_SYMBOL, ber_awgn  # noqa: E402

CLOCK_HZ       = 360e6
FORMAT_CODES   = {"qpsk": 0, "16qam": 1, "64qam": 2}
HEADER         = 64
FOE_GEAR_START = 6

# Reference power of every format at the equalizer output, LSB^2, and the
# CMA_RADIUS unit, LSB^2
P_REF        = 32768
RADIUS_UNIT  = 64


# =============================================================================
# Constellations
# =============================================================================
def gray_levels(bits):
    """PAM levels indexed by label, unit spacing 2, centred on zero.

    The label of level index i is the Gray code of i with its top bit
    inverted, as in the output format, so the top bit is 1 on the negative
    levels.
    """
    count = 1 << bits
    levels = np.empty(count)
    for index in range(count):
        label = (index ^ (index >> 1)) ^ (count >> 1)
        levels[label] = 2 * index - (count - 1)
    return levels


class Constellation:
    def __init__(self, fmt):
        self.fmt = fmt
        self.bits = BITS_PER_SYMBOL[fmt]
        self.dim_bits = self.bits // 2
        self.levels = gray_levels(self.dim_bits)
        side = 1 << self.dim_bits
        self.scale = 1.0 / math.sqrt(2.0 * (side * side - 1) / 3.0)
        self.corner = (side - 1) * self.scale
        points = self.levels[:, None] + 1j * self.levels[None, :]
        self.radius_cma = float(np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)) * self.scale ** 2
        self.kurtosis = float(np.mean(np.abs(points * self.scale) ** 4))

    def frame_radius(self, frame):
        """Godard radius E|s|^4 / E|s|^2 of the sent superframe at unit power.

        Header and pilots sit on the unit ring, so E|s|^2 is 1 and the
        radius is the mean fourth power over the superframe.
        """
        marks = frame.marks()
        known = int(np.sum(marks > 0))
        return (known + (frame.length - known) * self.kurtosis) / frame.length

    def radius_register(self, frame):
        """CMA_RADIUS of the sent superframe at the reference power."""
        return int(math.floor(P_REF / RADIUS_UNIT * self.frame_radius(frame) + 0.5))

    def ring_decide(self, symbols):
        """Reference point of a known symbol: QPSK decision on the unit ring."""
        return (np.where(symbols.real >= 0, 1.0, -1.0) + 1j * np.where(symbols.imag >= 0, 1.0, -1.0)) / math.sqrt(2)

    def random_bits(self, rng, shape):
        """Bits of shape + (self.bits,) for map().

        The sign bits are inverted after the draw, which keeps the symbol
        sequence of a seed, and the BER figures recorded with it, as they
        were with the plain Gray code.
        """
        bits = rng.integers(0, 2, size=tuple(shape) + (self.bits,))
        bits[..., [0, self.dim_bits]] ^= 1
        return bits

    def map(self, bits):
        """bits: (..., self.bits) ints, first half I, second half Q, MSB first."""
        weights = 1 << np.arange(self.dim_bits - 1, -1, -1)
        index_i = bits[..., :self.dim_bits] @ weights
        index_q = bits[..., self.dim_bits:] @ weights
        return self.scale * (self.levels[index_i] + 1j * self.levels[index_q])

    def llr(self, symbols, noise_var):
        """Max-log LLRs, positive for bit 0, same bit order as map()."""
        labels = np.arange(1 << self.dim_bits)
        points = self.levels * self.scale
        out = []
        for rail in (symbols.real, symbols.imag):
            dist = (rail[..., None] - points[None, :]) ** 2
            for bit in range(self.dim_bits - 1, -1, -1):
                ones = ((labels >> bit) & 1).astype(bool)
                out.append((dist[..., ones].min(-1) - dist[..., ~ones].min(-1)) / noise_var)
        return np.stack(out, axis=-1)

    def decide(self, symbols):
        llr = self.llr(symbols, 1.0)
        return (llr < 0).astype(np.int64)


# =============================================================================
# Transmitter
# =============================================================================
@dataclass
class FrameFormat:
    pilot_period: int = 32
    pilot_groups: int = 62

    @property
    def length(self):
        return 64 + self.pilot_groups * self.pilot_period

    def marks(self):
        """0 data, 1 header, 2 pilot for every symbol of one superframe."""
        marks = np.zeros(self.length, dtype=np.int64)
        marks[:64] = 1
        marks[64::self.pilot_period] = 2
        return marks


def rrc_taps(rolloff, sps, span):
    t = np.arange(-span * sps, span * sps + 1) / sps
    taps = np.empty_like(t)
    for k, tk in enumerate(t):
        if abs(tk) < 1e-12:
            taps[k] = 1 - rolloff + 4 * rolloff / math.pi
        elif abs(abs(4 * rolloff * tk) - 1) < 1e-9:
            taps[k] = rolloff / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(math.pi / (4 * rolloff))
                                                + (1 - 2 / math.pi) * math.cos(math.pi / (4 * rolloff)))
        else:
            taps[k] = (math.sin(math.pi * tk * (1 - rolloff))
                       + 4 * rolloff * tk * math.cos(math.pi * tk * (1 + rolloff))) / (
                           math.pi * tk * (1 - (4 * rolloff * tk) ** 2))
    return taps / math.sqrt(np.sum(taps ** 2))


@dataclass
class TxOut:
    symbols: np.ndarray
    bits: np.ndarray
    marks: np.ndarray
    known: np.ndarray
    samples: np.ndarray


def transmit(num_frames, fmt, frame, rng, sps=2, rolloff=0.25):
    const = Constellation(fmt)
    length = frame.length * num_frames
    marks = np.tile(frame.marks(), num_frames)

    bits = const.random_bits(rng, (2, length))
    symbols = const.map(bits)

    # Header and pilots are QPSK points on the unit ring
    known_seq = rng.integers(0, 4, size=(2, frame.length))
    ring = np.exp(1j * (math.pi / 4 + math.pi / 2 * known_seq))
    known = np.tile(ring, (1, num_frames))
    symbols = np.where(marks > 0, known, symbols)

    taps = rrc_taps(rolloff, sps, 16)
    up = np.zeros((2, length * sps), dtype=complex)
    up[:, ::sps] = symbols
    samples = np.stack([signal.fftconvolve(up[p], taps)[len(taps) // 2:][:length * sps] for p in range(2)])
    return TxOut(symbols, bits, marks, known, samples * math.sqrt(sps))


# =============================================================================
# Fiber and front end
# =============================================================================
@dataclass
class Fiber:
    ebn0_db: float = 7.0
    rotation_rad_s: float = 0.0
    freq_offset_hz: float = 0.0
    linewidth_hz: float = 0.0
    dgd_symbols: float = 0.0
    dispersion_ps2: float = 0.0
    clock_ppm: float = 0.0
    rms_lsb: float = 32.0
    baud: float = 32 * CLOCK_HZ


def fractional_delay(samples, delay):
    """Delay by delay samples in the frequency domain."""
    freq = np.fft.fftfreq(samples.shape[-1])
    return np.fft.ifft(np.fft.fft(samples) * np.exp(-2j * math.pi * freq * delay))


def channel(tx, fiber, fmt, rng, sps=2):
    x = tx.samples.copy()
    count = x.shape[1]
    fs = fiber.baud * sps
    time = np.arange(count) / fs

    # Dispersion and DGD
    if fiber.dispersion_ps2:
        omega = 2 * math.pi * np.fft.fftfreq(count, 1 / fs)
        x = np.fft.ifft(np.fft.fft(x) * np.exp(0.5j * fiber.dispersion_ps2 * 1e-24 * omega ** 2))
    if fiber.dgd_symbols:
        x[0] = fractional_delay(x[0], 0.5 * fiber.dgd_symbols * sps)
        x[1] = fractional_delay(x[1], -0.5 * fiber.dgd_symbols * sps)

    # Rotation about S3, whose Jones angle is half the Stokes angle
    angle = 0.5 * fiber.rotation_rad_s * time
    cos, sin = np.cos(angle), np.sin(angle)
    x = np.stack([cos * x[0] - sin * x[1], sin * x[0] + cos * x[1]])

    # Carrier
    phase = 2 * math.pi * fiber.freq_offset_hz * time
    if fiber.linewidth_hz:
        steps = rng.normal(0, math.sqrt(2 * math.pi * fiber.linewidth_hz / fs), count)
        phase = phase + np.cumsum(steps)
    x = x * np.exp(1j * phase)

    # Noise for the requested Eb/N0 per polarization
    esn0 = 10 ** (fiber.ebn0_db / 10) * BITS_PER_SYMBOL[fmt]
    sigma = math.sqrt(sps / esn0 / 2)
    x = x + sigma * (rng.normal(size=x.shape) + 1j * rng.normal(size=x.shape))

    # Sample clock offset
    if fiber.clock_ppm:
        position = np.arange(int(count / (1 + fiber.clock_ppm * 1e-6)) - 4) * (1 + fiber.clock_ppm * 1e-6)
        x = np.stack([windowed_sinc(x[p], position) for p in range(2)])

    # 8-bit quantization
    scale = fiber.rms_lsb / math.sqrt(np.mean(np.abs(x) ** 2))
    quant = lambda v: np.clip(np.round(v * scale), -128, 127)
    return quant(x.real) + 1j * quant(x.imag)


# =============================================================================
# Receiver pieces
# =============================================================================
def farrow_weights(mu):
    """Cubic Lagrange weights for x[b-1], x[b], x[b+1], x[b+2]."""
    mu = np.asarray(mu, dtype=float)
    return np.stack([
        -mu * (mu - 1) * (mu - 2) / 6,
        (mu + 1) * (mu - 1) * (mu - 2) / 2,
        -(mu + 1) * mu * (mu - 2) / 2,
        (mu + 1) * mu * (mu - 1) / 6,
    ], axis=-1)


def lagrange_cubic(x, position):
    base = np.floor(position).astype(np.int64)
    weights = farrow_weights(position - base)
    padded = np.concatenate([x[:1], x, x[-1:], x[-1:]])
    taps = np.stack([padded[base + k] for k in range(4)], axis=-1)
    return np.sum(taps * weights, axis=-1)


# Kaiser-windowed sinc of SINC_HALF taps either side, the interpolator of the
# channel and of the reference timing loop
SINC_HALF = 16
SINC_BETA = 9.0


def sinc_weights(mu, half=SINC_HALF, beta=SINC_BETA):
    """Windowed-sinc weights for x[b-half+1] .. x[b+half] at position b + mu."""
    offset = np.asarray(mu, dtype=float)[..., None] - np.arange(-half + 1, half + 1)
    window = np.i0(beta * np.sqrt(np.clip(1.0 - (offset / half) ** 2, 0.0, None))) / np.i0(beta)
    return np.sinc(offset) * window


def sinc_padded(x, half=SINC_HALF):
    return np.concatenate([np.zeros(half, dtype=complex), x, np.zeros(half + 1, dtype=complex)])


def sinc_gather(padded, position, half=SINC_HALF, beta=SINC_BETA, chunk=1 << 14):
    """Interpolants of a sinc_padded sequence at non-negative positions."""
    position = np.asarray(position, dtype=float)
    taps = np.arange(1, 2 * half + 1)
    out = np.empty(position.shape, dtype=complex)
    for start in range(0, position.size, chunk):
        part = position[start:start + chunk]
        base = np.floor(part).astype(np.int64)
        weights = sinc_weights(part - base, half, beta)
        out[start:start + chunk] = np.sum(padded[base[:, None] + taps[None, :]] * weights, axis=-1)
    return out


def windowed_sinc(x, position, half=SINC_HALF, beta=SINC_BETA):
    """x at the given fractional sample positions, zero outside x."""
    return sinc_gather(sinc_padded(x, half), position, half, beta)


def interpolator(x, kind):
    """Interpolant of both polarizations at given positions, by kernel."""
    if kind == "cubic":
        return lambda position: np.stack([lagrange_cubic(x[p], position) for p in range(2)])
    padded = [sinc_padded(x[p]) for p in range(2)]
    return lambda position: np.stack([sinc_gather(padded[p], position) for p in range(2)])


@dataclass
class RxConfig:
    """Receiver settings in the register units of the block."""

    fmt: str = "qpsk"
    lanes: int = 64
    num_taps: int = 8
    num_samp: int = 32
    mu_shift: int = 10
    update_delay: int = 64
    sps: float = 2.0
    agc_target: int = 4096
    ted_kp_shift: int = 8
    ted_ki_shift: int = 14
    foe_kp_shift: int = 10
    foe_ki_shift: int = 18
    foe_delay: int = 24
    cpr_window: int = 32
    frame: FrameFormat = field(default_factory=lambda: FrameFormat(16, 12))
    dwell: tuple = (64, 256, 1024)
    cma_radius: int = 0x200
    err_saturate: bool = True
    interpolator: str = "cubic"

    # Blocks at which the timing loop, the equalizer and the frequency loop
    # start, from the dwell of each acquisition state
    @property
    def ted_start(self):
        return self.dwell[0]

    @property
    def eq_start(self):
        return self.dwell[0] + self.dwell[1]

    @property
    def foe_start(self):
        return sum(self.dwell)

    @property
    def symbols(self):
        return self.lanes // 2

    # Timing loop gains for unit-power interpolants at the AGC target
    @property
    def ted_gains(self):
        scale = self.agc_target * 2.0 ** -9 / (2 * self.lanes)
        return scale * 2.0 ** -self.ted_kp_shift, scale * 2.0 ** -self.ted_ki_shift

    # The equalizer input is at the AGC target and starts through unit taps,
    # so its output starts below the CMA radius, as in the block. Taps are in
    # units of 256 tap LSB.
    @property
    def eq_input_scale(self):
        return math.sqrt(self.agc_target / (64 * self.cma_radius))

    @property
    def eq_step(self):
        return self.cma_radius ** 2 * 2.0 ** (-12 - self.mu_shift)

    # The 8-bit CMA error of the block saturates at 127, which is a unit-power
    # error of 1.40 per rail at the reset radius.
    @property
    def err_limit(self):
        if not self.err_saturate:
            return 0.0
        return 127 * 1024 / (math.sqrt(64 * self.cma_radius) * self.cma_radius)

    @property
    def foe_gains(self):
        return 2.0 ** -self.foe_kp_shift, 2.0 ** -self.foe_ki_shift


def pruned_positions(symbols, num_samp):
    return np.array([(k * symbols) // num_samp for k in range(num_samp)], dtype=np.int64)


def dc_agc(x, target=1.0):
    x = x - np.mean(x, axis=1, keepdims=True)
    power = np.mean(np.abs(x) ** 2)
    return x * math.sqrt(target / power)


def normalize(x):
    return x / math.sqrt(np.mean(np.abs(x[:, x.shape[1] // 2:]) ** 2))


def timing_recovery(x, cfg):
    """Block-parallel Gardner loop driving the interpolator of cfg.

    Returns interpolants in pairs (on-time, midpoint), two per symbol.
    """
    interpolate = interpolator(x, cfg.interpolator)
    lanes = cfg.lanes
    kp, ki = cfg.ted_gains
    step_nominal = cfg.sps / 2.0
    count = x.shape[1]
    blocks = (count - 4) // lanes
    out = []
    t_next = 1.0
    integ = 0.0
    step = step_nominal
    pending = []
    for block in range(blocks):
        start = block * lanes
        end = start + lanes
        m = np.arange(int((end - t_next) / step) + 2)
        instants = t_next + m * step
        instants = instants[instants < end]
        if instants.size:
            values = interpolate(instants)
            t_next = instants[-1] + step
            pending.extend(values.T)

        # Gardner error over whole symbols of this block
        usable = len(pending) // 2 * 2
        if usable >= 4 and block < cfg.ted_start:
            out.extend(pending[:usable - 2])
            pending = pending[usable - 2:]
        elif usable >= 4:
            y = np.array(pending[:usable]).T
            on = y[:, 0::2]
            mid = y[:, 1::2]
            error = np.sum(np.real((on[:, :-1] - on[:, 1:]) * np.conj(mid[:, :-1])))
            error /= max(1, on.shape[1] - 1)
            integ += ki * error
            step = step_nominal + (kp * error + integ) * step_nominal
            out.extend(pending[:usable - 2])
            pending = pending[usable - 2:]
    return np.array(out).T


class Equalizer:
    """2x2 T/2-spaced CMA butterfly, pruned block gradient, update delay D."""

    def __init__(self, cfg, radius):
        self.cfg = cfg
        self.radius = radius
        self.taps = np.zeros((2, 2, cfg.num_taps), dtype=complex)
        centre = cfg.num_taps // 2
        centre -= centre % 2
        self.centre = centre
        self.taps[0, 0, centre] = 1.0
        self.taps[1, 1, centre] = 1.0
        self.positions = pruned_positions(cfg.symbols, cfg.num_samp)
        self.limit = cfg.err_limit
        self.step = cfg.eq_step

    def block_error(self, block, y, pick):
        """Error at the gradient positions of one block (CMA)."""
        return y[:, pick] * (np.abs(y[:, pick]) ** 2 - self.radius)

    def run(self, x):
        cfg = self.cfg
        symbols = cfg.symbols
        taps_n = cfg.num_taps
        count = (x.shape[1] - taps_n) // 2
        blocks = count // symbols
        padded = np.concatenate([np.zeros((2, taps_n), complex), x], axis=1)
        queue = [None] * cfg.update_delay
        out = np.zeros((2, blocks * symbols), dtype=complex)
        pick = self.positions
        for block in range(blocks):
            n = np.arange(block * symbols, (block + 1) * symbols)
            index = 2 * n[:, None] + self.centre + taps_n - np.arange(taps_n)[None, :]
            window = padded[:, index]
            y = np.einsum("ijm,jnm->in", self.taps, window)
            out[:, n] = y

            update = queue.pop(0)
            if update is not None:
                self.taps -= update
            if block < cfg.eq_start:
                queue.append(None)
                continue
            error = self.block_error(block, y, pick)
            if self.limit:
                error = np.clip(error.real, -self.limit, self.limit) + 1j * np.clip(
                    error.imag, -self.limit, self.limit)
            grad = np.einsum("in,jnm->ijm", error, np.conj(window[:, pick]))
            queue.append(self.step * grad / len(pick))
        return out


def frequency_recovery(y, cfg, start=None, order=4):
    """Fourth-power estimate per block, PI loop and NCO, with the loop delay."""
    start = cfg.foe_start if start is None else start
    symbols = cfg.symbols
    kp, _ = cfg.foe_gains
    blocks = y.shape[1] // symbols
    out = np.zeros((2, blocks * symbols), dtype=complex)
    phase = 0.0
    integ = 0.0
    freqs = [0.0] * cfg.foe_delay
    for block in range(blocks):
        freq = freqs.pop(0)
        seg = y[:, block * symbols:(block + 1) * symbols]
        seg = seg * np.exp(-1j * (phase + freq * np.arange(symbols)))
        out[:, block * symbols:(block + 1) * symbols] = seg
        phase = phase + freq * symbols

        # Residual against the frequency in use, integral gain geared up
        updates = block - start
        if updates < 0:
            freqs.append(freq)
            continue
        product = seg[:, 1:] * np.conj(seg[:, :-1])
        error = np.angle(np.sum(product ** order)) / order
        gear = min(cfg.foe_ki_shift, max(FOE_GEAR_START, updates.bit_length()))
        integ += error * 2.0 ** -gear
        freqs.append(integ + kp * error)
    return out


# =============================================================================
# Data-aided frequency recovery and cycle slips for 16QAM and 64QAM
# =============================================================================
def header_position(y, header, start, length):
    """Start of the first header at or after start, and its sequence.

    The differential correlation does not depend on the frequency offset.
    """
    d = y[1:] * np.conj(y[:-1])
    best = None
    for sequence in range(2):
        known = header[sequence, 1:] * np.conj(header[sequence, :-1])
        corr = np.abs(np.correlate(d[start:start + length + HEADER], known, mode="valid"))
        peak = int(np.argmax(corr[:length]))
        if best is None or corr[peak] > best[2]:
            best = (start + peak, sequence, corr[peak])
    return best[0], best[1]


def data_aided_frequency(y, cfg, known, start=0):
    """Coarse estimate from one header of both outputs, then pilot tracking.

    known: [pol][L] known symbols of one superframe (0 on data). The loop
    has the gains of the block in turns per symbol and its delay in blocks.
    Returns the derotated symbols and the frequency of each block.
    """
    frame = cfg.frame
    length = frame.length
    symbols = cfg.symbols
    marks = frame.marks()
    header = known[:, :HEADER]
    found = [header_position(y[out], header, start, length) for out in range(2)]

    # Coarse estimate from the header of each output, loaded after the later one
    total = 0j
    for out, (position, sequence) in enumerate(found):
        seg = y[out, position:position + HEADER]
        total += np.sum(seg[1:] * np.conj(seg[:-1]) * np.conj(header[sequence, 1:] * np.conj(header[sequence, :-1])))
    coarse = np.angle(total) / (2 * math.pi)
    load_block = (max(p for p, _ in found) + HEADER) // symbols + 1

    position0, sequence0 = found[0]
    pilot_known = known[sequence0]
    kp, ki = cfg.foe_gains
    blocks = y.shape[1] // symbols
    out = np.zeros((2, blocks * symbols), dtype=complex)
    freqs = np.zeros(blocks)
    queue = [0.0] * cfg.foe_delay
    phase = 0.0
    integ = 0.0
    for block in range(blocks):
        freq = queue.pop(0)
        lanes = np.arange(block * symbols, (block + 1) * symbols)
        seg = y[:, lanes] * np.exp(-2j * math.pi * (phase + freq * np.arange(symbols)))
        out[:, lanes] = seg
        freqs[block] = freq
        phase += freq * symbols
        if block == load_block:
            integ = coarse
            queue = [coarse] * cfg.foe_delay
            continue
        if block < load_block + cfg.foe_delay:
            queue.append(queue[-1] if queue else freq)
            continue
        offset = (lanes - position0) % length
        pilots = (lanes >= position0) & (marks[offset] == 2)
        if not pilots.any():
            queue.append(queue[-1] if queue else freq)
            continue
        error = np.angle(np.sum(seg[0, pilots] * np.conj(pilot_known[offset[pilots]]))) / (2 * math.pi)
        integ += error * ki
        queue.append(integ + error * kp)
    return out, freqs, found


def quarter_jumps(phase):
    """Quarter-turn steps of an unwrapped phase in radians."""
    raw = np.mod(phase + math.pi / 4, math.pi / 2) - math.pi / 4
    quarters = np.round((phase - raw) / (math.pi / 2)).astype(np.int64)
    return np.diff(quarters, axis=-1, prepend=quarters[..., :1]) != 0


# Half angle of the pilot cone, minor component below 9/16 of the major one
CONE_ANGLE = math.atan(9 / 16)


def correct_cycle_slips(r, jumps, pilot_known, reach=127):
    """Pilot decisions and correction tags of dl_frame on each output.

    pilot_known: [out][n] known pilot symbols, 0 elsewhere. Returns the
    corrected symbols and the number of slips per output.
    """
    out = r.copy()
    slips = [0, 0]
    for o in range(r.shape[0]):
        tags = np.zeros(r.shape[1], dtype=np.int64)
        primed, turn, flag, pend, prev = False, 0, None, None, 0
        for n in np.flatnonzero(jumps[o] | (pilot_known[o] != 0)):
            if jumps[o, n]:
                flag = n
            if pilot_known[o, n] == 0:
                continue
            quarters = np.angle(r[o, n] * np.conj(pilot_known[o, n])) / (math.pi / 2)
            q = int(np.round(quarters)) % 4
            cone = abs(quarters - np.round(quarters)) * (math.pi / 2) < CONE_ANGLE
            begin = None
            if not primed:
                turn, primed = q, True
            elif q == turn:
                pend = None
            elif not cone:
                continue
            elif flag is not None:
                begin = flag
            elif pend == q:
                begin = prev
            else:
                pend = q
            if begin is not None:
                tags[max(begin, n - reach):] += (q - turn) % 4
                turn, pend = q, None
                slips[o] += 1
            flag, prev = None, n
        out[o] = r[o] * (-1j) ** (tags % 4)
    return out, slips


def viterbi_viterbi(y, window):
    """Sliding 4th-power phase estimate centred on each symbol, unwrapped."""
    power = y ** 4
    kernel = np.ones(window)
    out = np.empty_like(y)
    phases = np.empty(y.shape)
    for p in range(2):
        total = np.convolve(power[p], kernel, mode="same")
        raw = np.angle(-total) / 4
        phases[p] = np.unwrap(raw * 4) / 4
        out[p] = y[p] * np.exp(-1j * phases[p])
    return out, phases


STAGES = ("input", "ingress", "interp", "mimo", "foe", "cpr")


def receive(samples, cfg, stage="input"):
    """Receive chain from the given stage on. Returns the corrected symbols."""
    const = Constellation(cfg.fmt)
    first = STAGES.index(stage)
    x = samples
    if first <= STAGES.index("ingress"):
        x = timing_recovery(dc_agc(x), cfg)
    if first <= STAGES.index("interp"):
        x = Equalizer(cfg, const.radius_cma).run(normalize(x) * cfg.eq_input_scale)
    if first <= STAGES.index("mimo"):
        x = frequency_recovery(x, cfg)
    if first <= STAGES.index("foe"):
        x, _ = viterbi_viterbi(normalize(x), cfg.cpr_window)
    return x


# =============================================================================
# Superframe alignment and error count
# =============================================================================
def quarter_turn(value):
    return np.exp(-1j * math.pi / 2 * np.round(np.angle(value) / (math.pi / 2)))


class Scorer:
    """Matches received superframes with the transmitted ones.

    Every superframe is found by its header, with its own offset and
    quarter turn, so a slip or a swap costs one superframe at most.
    """

    def __init__(self, symbols, fmt, frame):
        self.const = Constellation(fmt)
        self.length = frame.length
        self.frames = symbols.shape[1] // frame.length
        self.header = symbols[:, :HEADER]
        self.data = frame.marks() == 0
        shaped = symbols[:, :self.frames * self.length].reshape(2, self.frames, self.length)
        self.sent = self.const.decide(shaped[:, :, self.data])
        data = shaped[:, :, self.data]
        self.negative = np.stack([data.real < 0, data.imag < 0], axis=-1)

    def errors_by_frame(self, r, start=0, search=3):
        """Returns {transmitted superframe: (errors, bits)}.

        The search starts at symbol start. A superframe whose header is not
        found near its expected place is searched for again over the next two
        superframes. The transmitted index is taken once per output from the
        data of the first clean superframe and then follows the position.
        """
        length = self.length
        result = {}
        seen = set()
        for out in range(2):
            position, pol, anchor = start, None, None
            while position + 2 * length + HEADER <= r.shape[1]:
                if pol is None:
                    best = None
                    for candidate in range(2):
                        corr = np.abs(np.correlate(r[out, position:position + 2 * length + HEADER],
                                                   self.header[candidate], mode="valid"))
                        peak = int(np.argmax(corr[:length + length // 2]))
                        if best is None or corr[peak] > best[2]:
                            best = (candidate, position + peak, corr[peak])
                    pol, position, _ = best
                low = max(0, position - search)
                window = r[out, low:position + search + HEADER]
                corr = np.correlate(window, self.header[pol], mode="valid")
                position = low + int(np.argmax(np.abs(corr)))
                seg = r[out, position:position + length]
                value = np.sum(seg[:HEADER] * np.conj(self.header[pol]))
                level = math.sqrt(np.mean(np.abs(seg) ** 2) * np.mean(np.abs(self.header[pol]) ** 2))
                if abs(value) < 0.5 * HEADER * level:
                    pol = None
                    position += length
                    continue
                decided = self.const.decide(seg[self.data] * quarter_turn(value))
                if anchor is None:
                    misses = np.sum(decided[None] != self.sent[pol], axis=(1, 2))
                    if misses.min() < 0.25 * decided.size:
                        anchor = (position, int(np.argmin(misses)))
                if anchor is not None:
                    index = anchor[1] + int(round((position - anchor[0]) / length))
                    if 0 <= index < self.frames and (out, index) not in seen:
                        seen.add((out, index))
                        errors = int(np.sum(decided != self.sent[pol, index]))
                        old = result.get(index, (0, 0))
                        result[index] = (old[0] + errors, old[1] + decided.size)
                position += length
        return result

    def beat_errors(self, frames):
        """frames: per superframe of the output port, [pairs][4] LLRs."""
        result = {}
        index = None
        pairs = int(np.sum(self.data))
        for llr in frames:
            if llr.shape[0] != pairs:
                continue
            decided = np.stack([llr[:, 0:2], llr[:, 2:4]]) < 0
            if index is None or index >= self.frames or np.mean(decided != self.negative[:, index]) > 0.25:
                misses = np.sum(decided[:, None] != self.negative, axis=(0, 2, 3))
                if misses.min() >= 0.25 * decided.size:
                    index = None
                    continue
                index = int(np.argmin(misses))
            errors = int(np.sum(decided != self.negative[:, index]))
            old = result.get(index, (0, 0))
            result[index] = (old[0] + errors, old[1] + decided.size)
            index += 1
        return result


def total(counts, frames):
    errors = sum(counts.get(k, (0, 0))[0] for k in frames)
    bits = sum(counts.get(k, (0, 0))[1] for k in frames)
    return errors, bits


@dataclass
class Result:
    bits: int
    errors: int
    ber: float
    theory: float


def simulate(fmt="qpsk", ebn0_db=7.0, bits=1 << 21, rotation=0.0, seed=1, skip_frames=100, **fiber_kw):
    rng = np.random.default_rng(seed)
    cfg = RxConfig(fmt=fmt)
    frame = cfg.frame
    const = Constellation(fmt)
    data_per_frame = int(np.sum(frame.marks() == 0)) * 2 * const.bits
    num_frames = bits // data_per_frame + skip_frames + 4
    tx = transmit(num_frames, fmt, frame, rng)
    fiber = Fiber(ebn0_db=ebn0_db, rotation_rad_s=rotation, **fiber_kw)
    samples = channel(tx, fiber, fmt, rng)
    scorer = Scorer(tx.symbols, fmt, frame)
    counts = scorer.errors_by_frame(receive(samples, cfg), skip_frames * frame.length)
    errors, total_bits = total(counts, range(skip_frames, num_frames))
    return Result(total_bits, errors, errors / max(1, total_bits), float(ber_awgn(fmt, ebn0_db)))


# =============================================================================
# Testbench-format stimulus for the bit-true model
# =============================================================================
def pilot_codes(rng, frame):
    """Known 2-bit codes: [pol][64 header + 128 pilots]."""
    return rng.integers(0, 4, size=(2, 64 + 128))


def pilot_words(codes):
    bits = 0
    for pol in range(2):
        for i in range(64):
            bits |= int(codes[pol, i]) << (128 * pol + 2 * i)
        for k in range(128):
            bits |= int(codes[pol, 64 + k]) << (256 + 256 * pol + 2 * k)
    return [(bits >> (32 * w)) & 0xFFFFFFFF for w in range(24)]


def framed_symbols(num_frames, fmt, frame, codes, rng):
    const = Constellation(fmt)
    marks = frame.marks()
    length = frame.length
    bits = const.random_bits(rng, (2, length * num_frames))
    symbols = const.map(bits)
    for pol in range(2):
        for f in range(num_frames):
            base = f * length
            for j in range(length):
                if marks[j] == 1:
                    q = codes[pol, j]
                elif marks[j] == 2:
                    q = codes[pol, 64 + (j - 64) // frame.pilot_period]
                else:
                    continue
                re = -1.0 if q & 1 else 1.0
                im = -1.0 if q & 2 else 1.0
                symbols[pol, base + j] = (re + 1j * im) / math.sqrt(2)
    return symbols, bits


def write_input(run_dir, lanes=64, frames=4, ebn0_db=12.0, seed=1, gap_every=0,
                pilot_period=64, pilot_groups=31, num_taps=8, num_samp=4, mu_shift=13,
                offset_symbols=0, rotation=0.0, freq_offset=0.0, timing_offset=0.0, snap_target=None,
                rms_lsb=16.0, extra_writes=(), fmt="qpsk", cma_radius=0x200, **fiber_kw):
    rng = np.random.default_rng(seed)
    frame = FrameFormat(pilot_period, pilot_groups)
    codes = pilot_codes(rng, frame)
    symbols, _ = framed_symbols(frames, fmt, frame, codes, rng)
    symbols = np.roll(symbols, offset_symbols, axis=1)
    tx = TxOut(symbols, None, None, None, None)
    taps = rrc_taps(0.25, 2, 16)
    up = np.zeros((2, symbols.shape[1] * 2), dtype=complex)
    up[:, ::2] = symbols
    tx.samples = np.stack([signal.fftconvolve(up[p], taps)[len(taps) // 2:][:up.shape[1]] for p in range(2)]) * math.sqrt(2)
    if timing_offset:
        tx.samples = np.stack([fractional_delay(tx.samples[p], timing_offset) for p in range(2)])
    fiber = Fiber(ebn0_db=ebn0_db, rms_lsb=rms_lsb, rotation_rad_s=rotation, freq_offset_hz=freq_offset,
                  baud=lanes / 2 * CLOCK_HZ, **fiber_kw)
    samples = channel(tx, fiber, fmt, rng).astype(np.complex128)

    os.makedirs(run_dir, exist_ok=True)
    lines = []
    writes = [
        (0x054, 0x8000), (0x064, cma_radius << 16),
        (0x05C, (mu_shift << 24) | (num_samp << 16) | (num_taps << 8) | FORMAT_CODES[fmt]),
        (0x078, (110 << 24) | (4 << 16) | (pilot_groups << 8) | pilot_period),
    ]
    writes += [(0x880 + 4 * w, word) for w, word in enumerate(pilot_words(codes))]
    writes += list(extra_writes)
    writes += [(0x07C, 1), (0x008, 2), (0x008, 0)]
    if snap_target is not None:
        writes += [(0x208, snap_target), (0x200, 0x101)]
    # Writes two cycles apart, clear of the wait state after rst_n
    lines += ["G", "G"]
    for addr, data in writes:
        lines.append(f"W {addr:03x} {data:08x} f")
        lines += ["G", "G"]
    for _ in range(4):
        lines.append("G")

    count = samples.shape[1] // lanes
    for block in range(count):
        if gap_every and block % gap_every == gap_every - 1:
            lines.append("G")
        chunk = samples[:, block * lanes:(block + 1) * lanes]
        word = 0
        for lane in range(lanes):
            fields = (chunk[0, lane].real, chunk[0, lane].imag, chunk[1, lane].real, chunk[1, lane].imag)
            for k, value in enumerate(fields):
                word |= (int(value) & 0xFF) << (32 * lane + 8 * k)
        lines.append(f"I {word:0{lanes * 8}x}")
    for _ in range(400):
        lines.append("G")
    with open(os.path.join(run_dir, "input.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    np.save(os.path.join(run_dir, "tx_symbols.npy"), symbols)
    return symbols


def main():
    parser = argparse.ArgumentParser(description="floating-point receive chain")
    parser.add_argument("--fmt", default="qpsk", choices=sorted(BITS_PER_SYMBOL))
    parser.add_argument("--ebn0", type=float, default=7.0)
    parser.add_argument("--bits", type=int, default=1 << 21)
    parser.add_argument("--rotation", type=float, default=0.0, help="S3 rotation in rad/s")
    parser.add_argument("--freq", type=float, default=0.0, help="frequency offset in Hz")
    parser.add_argument("--linewidth", type=float, default=0.0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tracking", action="store_true",
                        help="compare the BER at rest with the BER at --rotation (default 100 krad/s)")
    parser.add_argument("--write-input", metavar="DIR", help="write a testbench input file instead")
    parser.add_argument("--lanes", type=int, default=64)
    parser.add_argument("--frames", type=int, default=4)
    parser.add_argument("--pilot-period", type=int, default=64)
    parser.add_argument("--pilot-groups", type=int, default=31)
    parser.add_argument("--mu-shift", type=int, default=13)
    parser.add_argument("--timing-offset", type=float, default=0.0, help="sample delay of the input")
    parser.add_argument("--snap", type=int, help="request a tap snapshot of this block")
    args = parser.parse_args()

    if args.write_input:
        write_input(args.write_input, args.lanes, args.frames, args.ebn0, args.seed,
                    pilot_period=args.pilot_period, pilot_groups=args.pilot_groups, mu_shift=args.mu_shift,
                    rotation=args.rotation, freq_offset=args.freq, timing_offset=args.timing_offset,
                    snap_target=args.snap)
        return 0

    if args.tracking:
        rotation = args.rotation or 1e5
        rest = simulate(args.fmt, args.ebn0, args.bits, 0.0, args.seed,
                        freq_offset_hz=args.freq, linewidth_hz=args.linewidth)
        moving = simulate(args.fmt, args.ebn0, args.bits, rotation, args.seed,
                          freq_offset_hz=args.freq, linewidth_hz=args.linewidth)
        rise = moving.ber / max(rest.ber, 1e-12) - 1
        print(f"{args.fmt} Eb/N0 {args.ebn0:.2f} dB: BER at rest {rest.ber:.4e}, "
              f"at {rotation:.3g} rad/s {moving.ber:.4e}, rise {100 * rise:.1f} % (limit 10 %)")
        return 0

    result = simulate(args.fmt, args.ebn0, args.bits, args.rotation, args.seed,
                      freq_offset_hz=args.freq, linewidth_hz=args.linewidth)
    print(f"{args.fmt} Eb/N0 {args.ebn0:.2f} dB rotation {args.rotation:.3g} rad/s: "
          f"{result.errors} errors in {result.bits} bits, BER {result.ber:.4e} "
          f"(AWGN theory {result.theory:.4e})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
