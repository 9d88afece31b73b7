# =============================================================================
# top.py : cycle loop chaining the unit models as dl_top does
# =============================================================================

from collections import deque
from dataclasses import replace

import numpy as np

from .cpr import Cpr
from .csr import Csr
from .demap import OutputFifo, Packer
from .fixed import seq_ge, seq_in
from .foe import MARK_DATA, Foe
from .frame import Frame
from .grad import Err, Grad
from .ingress import Ingress, IngressOut, unpack_block
from .interp import Gearbox, InterpFront
from .mimo import Mimo
from .mon import Mon
from .params import LAT_INGRESS, SEQ_MOD
from .ted import Ted, idle_fields
from .vectors import Beat, Snapshot

FRAME_PORT = 0
EQ_PORT    = 1


class CfgStage:
    """Active configuration of one symbol stage."""

    def __init__(self, csr):
        self.csr = csr
        self.active = csr.cfg

    def at(self, seq):
        csr = self.csr
        if seq is not None and csr.pend and seq == csr.target:
            self.active = csr.cfg
        return self.active

    def lanes(self, seq, select, symbols):
        """fmt and cma_radius of each output and lane of a unit ahead of the
        X/Y alignment. select holds cfg_if.target and the superframe starts
        of the previous cycle."""
        active = self.at(seq)
        csr = self.csr
        fmt = np.full((2, symbols), active.fmt, dtype=np.int64)
        radius = np.full((2, symbols), active.cma_radius, dtype=np.int64)
        if seq is None or not csr.pend:
            return fmt, radius
        take = lanes_taking_commit(seq, *select, symbols)
        fmt[take] = csr.cfg.fmt
        radius[take] = csr.cfg.cma_radius
        return fmt, radius

    def before(self, seq):
        """The value of a step that decides in the step of the block itself.

        The target block's own step still sees the old value.
        """
        active = self.active
        self.at(seq)
        return active


def lanes_taking_commit(seq, target, starts, symbols):
    """Lanes of block seq that take the committed set while a commit is
    pending: every lane of the target block, and per output the lanes from
    block target - back, lane on, up to the target block."""
    take = np.zeros((2, symbols), dtype=bool)
    if seq == target:
        take[:] = True
        return take
    if seq_ge(seq, target):
        return take
    for out, (back, lane) in enumerate(starts):
        first = (target - back) % SEQ_MOD
        if seq == first:
            take[out] = np.arange(symbols) >= lane
        elif seq_ge(seq, first):
            take[out] = True
    return take


