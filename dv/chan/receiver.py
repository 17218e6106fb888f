import numpy as np

import channel
import frame

# CD compensation, as in the cdc section of the specification
POINTS = 1024
OVERLAP = 384
NEW = POINTS - OVERLAP
DELAY = OVERLAP // 2
K_Q = 1039429302

# register defaults of the carrier path
FOE_M = 8
FOE_M_FAST = 4
FOE_FAST = np.pi / 128  # fast_thresh 64, 2^16 units of 2^-24 turn
FOE_LIMIT = 8191 / 65536 * 2 * np.pi
WEIGHTS = np.array([1, 1, 2, 3, 4, 8, 4, 3, 2, 1, 1], dtype=float)

# equalizer
TAPS = 15
MU_CMA = 2.0**-4
MU_DD = 2.0**-5
CMA_SYMBOLS = 40000
HDR_THRESH = 100 / 128 * 128 * 0.9  # complex correlation of hard decisions, out of 128


def cd_filter(disp):
    """Per-bin response with the integer mask and taper of pdsp_cdc."""
    k = np.fft.fftfreq(POINTS, 1.0 / POINTS).astype(np.int64)
    delta_f = channel.FS / POINTS
    kcd = np.pi * channel.WAVELENGTH**2 * delta_f**2 / channel.LIGHT * 1e-3
    kd = (int(disp) * K_Q + (1 << 23)) >> 24
    m = abs(kd) * np.abs(k)
    thresholds = 3 * (1 << 21) * (48 + np.arange(16))
    z = np.sum(m[:, None] > thresholds[None, :], axis=1)
    amplitude = (1 + np.cos(np.pi * z / 16)) / 2
    return amplitude * np.exp(1j * (kcd * disp * k.astype(float)**2 - 2 * np.pi * DELAY * k / POINTS))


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


def timing(pols, block=512, kp=0.2, ki=0.01):
    """Cubic interpolation to two samples per symbol with the clock-tone determinant loop."""
    nominal = channel.FS / (2 * channel.BAUD)
    limit = pols.shape[1] - 4
    count = int((limit - 2) / nominal) - block
    out = np.zeros((2, count), complex)
    phase = 2.0
    integral = 0.0
    done = 0
    while done + block <= count:
        positions = phase + np.arange(block) * (nominal + integral)
        if positions[-1] >= limit:
            break
        x = cubic(pols[0], positions)
        y = cubic(pols[1], positions)
        out[0, done:done + block] = x
        out[1, done:done + block] = y
        s = (-1.0) ** np.arange(block)
        a_xx = np.sum(s * 2 * np.abs(x)**2)
        a_yy = np.sum(s * 2 * np.abs(y)**2)
        zz = np.sum(s * 2 * x * np.conj(y))
        l_xx = np.sum(s[:-1] * 2 * np.real(x[:-1] * np.conj(x[1:])))
        l_yy = np.sum(s[:-1] * 2 * np.real(y[:-1] * np.conj(y[1:])))
        ll = np.sum(s[:-1] * (x[:-1] * np.conj(y[1:]) + x[1:] * np.conj(y[:-1])))
        m_xx = a_xx - 1j * l_xx
        m_xy = (zz.real + ll.imag) + 1j * (zz.imag - ll.real)
        m_yx = (zz.real - ll.imag) + 1j * (-zz.imag - ll.real)
        m_yy = a_yy - 1j * l_yy
        error = np.angle(m_xx * m_yy - m_xy * m_yx) / (2 * np.pi)
        integral -= ki * error / block
        phase = positions[-1] + nominal + integral - kp * error
        done += block
    return out[:, :done]


