import numpy as np

import frame

FS = 61.44e9
BAUD = 30.5e9
OVERSAMPLE = 4
WAVELENGTH = 1550e-9
LIGHT = 299792458.0
INTERP_TAPS = 32
GUARD = 512  # symbols generated before and after the played span


def rrc_response(freq, baud, rolloff):
    """Root-raised-cosine amplitude response, unit gain in the passband."""
    f = np.abs(freq)
    low = (1 - rolloff) * baud / 2
    high = (1 + rolloff) * baud / 2
    response = np.zeros_like(f)
    response[f <= low] = 1.0
    edge = (f > low) & (f < high)
    response[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / (rolloff * baud) * (f[edge] - low))))
    return response


def cd_response(freq, disp_ps_nm):
    """Fibre dispersion exp(-j pi D lambda^2 f^2 / c), D in ps/nm, undone by the same D in pdsp_cdc."""
    d = disp_ps_nm * 1e-3
    return np.exp(-1j * np.pi * d * WAVELENGTH**2 * freq**2 / LIGHT)


def jones_rotation(angle, axis):
    """SU(2) matrices for Stokes rotation angles (array) about a unit Stokes axis."""
    c = np.cos(angle / 2)
    s = np.sin(angle / 2)
    n1, n2, n3 = axis
    return np.array([[c - 1j * s * n1, -1j * s * (n2 - 1j * n3)],
                     [-1j * s * (n2 + 1j * n3), c + 1j * s * n1]])


def laser_phase(times, rng, linewidth, offset, steps, slips, symbol_period):
    """Phase of one laser: Wiener noise, frequency offset, frequency steps, quadrant slips."""
    dt = times[1] - times[0]
    phase = 2 * np.pi * offset * times
    if linewidth > 0:
        walk = rng.normal(0.0, np.sqrt(2 * np.pi * linewidth * dt), times.size)
        phase += np.cumsum(walk)
    for symbol, hertz in steps:
        start = symbol * symbol_period
        phase += 2 * np.pi * hertz * np.clip(times - start, 0.0, None)
    for symbol, quadrants in slips:
        start = (symbol - 0.5) * symbol_period
        phase += np.where(times >= start, quadrants * np.pi / 2, 0.0)
    return phase


def interpolation_table(phases=1024, beta=8.0):
    half = INTERP_TAPS // 2
    offsets = np.arange(-half + 1, half + 1)
    distance = offsets[None, :] - np.arange(phases + 1)[:, None] / phases
    window = np.i0(beta * np.sqrt(np.clip(1 - (distance / (half + 0.5))**2, 0, None))) / np.i0(beta)
    return np.sinc(distance) * window


INTERP_TABLE = interpolation_table()


def interpolate(signal, positions):
    """Kaiser-windowed sinc interpolation of a real signal at fractional positions."""
    half = INTERP_TAPS // 2
    phases = INTERP_TABLE.shape[0] - 1
    base = np.floor(positions).astype(np.int64)
    phase = np.rint((positions - base) * phases).astype(np.int64)
    out = np.empty(positions.size)
    offsets = np.arange(-half + 1, half + 1)
    chunk = 1 << 15
    for start in range(0, positions.size, chunk):
        stop = min(start + chunk, positions.size)
        index = base[start:stop, None] + offsets[None, :]
        out[start:stop] = np.einsum("ij,ij->i", signal[index], INTERP_TABLE[phase[start:stop]])
    return out


