# =============================================================================
# vectors.py : testbench input and output file formats
# =============================================================================

from dataclasses import dataclass, field


@dataclass
class Cycle:
    writes: list = field(default_factory=list)
    valid: bool = False
    tdata: int = 0
    tready: object = None


@dataclass(frozen=True)
class Beat:
    tdata: int
    tkeep: int
    tlast: int
    tuser: int


@dataclass(frozen=True)
class Snapshot:
    seq: int
    taps: int


# -----------------------------------------------------------------------------
# input.txt
# -----------------------------------------------------------------------------
def read_input(path):
    """Return the cycles and the width in bits of the widest I word."""
    cycles = []
    pending = Cycle()
    data_bits = 0

    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            tokens = line.split()
            while tokens:
                kind = tokens.pop(0)
                if kind == "X":
                    tokens = []
                elif kind == "W":
                    addr, data, strb = (int(t, 16) for t in tokens[:3])
                    tokens = tokens[3:]
                    pending.writes.append((addr, data, strb))
                elif kind == "I":
                    word = tokens.pop(0)
                    data_bits = max(data_bits, 4 * len(word))
                    pending.valid = True
                    pending.tdata = int(word, 16)
                    cycles.append(pending)
                    pending = Cycle()
                elif kind == "G":
                    cycles.append(pending)
                    pending = Cycle()
                elif kind == "T":
                    # A T line belongs to the cycle whose I or G line it
                    # follows, or to the first cycle if it comes first.
                    level = bool(int(tokens.pop(0)))
                    if cycles and not pending.writes:
                        cycles[-1].tready = level
                    else:
                        pending.tready = level
                else:
                    raise ValueError(f"{path}:{number}: unknown record {kind}")

    if pending.writes or pending.tready is not None:
        cycles.append(pending)
    return cycles, data_bits


# -----------------------------------------------------------------------------
# beats.txt and snapshots.txt
# -----------------------------------------------------------------------------
def beat_line(beat, symbols, slot_w, tuser_w):
    data_digits = (symbols * slot_w + 3) // 4
    keep_digits = (symbols + 3) // 4
    user_digits = (tuser_w + 3) // 4
    return (f"{beat.tdata:0{data_digits}x} {beat.tkeep:0{keep_digits}x} "
            f"{beat.tlast:d} {beat.tuser:0{user_digits}x}")


def snapshot_line(snapshot, taps_bits):
    return f"{snapshot.seq:04x} {snapshot.taps:0{(taps_bits + 3) // 4}x}"


def write_beats(path, beats, symbols, slot_w, tuser_w):
    with open(path, "w") as handle:
        for beat in beats:
            handle.write(beat_line(beat, symbols, slot_w, tuser_w) + "\n")


def write_snapshots(path, snapshots, taps_bits):
    with open(path, "w") as handle:
        for snapshot in snapshots:
            handle.write(snapshot_line(snapshot, taps_bits) + "\n")


def write_cycle_slips(path, events):
    with open(path, "w") as handle:
        for cycle, count in events:
            handle.write(f"{cycle} {count}\n")


def read_beats(path):
    beats = []
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            tdata, tkeep, tlast, tuser = tokens[:4]
            beats.append(Beat(int(tdata, 16), int(tkeep, 16), int(tlast, 16), int(tuser, 16)))
    return beats


def read_snapshots(path):
    snapshots = []
    with open(path) as handle:
        for line in handle:
            tokens = line.split()
            if not tokens or tokens[0].startswith("#"):
                continue
            snapshots.append(Snapshot(int(tokens[0], 16), int(tokens[1], 16)))
    return snapshots
