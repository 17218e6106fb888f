import numpy as np

import channel
import frame

# CD compensation, as in the cdc section of the specification
POINTS = 1024
OVERLAP = 384
NEW = POINTS - OVERLAP
DELAY = OVERLAP // 2
K_Q = 1039429302
CARRIER_BEATS = 2**12  # carrier measurement window
CARRIER_DONE = 24  # clocks from the window's last beat to carrier_done
SETTLE = 256  # ACQ_SETTLE, clocks

# timing loop of pdsp_tr at its register defaults, steps in input samples per output sample
T_NOM = round(2**32 * 61.44 / 61.0) / 2**32
T_LIMIT = round(T_NOM * 2**32 * 300e-6) / 2**32
TR_BLOCK = 16  # output words per detector block
TR_KI_SHIFT = 18
TR_LOCK_THRESH = 6554 / 4096  # sum of |e| over 16 updates, in output samples
TR_DELAY_WORDS = 33  # from a group's last word on o_x to the first word made with its step

# register defaults of the carrier path, angles in radians per symbol
ANGLE = 2 * np.pi / 1024
FOE_M = 8
FOE_M_FAST = 1
FOE_BLOCK = 16  # beats
FOE_FAST = 64 * 2**10 * 2 * np.pi / 2**24  # fast_thresh
FOE_STEP_BEAT = 64 * ANGLE  # step_thresh, mean difference of one beat
FOE_STEP_UPDATE = 3 * 64 * 2**9 * 2 * np.pi / 2**24  # 3·step_thresh·2^9, innovation
FOE_LIMIT = 8191 / 65536 * 2 * np.pi
FOE_DETECT_LEVEL = 24 * 64 / 65536 * 2 * np.pi  # 24·step_thresh, residual of the step detector
FOE_DETECT_DELAY = 4  # beats from a window to the beat that it judges
FOE_BOUND_UPDATES = 16
FOE_LOCK_ON = 52 * ANGLE  # mean |delta|
FOE_LOCK_OFF = 56 * ANGLE
WEIGHTS = np.array([1, 1, 2, 3, 4, 8, 4, 3, 2, 1, 1], dtype=float)

# equalizer, with the gain of one update per symbol at the nominal input level
TAPS = 15
EQ_BLOCK_BEATS = 2  # block_shift 1
MU = 2.0**-9  # mu_cma_shift 8 and mu_dd_shift 9 at that block length
LEAK = 2.0**-20
TAP_DELAY_BEATS = 30  # from a block's last beat to the first beat filtered with its taps
CMA_SYMBOLS = 40000

# frame
HDR_THRESH = 96
MISS_LIMIT = 3
REL_UNIT = 2 * np.pi / 1024
REL_THRESH = 40
ERASE_HALF = 4
LOC_MARGIN = 32
NEAR = 5  # symbols each side of a reference, the half width of the carrier window
MOVE_RUN = 10
SUSPECT_RUN = 3
RUN_MAX = 15
SEARCH = (-2, -1, 1, 2)


def cd_filter(disp, carrier=0):
    """Per-bin response with the integer mask and taper of pdsp_cdc, centred on the carrier bin."""
    k = np.fft.fftfreq(POINTS, 1.0 / POINTS).astype(np.int64)
    delta_f = channel.FS / POINTS
    kcd = np.pi * channel.WAVELENGTH**2 * delta_f**2 / channel.LIGHT * 1e-3
    kd = (int(disp) * K_Q + (1 << 23)) >> 24
    m = abs(kd) * np.abs(k - carrier)
    thresholds = 3 * (1 << 21) * (48 + np.arange(16))
    z = np.sum(m[:, None] > thresholds[None, :], axis=1)
    amplitude = (1 + np.cos(np.pi * z / 16)) / 2
    linear = 2 * np.pi * DELAY / POINTS + 2 * kcd * disp * carrier
    return amplitude * np.exp(1j * (kcd * disp * k.astype(float)**2 - linear * k))