class Carrier:
    """Frequency estimator, phase window and biased unwrap, carried from block to block."""

    def __init__(self):
        self.freq = 0.0
        self.history = np.zeros((2, 5))
        self.pending = []
        self.last_psi = np.zeros(2)
        self.last_phi = np.zeros(2)
        self.quadrant = np.zeros(2, dtype=np.int64)

    def estimate(self, y, ahead):
        """Phase, decisions and reliability for block y, with ahead the next five symbols."""
        freq = self.freq
        psi = np.angle(y)

        # frequency measurement about the estimate, applied two blocks later
        prev = np.concatenate([self.last_psi[:, None], psi[:, :-1]], axis=1)
        delta = np.mod(psi - prev - freq + np.pi / 4, np.pi / 2) - np.pi / 4
        self.pending.append(freq + delta.mean())
        if len(self.pending) > 2:
            measure = self.pending.pop(0)
            diff = measure - self.freq
            shift = FOE_M_FAST if abs(diff) > FOE_FAST else FOE_M
            self.freq = float(np.clip(self.freq + diff * 2.0**-shift, -FOE_LIMIT, FOE_LIMIT))
        self.last_psi = psi[:, -1].copy()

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
        return theta, z, reliability, jumps != 0


def equalize(samples, lanes=16):
    """2x2 butterfly, CMA then decision-directed LMS on blocks of 16 beats."""
    block = 16 * lanes
    symbols = (samples.shape[1] - TAPS) // 2
    blocks = symbols // block - 2
    taps = np.zeros((2, 2, TAPS), complex)
    taps[0, 0, TAPS // 2] = 1
    taps[1, 1, TAPS // 2] = 1
    power = np.mean(np.abs(samples)**2, axis=1, keepdims=True)
    samples = samples / np.sqrt(power)
    index = 2 * np.arange(symbols)[:, None] + np.arange(TAPS)[None, ::-1]
    carrier = Carrier()
    outputs = np.zeros((2, blocks * block), complex)
    reliab = np.zeros((2, blocks * block))
    jumps = np.zeros((2, blocks * block), dtype=bool)

    def filtered(b):
        window = samples[:, index[b * block:(b + 1) * block + 5]]  # (pol, symbol, tap)
        return np.einsum("ipt,pst->is", taps, window), window

    y_next, window_next = filtered(0)
    seeded = False
    for b in range(blocks):
        y, window = y_next[:, :block], window_next[:, :block]
        y_next, window_next = filtered(b + 1)
        theta, z, rel, jump = carrier.estimate(y, y_next[:, :5])
        outputs[:, b * block:(b + 1) * block] = z
        reliab[:, b * block:(b + 1) * block] = rel
        jumps[:, b * block:(b + 1) * block] = jump
        if b * block < CMA_SYMBOLS:
            error = y * (np.abs(y)**2 - 1)
            mu = MU_CMA
        else:
            if not seeded:
                # Y re-seeded from X when both outputs took one input polarization
                response = taps.sum(axis=2)
                if abs(np.linalg.det(response)) < 0.2 * np.sum(np.abs(response)**2) / 2:
                    taps[1, 1] = np.conj(taps[0, 0, ::-1])
                    taps[1, 0] = -np.conj(taps[0, 1, ::-1])
                seeded = True
            decided = (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2)
            error = y - decided * np.exp(1j * theta)
            mu = MU_DD
        taps -= mu * np.einsum("is,pst->ipt", error, np.conj(window)) / block
    return outputs, reliab, jumps


def decide(z):
    return (z.real < 0).astype(np.uint8), (z.imag < 0).astype(np.uint8)


def header_symbols(pol):
    b0, b1 = frame.known_bits(pol)
    return frame.map_qpsk(b0[:frame.HDR_LEN], b1[:frame.HDR_LEN])


def quadrant(b0, b1):
    return (b1.astype(np.int64) << 1) | (b1 ^ b0)


def find_lock(z):
    """First header per output that the next superframe's header confirms, as the frame unit locks."""
    points = (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2)
    found = []
    for out in range(2):
        hits = []
        for pol in range(2):
            corr = np.abs(np.correlate(points[out], header_symbols(pol), mode="valid"))
            for p in np.flatnonzero(corr >= HDR_THRESH):
                hits.append((int(p), pol))
        hits.sort()
        positions = {p: pol for p, pol in hits}
        lock = None
        for p, pol in hits:
            if positions.get(p + frame.SF_LEN) == pol:
                lock = (p + frame.SF_LEN, pol)
                break
        found.append(lock)
    return found


REL_UNIT = 2 * np.pi / 1024
REL_THRESH = 32  # frame rel_thresh reset value
ERASE_HALF = 4


class SlipState:
    def __init__(self):
        self.accepted = 0
        self.last = 0
        self.lone = False


def slip_correct(b0, b1, rel, jumps, pol, state):
    """Reference comparison and slip decisions of pdsp_frame over one superframe of one polarization."""
    k0, k1 = frame.known_bits(pol)
    known_q = np.zeros(frame.SF_LEN, dtype=np.int64)
    known_q[frame.KNOWN_MASK] = quadrant(k0, k1)
    rx_q = quadrant(b0, b1)
    errors = np.mod(rx_q - known_q, 4)
    rel_q = np.minimum(255, np.floor(rel / REL_UNIT)).astype(np.int64)
    key = rel_q * 2 + (~jumps).astype(np.int64)
    corrected = np.zeros(frame.SF_LEN, dtype=np.int64)
    erased = np.zeros(frame.SF_LEN, dtype=bool)
    for m in range(1024):
        base = 64 * m
        e = errors[base + 63]
        dis = state.last != state.accepted
        conf = dis and e == state.last
        unc = dis and not conf
        weak = int(np.sum(rel_q[base:base + 64] < REL_THRESH))
        if conf:
            k = int(np.argmin(key[base:base + 64]))
            if rel_q[base + k] < REL_THRESH:
                corrected[base:base + k] = state.accepted
                corrected[base + k:base + 64] = state.last
                erased[base + max(k - ERASE_HALF, 0):base + min(k + ERASE_HALF, 64)] = True
            else:
                corrected[base:base + 64] = state.last
                erased[base:base + 64] = True
            state.accepted = state.last
        else:
            corrected[base:base + 64] = state.accepted
        if unc or state.lone or weak >= 2:
            erased[base:base + 64] = True
        state.lone = unc
        state.last = e
    q = np.mod(rx_q - corrected, 4)
    return ((q >> 1) ^ (q & 1)).astype(np.uint8), (q >> 1).astype(np.uint8), erased


def run(codes, scenario, chan, lanes=16):
    """Float receiver over the channel's converter codes, returning errors, bits and erasures."""
    pols = ingress(codes)
    if scenario.disp != 0:
        response = cd_filter(scenario.disp)
        pols = np.array([overlap_save(p, response) for p in pols])
    samples = timing(pols)
    z, rel, jumps = equalize(samples, lanes)

    # superframes from the confirming header on
    locks = find_lock(z)
    errors = 0
    bits = 0
    erased_total = 0
    superframes = 0
    for out in range(2):
        if locks[out] is None:
            continue
        sf_start, pol = locks[out]
        state = SlipState()
        while sf_start + frame.SF_LEN <= z.shape[1]:
            seg = slice(sf_start, sf_start + frame.SF_LEN)
            b0, b1 = decide(z[out, seg])
            c0, c1, erased = slip_correct(b0, b1, rel[out, seg], jumps[out, seg], pol, state)
            rx0 = c0[frame.PAYLOAD_MASK]
            rx1 = c1[frame.PAYLOAD_MASK]
            live = ~erased[frame.PAYLOAD_MASK]
            best = None
            match = None
            for sf in range(chan.bits.shape[2]):
                t0 = chan.bits[pol, 0, sf]
                t1 = chan.bits[pol, 1, sf]
                count = int(np.sum((rx0 != t0)[live]) + np.sum((rx1 != t1)[live]))
                if best is None or count < best:
                    best = count
                    match = sf
            print(f"float model: output {out} superframe {match}: {best} errors in {2 * int(live.sum())} bits, "
                  f"{int((~live).sum())} erased")
            errors += best
            bits += 2 * int(live.sum())
            erased_total += int((~live).sum())
            sf_start += frame.SF_LEN
            superframes += 1
    return errors, bits, erased_total, superframes