class Scenario:
    def __init__(self, **kwargs):
        self.lanes = 16
        self.superframes = 4
        self.seed = 1
        self.start_symbol = 0  # superframe symbol of the first played symbol
        self.rolloff = 0.1
        self.snr_db = 14.0  # Es/N0 per polarization
        self.tx_offset = 0.0  # Hz, transmit laser
        self.lo_offset = 0.0  # Hz, local oscillator
        self.linewidth = 0.0  # Hz, sum of both lasers
        self.lo_share = 0.5  # part of the linewidth in the local oscillator
        self.disp = 0.0  # ps/nm
        self.dgd = 0.0  # s
        self.rotation_rate = 0.0  # rad/s in Stokes space
        self.rotation_angle = None  # Stokes angle at the start, random when None
        self.ppm = 0.0
        self.iq_gain = (0.0, 0.0)  # relative Q gain error per polarization
        self.iq_phase = (0.0, 0.0)  # rad, per polarization
        self.skew = (0.0, 0.0, 0.0, 0.0)  # samples, XI, XQ, YI, YQ
        self.dc = (0.0, 0.0, 0.0, 0.0)  # LSB
        self.rms = 24.0  # LSB per component
        self.tx_steps = []  # (symbol, Hz)
        self.lo_steps = []
        self.slips = []  # (symbol, quadrants)
        self.pol_slips = []  # (symbol, quadrants, polarization), one transmit polarization only
        self.los = []  # (symbol, symbols)
        self.y_off_until = 0  # Y transmitter dark before this symbol
        self.noiseless = False
        for key, value in kwargs.items():
            if not hasattr(self, key):
                raise ValueError(f"unknown scenario field {key}")
            setattr(self, key, value)