def superframe_starts(ref, delay, symbols):
    """sfs.start of each output: blocks back and lane of header symbol 0."""
    starts = []
    for out in range(2):
        d = delay if out == 1 - ref else 0
        starts.append((-(-d // symbols), (symbols - d % symbols) % symbols))
    return starts


# =============================================================================
# Hard decisions of the packed pairs
# =============================================================================
# The slicer and the Gray labels are written out here from Carrier Recovery,
# section 1.4, and the Soft Demapping chapter, apart from dl_model.demap, so
# the LLR signs on the port are checked against a second reading of the spec.
LEVELS = {1: 4, 2: 8}
THRESHOLDS = {
    0: (0,),
    1: (-114, 0, 115),
    2: (-168, -112, -56, 0, 56, 112, 168),
}


def pair_bits(fmt):
    return 2 * (LEVELS.get(fmt, 2).bit_length() - 1)


def rail_label(value, fmt):
    levels = LEVELS.get(fmt, 2)
    index = sum(value >= threshold for threshold in THRESHOLDS.get(fmt, THRESHOLDS[0]))
    return (index ^ (index >> 1)) ^ (levels // 2)


def pair_label(r, lane, fmt):
    """c[0 .. m-1] of X at bits 0 .. m-1 and of Y at bits m .. 2m-1."""
    m = pair_bits(fmt)
    half = m // 2
    word = 0
    for pol in range(2):
        for rail in range(2):
            label = rail_label(int(r[pol, lane, rail]), fmt)
            for k in range(half):
                if label >> (half - 1 - k) & 1:
                    word |= 1 << (pol * m + rail * half + k)
    return m, word


def record_labels(packer, labels):
    """Wrap the packer so that every pair it takes leaves its label in labels."""
    pack = packer._pack

    def wrapped(block, usable, nv, fmt, nxt, nxt_usable):
        if usable and (packer.open or block.sf_start):
            for lane in range(packer.symbols):
                if block.ksb_mark[0, lane] == MARK_DATA:
                    labels.append(pair_label(block.r, lane, fmt))
        return pack(block, usable, nv, fmt, nxt, nxt_usable)
    packer._pack = wrapped


def pack_taps(bank, max_taps):
    word = 0
    for i in range(2):
        for j in range(2):
            for m in range(max_taps):
                re, im = (int(v) & 0x3FF for v in bank[i, j, m])
                word |= ((im << 10) | re) << (20 * ((2 * i + j) * max_taps + m))
    return word


class Datapath:
    """Every register behind the datapath reset."""

    def __init__(self, build, csr, labels=None):
        self.build = build
        cfg = csr.cfg

        # Sample domain
        self.ingress = Ingress(build.lanes, build)
        self.ted = Ted(build)
        self.front = InterpFront(build)
        self.gearbox = Gearbox(build)
        self.smp_cfg = cfg
        self.agc_run = 1
        self.ted_run = 0
        self.mark_next = False
        self.sample_step = 0
        self.ingress_out = {}
        self.nco_prev = idle_fields(build.itp_lanes, 0)
        self.symbols_next = []
        self.symbols_source = (0, 0)
        self.form_start = (0, 0)
        self.zero_block = IngressOut(np.zeros((2, build.lanes, 2), dtype=np.int64), False, 0)

        # Symbol domain
        self.mimo = Mimo(build, cfg)
        self.grad = Grad(build, build.upd_delay)
        self.grad.default_cfg = cfg
        self.err = Err(build)
        self.foe = Foe(build)
        self.foe.foe_bank = cfg.pilot_bank
        self.cpr = Cpr(build)
        self.frame = Frame(build, cfg)
        self.packer = Packer(build)
        if labels is not None:
            record_labels(self.packer, labels)
        self.mon = Mon(build, cfg)
        self.ctl = self.mon.ctl
        self.stages = {name: CfgStage(csr) for name in ("mimo", "grad", "err", "foe", "cpr", "frame", "rotator", "demap",
                                                       "mon")}
        self.coef = None
        self.released = None
        self.accepted = None
        self.pending_beats = deque()
        self.demap_seq = None

        # Requests to the gearbox: raised in one cycle, examined in the next
        self.raised = {}
        self.done_next = []
        self.reject_next = []


class Top:
    def __init__(self, build):
        self.build = build
        self.csr = Csr(build)
        self.fifo = OutputFifo(build)
        # The sink is taken as ready until the input file says otherwise.
        self.tready = True
        self.in_reset = False
        self.dp_reset_q = False
        self.reset_seen = False
        self.smp_hit = False
        self.snapshots = []
        self.cycle = 0
        self.labels = []
        # Counter events kept over the datapath reset, as the counters are
        self.cycle_slips = []
        self.dp = Datapath(build, self.csr, self.labels)
        self.starts_reg = superframe_starts(0, 0, build.symbols)
        self.select_next = (self.csr.target, self.starts_reg)
        self.lane_select = self.select_next

    # =========================================================================
    # Sample domain, one step
    # =========================================================================
    def sample_step(self, raw, release):
        dp = self.dp
        dp.sample_step += 1
        t = dp.sample_step
        csr = self.csr

        # Named-block settings seen in this step
        start_seq, start_cnt = dp.form_start
        hit_cfg = csr.smp_pend and seq_in(start_seq, start_cnt, csr.target)
        ctl = self.ctl_start
        hit_ctl = ctl.smp_pend and seq_in(start_seq, start_cnt, ctl.smp_target)

        # Ingress takes the block that leaves its input register
        zone = dp.ingress.zones.flag(start_seq, start_cnt, dp.smp_cfg)
        result = dp.ingress.process(unpack_block(raw, self.build.lanes), dp.smp_cfg, dp.agc_run, dp.mark_next,
                                    zone)
        dp.mark_next = False
        dp.ingress_out[t + LAT_INGRESS] = result
        presented = dp.ingress_out.pop(t, dp.zero_block)
        fields = dp.nco_prev

        # Interpolator and pairing, then the gearbox write of last step's symbols
        (count, on_time, values, _), symbols, source = dp.front.step(presented.data, fields, presented.agc_gain)
        lost = dp.gearbox.write(dp.symbols_next, release, t, presented.cfg_mark, *dp.symbols_source)
        dp.symbols_next = symbols
        dp.symbols_source = source
        dp.form_start = (dp.gearbox.start_seq, dp.gearbox.start_cnt)

        # Timing loop
        dp.nco_prev = dp.ted.step(count, on_time, values, dp.smp_cfg, dp.ted_run)

        # Settings load at the end of the step. Every load marks the next block,
        # even when the sample fields did not change.
        if hit_cfg:
            dp.smp_cfg = csr.cfg
            dp.mark_next = True
            self.smp_hit = True
        if hit_ctl:
            dp.agc_run = ctl.agc_run
            dp.ted_run = ctl.ted_run
            if dp.ctl.smp_target == ctl.smp_target:
                dp.ctl.smp_pend = 0
        dp.ingress.zones.end_step(start_cnt, dp.smp_cfg)
        return lost

    # =========================================================================
    # Symbol domain, one step
    # =========================================================================
    def symbol_step(self, block):
        dp = self.dp
        build = self.build
        csr = self.csr
        q = block.seq
        ctl = replace(dp.ctl)
        data = block.samples()

        # Equalizer
        cfg_m = dp.stages["mimo"].at(q)
        mimo_out = dp.mimo.step(q, data, block, dp.coef, cfg_m)
        if csr.snap.pending and csr.snap.target == q:
            self.snapshots.append(Snapshot(q, pack_taps(dp.mimo.bank, build.max_taps)))
            csr.snap.pending = False

        # Carrier recovery
        foe_status = (dp.foe.loaded, dp.foe.perr, dp.foe.final)
        seq_f = mimo_out[1].seq if mimo_out is not None else None
        foe_out = dp.foe.step(mimo_out, dp.stages["foe"].at(seq_f), ctl.foe_run,
                              dp.frame.map_state, csr.pilot)
        seq_c = foe_out.sb.seq if foe_out is not None and foe_out.sb is not None else None
        lane_fmt, _ = dp.stages["cpr"].lanes(seq_c, self.lane_select, build.symbols)
        cpr_out = dp.cpr.step(foe_out, dp.stages["cpr"].at(seq_c), lane_fmt)

        # Error and gradient
        seq_e = cpr_out.sb.seq if cpr_out is not None and cpr_out.sb is not None else None
        lanes = dp.stages["err"].lanes(seq_e, self.lane_select, build.symbols)
        err_out = dp.err.step(cpr_out if cpr_out is not None and cpr_out.live else None,
                              ctl.eq_run, dp.stages["err"].at(seq_e), ctl.err_mode, lanes, state=ctl.state)
        tap = TapView(csr)
        dp.coef = dp.grad.step(q, data, block, err_out, ctl.eq_init, tap, dp.stages["grad"].at, ctl.eq_kick)
        if dp.grad.load_done:
            csr.load.pending = False
        if dp.grad.new_request is not None:
            self.grad_request = dp.grad.new_request

        # Framing
        frame_lock = dp.frame.lock
        bank_bits = csr.pilot[dp.foe.foe_bank]
        dp.frame.search_step(foe_out, dp.stages["frame"].at, ctl.frame_run, bank_bits)
        loss = dp.frame.loss_pulse
        frm = dp.frame.output_step(cpr_out, dp.stages["rotator"].at)
        cslip = dp.frame.cslip.any()
        if cslip:
            self.cycle_slips.append((self.cycle, int(dp.frame.cslip.sum())))

        # Demapper, monitor
        live_d = frm is not None and frm.sb is not None and bool(frm.sb.live)
        seq_d = frm.sb.seq if live_d else None
        beats = dp.packer.step(frm, ctl.track, ctl.nv, dp.stages["demap"].at(seq_d).fmt)
        dp.pending_beats.extend(beats)
        dp.demap_seq = seq_d
        if live_d:
            dp.mon.step(frm, self.agc_settled, frame_lock, dp.stages["mon"].before(seq_d), err_out,
                        *foe_status, cpr=cpr_out)

        # The loss and slip pulses of dl_frame follow the step that found
        # them, so dl_mon sees them from its next step on
        if loss:
            dp.mon.note_loss()
        if cslip:
            dp.mon.note_cslip()

    # =========================================================================
    # One clock cycle
    # =========================================================================
    def step_cycle(self, cycle):
        build = self.build
        csr = self.csr
        dp = self.dp
        fifo = self.fifo
        if cycle.tready is not None:
            self.tready = cycle.tready

        demap_hit = None
        self.smp_hit = False

        # dl_frame registers the superframe starts from its pair, and dl_cpr
        # and dl_err register them again with the target, so a pair taken in
        # a step of cycle c reaches a step in cycle c + 3 or later.
        self.lane_select = self.select_next
        self.select_next = (csr.target, self.starts_reg)
        self.starts_reg = superframe_starts(dp.frame.ref, dp.frame.delay, build.symbols)
        rel = dp.gearbox.rel_seq if dp.gearbox.rel_valid else 0
        env = {"rel": rel, "foe_bank": dp.foe.foe_bank}

        if self.in_reset:
            if not self.reset_seen:
                fifo.abort_open()
            self.reset_seen = True
            self.dp = dp = Datapath(build, csr, self.labels)
        else:
            self.reset_seen = False
            self.agc_settled = dp.ingress.agc_settled
            self.ctl_start = replace(dp.ctl)
            gearbox = dp.gearbox
            frame_seen = (dp.frame.sf_valid, dp.frame.sf_seq, dp.smp_cfg)

            # Answers to shift requests pulse in this cycle
            raised_next = {}
            self._deliver_answers()

            # Symbol step for the block released last cycle
            self.grad_request = None
            if dp.released is not None:
                self.symbol_step(dp.released)
                dp.released = None
                demap_hit = dp.demap_seq

            # A request set in this cycle is seen by the gearbox in the next
            request = dp.frame.request()
            if request is not None:
                raised_next[FRAME_PORT] = request

            # Sample step for the block accepted last cycle
            release = gearbox.can_release()
            if dp.accepted is not None:
                self.sample_step(dp.accepted, int(release))
            else:
                gearbox.no_write(int(release))
            if release:
                dp.released = gearbox.release()
            dp.ingress.zones.cycle(*frame_seen)

            # Requests raised last cycle are examined after this cycle's write
            for port, (target, direction) in dp.raised.items():
                if not gearbox.offer(port, target, direction):
                    dp.reject_next.append(port)
            if self.grad_request is not None:
                raised_next[EQ_PORT] = self.grad_request
            dp.raised = raised_next
            dp.done_next.extend(gearbox.shift_done)
            dp.reject_next.extend(gearbox.rejected)
            gearbox.shift_done = []
            gearbox.rejected = []

            dp.accepted = cycle.tdata if cycle.valid else None

        # Output FIFO and port
        offered = dp.pending_beats.popleft() if dp.pending_beats else None
        fifo.cycle(offered, self.tready)

        # Register writes and end-of-cycle control
        for addr, data, strb in cycle.writes:
            csr.write(addr, data, strb, env)
        csr.end_cycle({
            "sf_valid": dp.frame.sf_valid,
            "sf_seq": dp.frame.sf_seq,
            "rel": rel,
            "demap_hit": demap_hit,
            "smp_hit": self.smp_hit,
        })
        self.in_reset = self.dp_reset_q
        self.dp_reset_q = csr.dp_reset
        self.cycle += 1

    def _deliver_answers(self):
        dp = self.dp
        for port in dp.done_next:
            if port == FRAME_PORT:
                dp.frame.request_done()
            else:
                dp.grad.request_answered()
        for port in dp.reject_next:
            if port == FRAME_PORT:
                dp.frame.request_rejected()
            else:
                dp.grad.request_answered()
        dp.done_next = []
        dp.reject_next = []

    # =========================================================================
    # Outputs
    # =========================================================================
    def beats(self):
        return [Beat(data, keep, last, user) for data, keep, last, user in self.fifo.accepted]


class TapView:
    def __init__(self, csr):
        self.load_pending = csr.load.pending
        self.load_target = csr.load.target
        self.load_taps = csr.load_taps() if csr.load.pending else None


def run(cycles, build):
    top = Top(build)
    for cycle in cycles:
        top.step_cycle(cycle)
    return top