def carrier_bin(pols, first_beat, lanes):
    """Carrier bin from the lag-one products of both polarizations over the measurement window."""
    width = 2 * lanes
    count = min(16, lanes)
    at = 1 + np.arange(count) * (width // count)
    beats = pols[:, first_beat * width:(first_beat + CARRIER_BEATS) * width].reshape(2, -1, width)
    lag = np.sum(beats[:, :, at] * np.conj(beats[:, :, at - 1]))
    k0 = int(np.rint(np.angle(lag) * POINTS / (2 * np.pi)))
    return int(np.clip(k0, -POINTS // 16, POINTS // 16))


def cdc_timing(lanes):
    """Clocks of pdsp_cdc at this lane count: latency and block start to its bin product."""
    width = 2 * lanes
    beats = NEW // width
    parallel = 1
    while parallel * beats < POINTS:
        parallel *= 2
    slots = POINTS // parallel
    stages = int(np.log2(POINTS))
    return beats + 3 * slots + 6 + 6 * stages, beats + slots + 1 + 3 * stages


def carrier_stage(pols, dark, lanes, disp):
    """Carrier measurement of the scan stage, the compensated samples and the dark flags for tr.

    The sequencer pulses the measurement in the clock after it enters the scan stage (after
    reset and after every LOS). With the scan skipped it waits for carrier_done, then for the
    bank with the new carrier bin, which is filled after carrier_done and takes over at the
    next block start, and then ACQ_SETTLE clocks more before it moves to timing. tr is held
    at its nominal step until then, which the model expresses as a dark stretch for tr
    alone. Only the first measurement sets the bin, so a later one finds its bank in use.
    """
    width = 2 * lanes
    latency, product = cdc_timing(lanes)
    light = np.flatnonzero(~dark[:pols.shape[1]])
    starts = [int(light[0])] + [int(i) for i in light[1:] if dark[i - 1]] if light.size else []
    held = dark.copy()
    carrier = 0
    switch = None
    for number, start in enumerate(starts):
        first_beat = -(-start // width) + 1
        done = first_beat + CARRIER_BEATS - 1 + CARRIER_DONE
        release = done + 1 + SETTLE
        if number == 0 and (first_beat + CARRIER_BEATS) * width <= pols.shape[1]:
            carrier = carrier_bin(pols, first_beat, lanes)
            fill_end = done + 1 + POINTS // 8 + 32
            block = -(-(fill_end - product) // (NEW // width))
            switch = NEW * block
            release = block * (NEW // width) + product + 1 + SETTLE
        held[start:max(start, (release - latency) * width - DELAY)] = True
    if disp == 0:
        return pols, held, carrier, switch
    before = np.array([overlap_save(p, cd_filter(disp)) for p in pols])
    if switch is None:
        return before, held, carrier, switch
    after = np.array([overlap_save(p, cd_filter(disp, carrier)) for p in pols])
    cut = max(switch - DELAY, 0)
    return np.concatenate([before[:, :cut], after[:, cut:]], axis=1), held, carrier, switch


def overlap_save(signal, response):
    blocks = (signal.size + NEW - 1) // NEW
    padded = np.concatenate([np.zeros(OVERLAP, complex), signal, np.zeros(blocks * NEW - signal.size, complex)])
    index = np.arange(blocks)[:, None] * NEW + np.arange(POINTS)[None, :]
    out = np.fft.ifft(np.fft.fft(padded[index], axis=1) * response, axis=1)
    return out[:, OVERLAP:].reshape(-1)[DELAY:signal.size]


def ingress(codes):
    """DC removal, orthogonalization and unit power per polarization."""
    lanes = codes.astype(float)
    lanes -= lanes.mean(axis=1, keepdims=True)
    pols = []
    for pol in range(2):
        i = lanes[2 * pol]
        q = lanes[2 * pol + 1]
        q = q - np.mean(i * q) / np.mean(i * i) * i
        i = i / np.sqrt(np.mean(i * i))
        q = q / np.sqrt(np.mean(q * q))
        pols.append((i + 1j * q) / np.sqrt(2))
    return np.array(pols)


def cubic(signal, positions):
    base = np.floor(positions).astype(np.int64)
    mu = positions - base
    xm1, x0, x1, x2 = (signal[base + d] for d in (-1, 0, 1, 2))
    c0 = x0
    c1 = x1 - xm1 / 3 - x0 / 2 - x2 / 6
    c2 = (xm1 + x1) / 2 - x0
    c3 = (x2 - xm1) / 6 + (x0 - x1) / 2
    return ((c3 * mu + c2) * mu + c1) * mu + c0


def detector_sums(x, y, before, detector):
    """Clock-tone matrix of the words of x and y, each (words, N) of prefiltered samples.

    before holds the filtered element before element 0 of each word.
    """
    n = x.shape[1]
    s = (-1.0) ** np.arange(n)
    head = s[:detector]
    xa, ya = x[:, :detector], y[:, :detector]
    a_xx = np.sum(head * 2 * np.abs(xa)**2)
    a_yy = np.sum(head * 2 * np.abs(ya)**2)
    zz = np.sum(head * 2 * xa * np.conj(ya))
    # pairs from element -1 to D-2, with s(-1) = -1
    xl = np.concatenate([before[0][:, None], x[:, :detector]], axis=1)
    yl = np.concatenate([before[1][:, None], y[:, :detector]], axis=1)
    sl = np.concatenate([[-1.0], head[:-1]])
    l_xx = np.sum(sl * 2 * np.real(xl[:, :-1] * np.conj(xl[:, 1:])))
    l_yy = np.sum(sl * 2 * np.real(yl[:, :-1] * np.conj(yl[:, 1:])))
    ll = np.sum(sl * (xl[:, :-1] * np.conj(yl[:, 1:]) + xl[:, 1:] * np.conj(yl[:, :-1])))
    m_xx = a_xx - 1j * l_xx
    m_xy = (zz.real + ll.imag) + 1j * (zz.imag - ll.real)
    m_yx = (zz.real - ll.imag) + 1j * (-zz.imag - ll.real)
    m_yy = a_yy - 1j * l_yy
    return np.array([m_xx, m_xy, m_yx, m_yy])


def timing(pols, dark, lanes):
    """Cubic interpolation to two samples per symbol with the detector and loop of pdsp_tr.

    Output words of 2·LANES samples are made at the step in force, and a group's update
    is used TR_DELAY_WORDS words after the group's last word. The loop is held at the
    nominal step while the converter sample at the start of a word is dark and is
    restarted when the light returns, as the sequencer does.
    Returns the samples, the converter position of each and the lock flag.
    """
    n = 2 * lanes
    detector = min(128, n)
    average = 2 ** max(0, 6 - int(np.ceil(np.log2(lanes))))
    shift_g = int(np.log2(average))
    kp_shift = int(np.floor(np.log2(n * TR_BLOCK))) + 3
    fll_shift = int(np.ceil(np.log2(n * TR_BLOCK))) + shift_g + 3
    group_words = TR_BLOCK * average
    limit = pols.shape[1] - 4
    words = int((limit - 2) / (T_NOM + T_LIMIT)) // n - 1
    out = np.zeros((2, words * n), complex)
    where = np.zeros(words * n)
    lock = np.zeros(words * n, dtype=bool)

    position = 2.0
    step = T_NOM
    pending = []  # (first word that uses it, step)
    integral = 0.0
    last_error = None
    updates = 0
    locked = False
    lock_sum = 0.0
    lock_count = 0
    group = np.zeros(4, complex)
    group_count = 0
    history = np.zeros((2, 4), complex)  # raw samples the prefilter still holds
    before = np.zeros(2, complex)
    was_dark = False
    done = 0
    while done < words:
        while pending and pending[0][0] <= done:
            step = pending.pop(0)[1]
        # a segment ends where the step changes or the group ends
        stop = min(words, done + group_words - group_count, pending[0][0] if pending else words)
        now_dark = bool(dark[int(position)])
        if now_dark:
            stop = done + 1
        count = (stop - done) * n
        positions = position + np.arange(count) * step
        if positions[-1] >= limit:
            break
        position = positions[-1] + step
        segment = np.array([cubic(p, positions) for p in pols])
        out[:, done * n:stop * n] = segment
        where[done * n:stop * n] = positions
        lock[done * n:stop * n] = locked

        # prefilter
        raw = np.concatenate([history, segment], axis=1)
        history = raw[:, -4:]
        filtered = (raw[:, 4:] - 2 * raw[:, 2:-2] + raw[:, :-4]) / 4
        fx = filtered[0].reshape(-1, n)
        fy = filtered[1].reshape(-1, n)
        previous = (np.concatenate([[before[0]], fx[:-1, -1]]), np.concatenate([[before[1]], fy[:-1, -1]]))
        before = filtered[:, -1].copy()

        if now_dark:
            # LOS holds the loop at the nominal step, and its end restarts it
            step = T_NOM
            pending = []
            integral = 0.0
            was_dark = True
            done = stop
            continue
        if was_dark:
            was_dark = False
            last_error = None
            updates = 0
            locked = False
            lock_sum = 0.0
            lock_count = 0
            group[:] = 0
            group_count = 0
        group += detector_sums(fx, fy, previous, detector)
        group_count += stop - done
        done = stop
        if group_count < group_words:
            continue

        # loop update
        m_xx, m_xy, m_yx, m_yy = group
        determinant = m_xx * m_yy - m_xy * m_yx
        group[:] = 0
        group_count = 0
        if determinant == 0:
            lock_sum += 0.5
        else:
            error = np.angle(determinant) / (2 * np.pi)
            frequency = 0.0
            if updates < 32 and not locked and last_error is not None:
                frequency = wrap(error - last_error, 1.0) * 2.0**-fll_shift
            integral = float(np.clip(integral - error * 2.0**-TR_KI_SHIFT - frequency, -T_LIMIT, T_LIMIT))
            proportional = error * 2.0**-(kp_shift + shift_g + locked)
            pending.append((done + TR_DELAY_WORDS, T_NOM + float(np.clip(integral - proportional, -T_LIMIT, T_LIMIT))))
            last_error = error
            updates += 1
            lock_sum += abs(error)
        lock_count += 1
        if lock_count == 16:
            locked = lock_sum < TR_LOCK_THRESH
            lock_sum = 0.0
            lock_count = 0
    return out[:, :done * n], where[:done * n], lock[:done * n]


def dark_samples(codes, lanes):
    """LOS per converter sample, from the power of windows of 16 clocks.

    A window is dark below a quarter of the median window power. The register thresholds
    are in converter units that depend on the converter level, so the model takes the
    dark stretch from the relative power.
    """
    window = 16 * 2 * lanes
    count = codes.shape[1] // window
    power = np.mean(codes[:, :count * window].astype(float).reshape(4, count, window)**2, axis=(0, 2))
    dark = power < np.median(power) / 4
    per_sample = np.repeat(dark, window)
    return np.concatenate([per_sample, np.full(codes.shape[1] - per_sample.size + 8, per_sample[-1])])




def wrap(angle, period):
    return np.mod(angle + period / 2, period) - period / 2


class Carrier:
    """pdsp_foe, pdsp_cpe and pdsp_unwrap on chunks of whole beats within one foe block."""

    def __init__(self, lanes):
        self.lanes = lanes
        self.last_psi = np.zeros(2)
        self.history = np.zeros((2, 5))
        self.last_phi = np.zeros(2)
        self.quadrant = np.zeros(2, dtype=np.int64)
        self.locked = False
        # step detector, which no restart clears
        self.window = int(np.ceil(128 / lanes))
        self.beat_sums = [0j] * self.window
        self.window_angles = [None] * FOE_DETECT_DELAY
        self.hits = [False] * self.window
        self.restart()

    def restart(self):
        self.est = 0.0
        self.pending = []  # (block that applies it, measurement)
        self.block = 0
        self.beat = 0
        self.sum = 0.0
        self.abs_sum = 0.0
        self.bound_count = 0
        self.settling = True
        self.settled = 0
        self.locked = False
        self.restarts = getattr(self, "restarts", -1) + 1

    def block_start(self):
        """Update taken at the first beat of a block, with a bound restart in place of it."""
        due = [m for b, m in self.pending if b == self.block]
        self.pending = [(b, m) for b, m in self.pending if b > self.block]
        if not due:
            return
        innovation = due[0] - self.est
        fast = abs(innovation) > FOE_FAST or (self.settling and abs(innovation) > FOE_FAST / 2)
        est = self.est + innovation * 2.0**-(FOE_M_FAST if fast else FOE_M)
        est = float(np.clip(est, -FOE_LIMIT, FOE_LIMIT))
        if abs(est) >= FOE_LIMIT:
            self.bound_count += 1
            if self.bound_count >= FOE_BOUND_UPDATES:
                self.restart()
                return
        else:
            self.bound_count = 0
        self.est = est
        if abs(innovation) > FOE_STEP_UPDATE:
            self.settling = True
            self.settled = 0
        elif self.settling:
            self.settled = self.settled + 1 if not fast and abs(est) < FOE_LIMIT else 0
            if self.settled == 2:
                self.settling = False
                self.settled = 0

    def detect(self, beat_sums, freq):
        """Step detector flags of the beats, from their sums of e^(j4Δψ)."""
        flags = []
        for value in beat_sums:
            self.beat_sums = self.beat_sums[1:] + [value]
            angle = self.window_angles[0]
            self.window_angles = self.window_angles[1:] + [np.angle(sum(self.beat_sums)) / 4]
            hit = False
            if angle is not None:
                residual = wrap(angle - freq, np.pi / 2)
                hit = abs(residual) > FOE_DETECT_LEVEL or abs(freq + residual) > FOE_LIMIT
            self.hits = self.hits[1:] + [hit]
            flags.append(any(self.hits))
        return np.array(flags)

    def estimate(self, y, ahead):
        """Phase, decisions, reliability, jumps and step flags of the chunk y."""
        if self.beat == 0:
            self.block_start()
        freq = self.est
        psi = np.angle(y)
        beats = y.shape[1] // self.lanes

        # angle differences about the estimate
        prev = np.concatenate([self.last_psi[:, None], psi[:, :-1]], axis=1)
        delta = wrap(psi - prev - freq, np.pi / 2)
        self.last_psi = psi[:, -1].copy()
        beat_mean = delta.reshape(2, beats, self.lanes).mean(axis=(0, 2))
        step = np.abs(beat_mean) > FOE_STEP_BEAT
        step |= self.settling or abs(freq) >= FOE_LIMIT
        step |= self.detect(np.exp(4j * (psi - prev)).reshape(2, beats, self.lanes).sum(axis=(0, 2)), freq)
        self.sum += delta.sum()
        self.abs_sum += np.abs(delta).sum()
        self.beat += beats
        if self.beat >= FOE_BLOCK:
            terms = 2 * FOE_BLOCK * self.lanes
            self.pending.append((self.block + 2, freq + self.sum / terms))
            mean_abs = self.abs_sum / terms
            lost = False
            if not self.locked and mean_abs < FOE_LOCK_ON:
                self.locked = True
            elif self.locked and mean_abs > FOE_LOCK_OFF:
                lost = True
            self.block += 1
            self.beat = 0
            self.sum = 0.0
            self.abs_sum = 0.0
            if lost:
                # The sequencer answers a lost frequency lock in tracking with a restart of foe.
                self.restart()

        # weighted window with frequency compensation
        full = np.concatenate([self.history, psi, np.angle(ahead)], axis=1)
        self.history = psi[:, -5:]
        total = np.zeros(psi.shape, complex)
        for tap, weight in enumerate(WEIGHTS):
            d = tap - 5
            total += weight * np.exp(1j * (4 * full[:, tap:tap + psi.shape[1]] - 4 * freq * d))
        phi = np.mod(np.angle(-total) / 4, np.pi / 2)

        # biased unwrap
        prev_phi = np.concatenate([self.last_phi[:, None], phi[:, :-1]], axis=1)
        jump_angle = phi - prev_phi - freq
        jumps = np.where(jump_angle < -np.pi / 4, 1, np.where(jump_angle > np.pi / 4, -1, 0))
        quadrant = np.mod(self.quadrant[:, None] + np.cumsum(jumps, axis=1), 4)
        self.quadrant = quadrant[:, -1].copy()
        self.last_phi = phi[:, -1].copy()
        theta = phi + quadrant * np.pi / 2
        reliability = np.abs(np.abs(jump_angle) - np.pi / 4)
        z = y * np.exp(-1j * theta)
        return theta, z, reliability, jumps != 0, np.repeat(step, self.lanes)


def centre_spike():
    taps = np.zeros((2, 2, TAPS), complex)
    taps[0, 0, TAPS // 2] = 1
    taps[1, 1, TAPS // 2] = 1
    return taps


def equalize(samples, where, lock, dark, lanes=16):
    """2x2 butterfly, CMA then decision-directed LMS, on blocks of two beats, under the stages of pdsp_acq.

    Errors come from the update lanes alone, and the taps of a block are used from
    TAP_DELAY_BEATS after its last beat. The taps stay at the centre spike until the timing
    loop locks, CMA runs for CMA_SYMBOLS from there, foe restarts when CMA ends and DD
    starts once foe is locked. LOS freezes the taps, and its end restarts every unit and
    the stages.
    """
    chunk = EQ_BLOCK_BEATS * lanes
    symbols = (samples.shape[1] - TAPS) // 2
    chunks = symbols // chunk - 2
    taps = centre_spike()
    index = 2 * np.arange(symbols)[:, None] + np.arange(TAPS)[None, ::-1]
    update = np.arange(0, lanes, lanes // min(8, lanes))
    update_lanes = (np.arange(chunk) % lanes)[:, None] == update[None, :]
    update_lanes = update_lanes.any(axis=1)
    centre = 2 * np.arange(symbols) + TAPS // 2
    symbol_dark = dark[np.minimum(where[centre].astype(np.int64), dark.size - 1)]
    symbol_lock = lock[centre]
    carrier = Carrier(lanes)
    count = chunks * chunk
    out = {"z": np.zeros((2, count), complex), "rel": np.zeros((2, count)),
           "jump": np.zeros((2, count), dtype=bool), "step": np.zeros(count, dtype=bool),
           "dark": symbol_dark[:count], "los_start": [], "los_end": []}

    def filtered(c, taps):
        window = samples[:, index[c * chunk:(c + 1) * chunk + 5]]  # (pol, symbol, tap)
        return np.einsum("ipt,pst->is", taps, window), window

    queue = []  # (first chunk that uses it, tap change)
    stage = "timing"
    cma_from = 0
    was_dark = False
    y_next, window_next = filtered(0, taps)
    for c in range(chunks):
        while queue and queue[0][0] <= c + 1:
            taps -= queue.pop(0)[1]
        y, window = y_next[:, :chunk], window_next[:, :chunk]
        y_next, window_next = filtered(c + 1, taps)
        now_dark = bool(symbol_dark[c * chunk])
        if now_dark and not was_dark:
            out["los_start"].append(c * chunk)
        if was_dark and not now_dark:
            out["los_end"].append(c * chunk)
            taps = centre_spike()
            queue = []
            stage = "timing"
            carrier.restart()
            y_next, window_next = filtered(c + 1, taps)
        was_dark = now_dark

        # stages
        if stage == "timing" and not now_dark and symbol_lock[c * chunk]:
            stage = "cma"
            cma_from = c * chunk
            taps = centre_spike()
            queue = []
            y_next, window_next = filtered(c + 1, taps)
        elif stage == "cma" and c * chunk - cma_from >= CMA_SYMBOLS:
            stage = "frequency"
            carrier.restart()
        elif stage == "frequency" and carrier.locked:
            stage = "dd"
            # Y re-seeded from X when both outputs took one input polarization
            response = taps.sum(axis=2)
            if abs(np.linalg.det(response)) < 0.2 * np.sum(np.abs(response)**2) / 2:
                taps[1, 1] = np.conj(taps[0, 0, ::-1])
                taps[1, 0] = -np.conj(taps[0, 1, ::-1])

        theta, z, rel, jump, step = carrier.estimate(y, y_next[:, :5])
        span = slice(c * chunk, (c + 1) * chunk)
        out["z"][:, span] = z
        out["rel"][:, span] = rel
        out["jump"][:, span] = jump
        out["step"][span] = step
        if now_dark or stage == "timing":
            continue
        if stage != "dd":
            error = y * (np.abs(y)**2 - 1)
        else:
            decided = (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2)
            error = y - decided * np.exp(1j * theta)
        error = error[:, update_lanes]
        change = MU * np.einsum("is,pst->ipt", error, np.conj(window[:, update_lanes])) + LEAK * taps
        queue.append((c + 1 + TAP_DELAY_BEATS // EQ_BLOCK_BEATS, change))
    out["restarts"] = carrier.restarts
    return out


def decide(z):
    return (z.real < 0).astype(np.uint8), (z.imag < 0).astype(np.uint8)


def quadrant(b0, b1):
    return (b1.astype(np.int64) << 1) | (b1 ^ b0)


def known_quadrants(pol):
    """Quadrant of every known symbol of a superframe, -1 for payload."""
    k0, k1 = frame.known_bits(pol)
    known = np.full(frame.SF_LEN, -1, dtype=np.int64)
    known[frame.KNOWN_MASK] = quadrant(k0, k1)
    return known


KNOWN = [known_quadrants(pol) for pol in range(2)]


def header_hits(rx_q):
    """Best header correlation per output and end position, with its transmit polarization."""
    best = []
    for out in range(2):
        points = 1j ** rx_q[out]
        scores = []
        for pol in range(2):
            corr = np.correlate(points, 1j ** KNOWN[pol][:frame.HDR_LEN], mode="valid")
            scores.append(np.maximum(np.abs(corr.real), np.abs(corr.imag)))
        score = np.maximum(scores[0], scores[1])
        pol = (scores[1] > scores[0]).astype(np.int64)
        ends = np.flatnonzero(score >= HDR_THRESH - 0.5)
        best.append({int(t) + frame.HDR_LEN - 1: int(pol[t]) for t in ends})
    return best


class SlipState:
    """Slip state of one transmit polarization, as in the frame section."""

    def __init__(self):
        self.accepted = 0
        self.last = 0
        self.u = False
        self.u_before = False
        self.weak_before = False
        self.h = False
        self.hold = False
        self.header_agree = {}
        self.errors = {d: 0 for d in (0,) + SEARCH}
        self.runs = {d: 0 for d in (0,) + SEARCH}


class Framer:
    """pdsp_frame on the two equalizer outputs: lock machine, slip decisions and delivery."""

    def __init__(self, eq, lanes):
        self.lanes = lanes
        b0, b1 = decide(eq["z"])
        self.rx_q = quadrant(b0, b1)
        self.rel = np.minimum(255, np.floor(eq["rel"] / REL_UNIT)).astype(np.int64)
        self.key = self.rel * 2 + (~eq["jump"]).astype(np.int64)
        self.jump = eq["jump"]
        self.step = eq["step"]
        self.los = sorted(eq["los_start"])
        self.hits = header_hits(self.rx_q)
        self.length = self.rx_q.shape[1]

    def passes(self, out, end, pol):
        return self.hits[out].get(end) == pol

    def pair_after(self, start):
        """First pair of header hits on both outputs ending after start, within 8 symbols."""
        for t_x in sorted(t for t in self.hits[0] if t > start):
            for t_y in range(t_x - 8, t_x + 9):
                if t_y > start and t_y in self.hits[1]:
                    if self.hits[0][t_x] != self.hits[1][t_y]:
                        return t_x, t_y, self.hits[0][t_x]
        return None

    def run(self):
        """Delivered superframes as (superframe, streams, header missed, LOS cut)."""
        delivered = []
        start = frame.HDR_LEN
        while True:
            pair = self.pair_after(start)
            if pair is None:
                return delivered
            t_x, t_y, q_x = pair
            ends = {q_x: t_x, 1 - q_x: t_y}  # header end by transmit polarization
            outputs = {q_x: 0, 1 - q_x: 1}
            late = max(t_x, t_y)
            delay = {pol: 4 + late - ends[pol] for pol in range(2)}
            los = next((l for l in self.los if l > late), None)
            states = [SlipState(), SlipState()]
            streams = [self.stream(pol, outputs[pol], ends[pol] - frame.HDR_LEN + 1) for pol in range(2)]
            self.reach(streams)

            # confirm, then locked, one header judgement per superframe
            n = 1
            misses = 0
            locked = False
            while True:
                judged_at = late + n * frame.SF_LEN
                last = judged_at + frame.SF_LEN + 4 * 64
                if last + 64 >= self.length:
                    return delivered
                if los is not None and los <= judged_at:
                    start = los
                    break
                found = all(self.passes(outputs[pol], self.index(streams[pol], n * frame.SF_LEN + frame.HDR_LEN - 1),
                                        pol) for pol in range(2))
                for pol in range(2):
                    self.decisions(states[pol], streams[pol], delay if locked else None, (n + 1) * 1024 + 2)
                if not locked and not found:
                    start = judged_at
                    break
                locked = True
                misses = 0 if found else misses + 1
                if misses >= MISS_LIMIT:
                    start = judged_at
                    break
                missed_header = not found and not all(s.header_agree[n] for s in states)
                cut = los if los is not None and los < last else None
                delivered.append((n, streams, missed_header, cut))
                n += 1

    def reach(self, streams):
        """Output erasure of the R beats ahead of every rising step mark, on both polarizations.

        Both outputs carry the flag of the same beat, so a mark first reaches the index of
        the polarization with the larger shift. The reach is taken with the offsets that the
        streams have when they are made.
        """
        reach = max((self.lanes + 190) // self.lanes + 6, 55) - 3
        beats = self.step.reshape(-1, self.lanes).any(axis=1)
        rising = np.flatnonzero(beats[1:] & ~beats[:-1]) + 1
        shifts = [stream["base"] + stream["offset"] for stream in streams]
        for beat in rising:
            first = beat * self.lanes - max(shifts)
            for stream, shift in zip(streams, shifts):
                low = max(first - reach * self.lanes + shift, 0)
                stream["erased"][low:max(first + shift, 0)] = True

    def stream(self, pol, out, base):
        erased = np.zeros(self.length + 64, dtype=bool)
        rotation = np.zeros(self.length + 64, dtype=np.int64)
        return {"pol": pol, "out": out, "base": base, "offset": 0, "erased": erased, "rotation": rotation,
                "moves": [], "next": 0}

    def index(self, stream, a):
        return stream["base"] + stream["offset"] + a

    def interval(self, stream, m):
        at = self.index(stream, 64 * m)
        rel = self.rel[stream["out"], at:at + 64]
        key = self.key[stream["out"], at:at + 64]
        k = int(np.argmin(key))
        r1 = int(rel[k])
        r2 = int(np.min(np.delete(rel, k)))
        weak = r1 < REL_THRESH
        single = int(np.sum(rel < REL_THRESH)) == 1 and r2 >= r1 + LOC_MARGIN
        mark = bool(self.step[at:at + 64].any()) or m in stream["moves"]
        # jumps near the reference at the end of the interval, the candidate left out
        near = self.jump[stream["out"], at + 64 - NEAR:at + 64 + NEAR].copy()
        if k >= 64 - NEAR:
            near[k - (64 - NEAR)] = False
        return {"k": k, "weak": weak, "single": single, "ambiguous": weak and not single, "mark": mark,
                "near_jump": bool(near.any())}

    def reference_error(self, stream, m, d):
        at = self.index(stream, 64 * m + 63 + d)
        s = (64 * m + 63) % frame.SF_LEN
        return int((self.rx_q[stream["out"], at] - KNOWN[stream["pol"]][s]) % 4)

    def decisions(self, state, stream, delay, until):
        """Decides the intervals before interval until, each when the reference after it arrives."""
        erased = stream["erased"]
        rotation = stream["rotation"]
        interval = self.interval(stream, stream["next"])
        for m in range(stream["next"], until):
            after = self.interval(stream, m + 1)
            e = self.reference_error(stream, m + 1, 0)
            for d in (0,) + SEARCH:
                error = e if d == 0 else self.reference_error(stream, m + 1, d)
                state.runs[d] = min(RUN_MAX, state.runs[d] + 1) if error == state.errors[d] else 0
                state.errors[d] = error
            move = None
            if delay is not None and state.runs[0] < MOVE_RUN:
                for d in sorted(SEARCH, key=lambda v: (abs(v), v)):
                    if state.runs[d] >= MOVE_RUN:
                        move = d
                        break
            suspect = state.runs[0] < SUSPECT_RUN and any(state.runs[d] > state.runs[0] for d in SEARCH)
            span = slice(self.index(stream, 64 * m), self.index(stream, 64 * m) + 64)
            previous = slice(span.start - 64, span.start)
            dis = state.last != state.accepted
            conf = dis and e == state.last
            unc = dis and not conf
            late = state.h and e != state.accepted
            if m % 1024 == 1:
                state.header_agree[m // 1024] = e == state.last
            if state.hold or interval["mark"] or move is not None:
                rotation[span] = state.accepted
                erased[span] = True
                if not interval["mark"] and not after["mark"] and move is None and e == state.last:
                    state.accepted = state.last
                    state.hold = False
                else:
                    state.hold = True
                if late:
                    erased[previous] = True
                state.u_before = state.u
                state.u = False
                state.h = False
                localized = False
            else:
                localized = False
                if conf:
                    localized = (interval["single"] and not state.weak_before and not after["weak"]
                                 and not after["mark"] and not state.u and not state.u_before
                                 and not interval["near_jump"])
                    if localized:
                        k = interval["k"]
                        rotation[span.start:span.start + k] = state.accepted
                        rotation[span.start + k:span.stop] = state.last
                        erased[span.start + max(k - ERASE_HALF, 0):span.start + min(k + ERASE_HALF, 64)] = True
                    else:
                        rotation[span] = state.last
                        erased[span] = True
                        erased[previous] = True
                    state.accepted = state.last
                else:
                    rotation[span] = state.accepted
                if late:
                    erased[previous] = True
                if unc or state.u or late or interval["ambiguous"] or (suspect and not conf):
                    erased[span] = True
                state.u_before = state.u
                state.u = unc or (conf and not localized) or late
                state.h = localized
            state.last = e
            state.weak_before = interval["weak"]
            if move is not None:
                self.take_move(state, stream, delay, m + 1, move)
                after = self.interval(stream, m + 1)
            interval = after
        stream["next"] = until

    def take_move(self, state, stream, delay, m, d):
        """A move of the position search, taken when the delay range allows it."""
        pol = stream["pol"]
        for key in state.runs:
            state.runs[key] = 0
        if not 0 <= delay[pol] - d <= 16:
            return
        delay[pol] -= d
        stream["offset"] += d
        stream["moves"].append(m + 1)


def run(codes, scenario, chan, lanes=16, per_superframe=None):
    """Float receiver over the channel's converter codes, returning errors, bits and erasures."""
    dark = dark_samples(codes, lanes)
    pols = ingress(codes)
    pols, held, carrier, switch = carrier_stage(pols, dark, lanes, scenario.disp)
    if switch is not None:
        print(f"float model: carrier bin {carrier} ({carrier * channel.FS / POINTS / 1e6:.0f} MHz) "
              f"from converter sample {switch - DELAY} on")
    samples, where, lock = timing(pols, held, lanes)
    if lock.any():
        print(f"float model: timing lock at converter sample {where[np.argmax(lock)]:.0f} "
              f"(clock {where[np.argmax(lock)] / (2 * lanes):.0f})")
    else:
        print("float model: timing never locked")
    eq = equalize(samples, where, lock, dark, lanes)
    framer = Framer(eq, lanes)
    delivered = framer.run()

    errors = 0
    bits = 0
    erased_total = 0
    superframes = 0
    lines = []
    for n, streams, missed_header, cut in delivered:
        count_errors = 0
        count_bits = 0
        count_erased = 0
        tx_match = None
        for stream in streams:
            pol = stream["pol"]
            at = stream["base"] + stream["offset"] + n * frame.SF_LEN
            span = slice(at, at + frame.SF_LEN)
            if span.stop > framer.length:
                break
            q = np.mod(framer.rx_q[stream["out"], span] - stream["rotation"][span], 4)
            erased = stream["erased"][span].copy()
            if missed_header:
                erased[:] = True
            if cut is not None:
                erased[max(cut - at, 0):] = True
            c1 = (q >> 1).astype(np.uint8)[frame.PAYLOAD_MASK]
            c0 = ((q >> 1) ^ (q & 1)).astype(np.uint8)[frame.PAYLOAD_MASK]
            live = ~erased[frame.PAYLOAD_MASK]
            if tx_match is None:
                wrong = [int(np.sum((c0 != chan.bits[pol, 0, sf])[live]) + np.sum((c1 != chan.bits[pol, 1, sf])[live]))
                         for sf in range(chan.bits.shape[2])]
                tx_match = int(np.argmin(wrong))
            count_errors += int(np.sum((c0 != chan.bits[pol, 0, tx_match])[live])
                                + np.sum((c1 != chan.bits[pol, 1, tx_match])[live]))
            count_bits += 2 * int(live.sum())
            count_erased += int((~live).sum())
        else:
            print(f"float model: superframe {tx_match}: {count_errors} errors in {count_bits} bits, "
                  f"{count_erased} erased")
            lines.append(f"{tx_match} {count_errors} {count_bits} {count_erased}\n")
            errors += count_errors
            bits += count_bits
            erased_total += count_erased
            superframes += 1
    if per_superframe:
        with open(per_superframe, "w") as handle:
            handle.writelines(lines)
    print(f"float model: {len(eq['los_start'])} LOS, {eq['restarts']} foe restarts")
    return errors, bits, erased_total, superframes