class Channel:
    """Transmitter and channel. Symbol indices count from the start of superframe 0."""

    def __init__(self, scenario):
        self.sc = scenario
        self.rng = np.random.default_rng(scenario.seed)

    def transmit(self):
        sc = self.sc
        count = sc.superframes
        self.bits = self.rng.integers(0, 2, size=(2, 2, count, frame.PAYLOAD_PER_SF), dtype=np.uint8)
        self.symbols = []
        for pol in range(2):
            sym, _, _ = frame.superframe_symbols(self.bits[pol, 0], self.bits[pol, 1], pol)
            if pol == 1 and sc.y_off_until > 0:
                sym[:sc.y_off_until] = 0
            self.symbols.append(sym)
        self.symbols = np.array(self.symbols)

    def run(self):
        sc = self.sc
        self.transmit()
        baud = BAUD * (1 + sc.ppm * 1e-6)
        period = 1.0 / baud
        first = sc.start_symbol
        if first < GUARD:
            first += frame.SF_LEN
        self.first_symbol = first
        total = sc.superframes * frame.SF_LEN

        # symbols played, with guard on both sides
        lo = max(first - GUARD, 0)
        played = self.symbols[:, lo:total]
        length = played.shape[1] * OVERSAMPLE
        length += (-length) % 1024
        up = np.zeros((2, length), dtype=complex)
        up[:, :played.shape[1] * OVERSAMPLE:OVERSAMPLE] = played * OVERSAMPLE
        rate = OVERSAMPLE * baud
        freq = np.fft.fftfreq(length, 1.0 / rate)
        times = (lo + np.arange(length) / OVERSAMPLE) * period

        # pulse shaping
        spectrum = np.fft.fft(up, axis=1) * rrc_response(freq, baud, sc.rolloff)
        field = np.fft.ifft(spectrum, axis=1)
        signal_power = np.mean(np.abs(field[0, :played.shape[1] * OVERSAMPLE]) ** 2)

        # LOS blanks the transmitter
        for symbol, symbols in sc.los:
            dark = (times >= symbol * period) & (times < (symbol + symbols) * period)
            field[:, dark] = 0

        # A slip of one polarization turns that transmit field alone, as a receiver slip
        # of one polarization would, so frame must correct X and Y on their own.
        for symbol, quadrants, pol in sc.pol_slips:
            field[pol] *= np.where(times >= (symbol - 0.5) * period, 1j ** quadrants, 1.0)

        # transmit laser
        tx_phase = laser_phase(times, self.rng, sc.linewidth * (1 - sc.lo_share), sc.tx_offset, sc.tx_steps, sc.slips, period)
        field *= np.exp(1j * tx_phase)

        # DGD about a random axis, then CD
        spectrum = np.fft.fft(field, axis=1)
        # n of the monitor's DGD figure, |v_Y|^2 - |v_X|^2 of the slow state v = conj(basis[0])
        self.dgd_state = 0.0
        if sc.dgd != 0:
            axis = self.random_axis()
            basis = jones_rotation(self.rng.uniform(0, 2 * np.pi), axis)
            self.dgd_state = float(abs(basis[0, 1]) ** 2 - abs(basis[0, 0]) ** 2)
            spectrum = np.einsum("ij,jn->in", basis, spectrum)
            spectrum[0] *= np.exp(-1j * np.pi * freq * sc.dgd)
            spectrum[1] *= np.exp(1j * np.pi * freq * sc.dgd)
            spectrum = np.einsum("ji,jn->in", basis.conj(), spectrum)
        spectrum *= cd_response(freq, sc.disp)
        field = np.fft.ifft(spectrum, axis=1)

        # polarization rotation, static part plus rate
        axis = self.random_axis()
        start_angle = self.rng.uniform(0, 2 * np.pi) if sc.rotation_angle is None else sc.rotation_angle
        angle = start_angle + sc.rotation_rate * (times - times[0])
        jones = jones_rotation(angle, axis)
        field = np.einsum("ijn,jn->in", jones, field)

        # The local oscillator's phase noise passes the CD compensation in the receiver
        # and turns into amplitude and phase noise there, so its share matters at high CD.
        lo_phase = laser_phase(times, self.rng, sc.linewidth * sc.lo_share, sc.lo_offset, sc.lo_steps, [], period)
        field *= np.exp(-1j * lo_phase)

        # hybrid IQ imbalance
        for pol in range(2):
            i = field[pol].real
            q = field[pol].imag
            q = (1 + sc.iq_gain[pol]) * (q * np.cos(sc.iq_phase[pol]) + i * np.sin(sc.iq_phase[pol]))
            field[pol] = i + 1j * q

        # sample each converter at its own instants
        start_time = first * period
        samples = int((total - first - GUARD) * period * FS)
        samples -= samples % (2 * sc.lanes)
        grid = start_time + np.arange(samples) / FS
        components = [field[0].real, field[0].imag, field[1].real, field[1].imag]
        lanes = []
        for index, component in enumerate(components):
            positions = (grid + sc.skew[index] / FS - times[0]) / (period / OVERSAMPLE)
            lanes.append(interpolate(component, positions))
        lanes = np.array(lanes)

        # noise at Es/N0 over the converter band, scaled to the clean signal
        noise_var = signal_power * (FS / baud) / 10 ** (sc.snr_db / 10) / 2
        if not sc.noiseless:
            lanes += self.rng.normal(0.0, np.sqrt(noise_var), lanes.shape)

        # converter scaling, DC and quantization
        scale = sc.rms / np.sqrt(signal_power / 2 + (0 if sc.noiseless else noise_var))
        codes = np.rint(lanes * scale + np.array(sc.dc)[:, None])
        self.clipped = float(np.mean((codes > 127) | (codes < -128)))
        self.codes = np.clip(codes, -128, 127).astype(np.int8)
        self.clocks = samples // (2 * sc.lanes)
        self.baud = baud
        self.signal_power = signal_power
        self.noise_var = noise_var
        self.scale = scale
        return self.codes

    def random_axis(self):
        v = self.rng.normal(size=3)
        return v / np.linalg.norm(v)

    def write(self, folder):
        sc = self.sc
        per_clock = 2 * sc.lanes
        records = self.codes.reshape(4, self.clocks, per_clock).transpose(1, 0, 2)
        records.astype(np.int8).tofile(f"{folder}/samples.bin")
        payload = (self.bits[:, 1] << 1) | self.bits[:, 0]  # (pol, sf, symbol)
        payload.transpose(1, 0, 2).astype(np.uint8).tofile(f"{folder}/payload.bin")
