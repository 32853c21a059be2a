#!/usr/bin/env python3
"""ACLR at the modeled PA outputs of the loop test, against bypass and a NumPy solution."""

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from measure import CheckError, aclr_db, distortion_aclr_db, read_table  # noqa: E402

IMPROVEMENT_TARGET_DB = 15.0
AGREEMENT_DB = 1.0
FULL_SCALE = 32768.0
SETTLE_SAMPLES = 8
CAPTURE_LENGTH = 4096
SOLVE_WINDOW = slice(128, 128 + 3840)
LAGS = range(-64, 64)
ENVELOPE_MAX = 2 ** 31 - 1
NO_TEMPERATURE = -2048
NEIGHBOR_COLUMNS = (range(34, 37), range(37, 40))

# basis columns of the specification: (branch, order)
COLUMNS = ([(0, k) for k in range(1, 8)]
           + [(b, k) for b in (3, 6, 9) for k in range(1, 6)]
           + [(b, k) for b in (1, 4, 7, 10) for k in (3, 5)]
           + [(b, 3) for b in (2, 5, 8, 11)]
           + [(12, 1), (12, 3), (13, 1), (14, 1), (14, 3), (15, 1)])


class Plant:
    """Mirror of the PA models in the C plant, from the parameters it wrote."""

    def __init__(self, path):
        self.coef = {}
        self.couple = {}
        self.drift = {}
        self.heat = {}
        self.reference = None
        try:
            lines = pathlib.Path(path).read_text().splitlines()
        except OSError as error:
            raise CheckError(f"{path}: {error}") from error
        for number, line in enumerate(lines, 1):
            words = line.split()
            try:
                if words[0] in ("chains", "obs", "latency", "loop_delay"):
                    setattr(self, words[0], int(words[1]))
                elif words[0] == "drift_depth":
                    self.gain_depth, self.phase_depth = float(words[1]), float(words[2])
                elif words[0] == "drift":
                    self.drift[int(words[1])] = [float(w) for w in words[2:6]]
                elif words[0] == "couple":
                    values = [float(w) for w in words[2:6]]
                    self.couple[int(words[1])] = (complex(*values[:2]), complex(*values[2:]))
                elif words[0] == "coef":
                    key = (int(words[1]), int(words[2]), int(words[3]))
                    self.coef[key] = complex(float(words[4]), float(words[5]))
                elif words[0] == "heat":
                    self.heat[(int(words[1]), int(words[2]))] = [float(w) for w in words[3:6]]
                elif words[0] == "temperature_reference":
                    self.reference = float(words[1])
                elif words[0] not in ("rx_gain", "noise_sigma", "transient"):
                    raise ValueError(f"unknown entry {words[0]}")
            except (IndexError, ValueError) as error:
                raise CheckError(f"{path}:{number}: {error}") from error
        if len(self.coef) != self.chains * 21 or len(self.drift) != self.chains:
            raise CheckError(f"{path}: parameters of {self.chains} chains are incomplete")
        if self.heat and (len(self.heat) != self.chains * 7 or self.reference is None):
            raise CheckError(f"{path}: temperature drift of {self.chains} chains is incomplete")
        self.changes = self.read_temperatures(pathlib.Path(path).with_name("plant_temperature.txt"))

    @staticmethod
    def read_temperatures(path):
        """Temperature changes of the PAs as (cycle, chain, value in 1/8 degree C)."""
        if not path.exists():
            return []
        try:
            return [tuple(int(word) for word in line.split()[:3])
                    for line in path.read_text().splitlines() if line.strip()]
        except ValueError as error:
            raise CheckError(f"{path}: {error}") from error

    def temperature(self, chain, cycles):
        """The chain's temperature value over the cycles, None for no temperature; it must not
        change inside them."""
        values = []
        for first in (cycles[0], cycles[-1]):
            value = None
            for cycle, changed, setting in self.changes:
                if changed == chain and cycle <= first:
                    value = None if setting == NO_TEMPERATURE else setting
            values.append(value)
        if values[0] != values[1] or any(
                changed == chain and cycles[0] < cycle <= cycles[-1]
                for cycle, changed, _ in self.changes):
            raise CheckError(f"chain {chain}: temperature changes inside a window")
        return values[0]

    def coefficient(self, chain, order, tap, temperature=None):
        """PA coefficient, at a temperature in 1/8 degree C or as drawn."""
        value = self.coef[(chain, order, tap)]
        if temperature is None or temperature == NO_TEMPERATURE:
            return value
        delta = temperature / 8.0 - self.reference
        if delta == 0.0:
            return value
        gain, curve, phase = self.heat[(chain, order)]
        return value * (1.0 + gain * delta + curve * delta * delta) * np.exp(1j * phase * delta)

    def drift_at(self, chain, cycles):
        gain_period, gain_phase, phase_period, phase_phase = self.drift[chain]
        gain = 1.0 + self.gain_depth * np.sin(2 * np.pi * cycles / gain_period + gain_phase)
        phase = self.phase_depth * np.sin(2 * np.pi * cycles / phase_period + phase_phase)
        return gain * np.exp(1j * phase)

    def outputs(self, dac, cycles, temperatures=None):
        """PA outputs for DAC samples (chains by samples, full scale 1.0), zero history before.

        The PAs take the temperatures that the plant had over the cycles, or those given.
        """
        outputs = np.zeros_like(dac)
        for chain in range(self.chains):
            if temperatures is None:
                temperature = self.temperature(chain, cycles)
            else:
                temperature = temperatures[chain]
            lower, upper = self.couple[chain]
            drive = dac[chain].copy()
            if chain > 0:
                drive = drive + lower * dac[chain - 1]
            if chain < self.chains - 1:
                drive = drive + upper * dac[chain + 1]
            drive = drive * self.drift_at(chain, cycles)
            for tap in range(3):
                past = delayed(drive, tap)
                magnitude = np.abs(past)
                for order in range(1, 8):
                    coef = self.coefficient(chain, order, tap, temperature)
                    outputs[chain] += coef * past * magnitude ** (order - 1)
        return outputs


def power_tables():
    entries = np.arange(65)
    power = np.array([np.floor(2.0 ** 17 * (entries / 64.0) ** ((k - 1) / 2.0) + 0.5)
                      for k in range(1, 8)])
    return power, power[:, 1:] - power[:, :-1]


POWER, SLOPE = power_tables()


def rsqrt_table():
    index = np.arange(128)
    return np.floor(2.0 ** 16 / np.sqrt((index + 0.5) / 128.0) + 0.5).astype(np.int64)


RSQRT = rsqrt_table()


def clip(x, level):
    """Clipper output and hits for integer samples, bit-exact while both CFR stages pass x, as
    they do with the thresholds and pulse tables at their reset values."""
    i, q = x.real.astype(np.int64), x.imag.astype(np.int64)
    power = i * i + q * q
    hit = power > level * level
    lengths = np.array([int(value).bit_length() for value in power.ravel()]).reshape(power.shape)
    shift = (32 - lengths) // 2
    index = ((power << (2 * shift)) & 0xffffffff) >> 25
    scale = np.minimum((level * RSQRT[index]) >> (17 - shift), 2 ** 15 - 1)
    clipped = ((i * scale) >> 15) + 1j * ((q * scale) >> 15)
    return np.where(hit, clipped, x), hit


def delayed(values, lag):
    if lag == 0:
        return values
    return np.concatenate([np.zeros(lag, values.dtype), values[:values.size - lag]])


def basis(x, neighbor_a, neighbor_b, env_shift, hit=None, limit=ENVELOPE_MAX, layout=COLUMNS):
    """The columns of the layout, (branch, order) each, for integer samples x and the neighbors'
    samples, full scale 1.0.

    A sample that the clipper hit takes the clamped envelope, min(C*C, 2^31 - 1), as the limit.
    """
    power = np.minimum(x.real.astype(np.int64) ** 2 + x.imag.astype(np.int64) ** 2, ENVELOPE_MAX)
    if hit is not None:
        power = np.where(hit, limit, power)
    address = np.minimum(power << env_shift, 2 ** 31 - 1)
    index = address >> 25
    frac = (address >> 15) & 1023
    columns = np.empty((x.size, len(layout)), complex)
    for column, (branch, order) in enumerate(layout):
        if branch < 12:
            lag, envelope_lag = branch // 3, branch // 3 + branch % 3
            data = delayed(x, lag)
        else:
            lag = envelope_lag = (branch - 12) % 2
            data = delayed(neighbor_a if branch < 14 else neighbor_b, lag)
        k = delayed(index, envelope_lag)
        f = delayed(frac, envelope_lag)
        gain = POWER[order - 1][k] + ((SLOPE[order - 1][k] * f).astype(np.int64) >> 10)
        columns[:, column] = data / FULL_SCALE * gain / 2.0 ** 17
    return columns


def neighbors(env, chain, chains):
    def offset(field):
        return field - 32 if field >= 16 else field
    return ((chain + offset((env >> 8) & 0x1f)) % chains,
            (chain + offset((env >> 16) & 0x1f)) % chains)


class Window:
    """A dumped window: input, DAC sample and PA output of every chain, by plant cycle."""

    def __init__(self, path, chains):
        table = read_table(path, 2 + 6 * chains)
        self.cycles = table[:, 0]
        self.index = table[:, 1].astype(np.int64)
        if np.any(np.diff(self.cycles) != 1):
            raise CheckError(f"{path}: cycles are not consecutive")
        self.x = (table[:, 2::6] + 1j * table[:, 3::6]).T
        self.dac = (table[:, 4::6] + 1j * table[:, 5::6]).T
        self.pa = (table[:, 6::6] + 1j * table[:, 7::6]).T


class Capture:
    """An exported capture: actuator input and output, neighbor inputs, observation, clip hits.

    The trailer fields come from the events: chain, bank generation, liveness of neighbors A and
    B, the envelope limit and whether the capture completed.
    """

    def __init__(self, path, trailer=None):
        table = read_table(path, 11)
        if len(table) != CAPTURE_LENGTH:
            raise CheckError(f"{path}: {len(table)} samples, expected {CAPTURE_LENGTH}")
        self.x, self.y, self.a, self.b, self.observed = (
            table[:, 2 * k] + 1j * table[:, 2 * k + 1] for k in range(5))
        self.hit = table[:, 10] != 0
        self.chain, self.generation, live_a, live_b, self.limit, self.complete = (
            trailer if trailer is not None else (-1, -1, 1, 1, ENVELOPE_MAX, 1))
        self.live = (bool(live_a), bool(live_b))


def locate(capture, actuator, hits, chain, pair, name):
    """Check that the exported streams are one run of the actuator inputs of the chain and its
    live neighbors, with the clip hits of the chain, and that a neighbor not live is silent."""
    for start in np.nonzero(actuator[chain] == capture.x[0])[0]:
        index = (start + np.arange(CAPTURE_LENGTH)) % actuator.shape[1]
        neighbors_match = all(
            np.all(capture_input == (actuator[neighbor, index] if live else 0))
            for capture_input, neighbor, live in zip((capture.a, capture.b), pair, capture.live))
        if (np.all(actuator[chain, index] == capture.x) and neighbors_match
                and np.all(hits[chain, index] == capture.hit)):
            return
    raise CheckError(f"{name}: x, xA, xB and the clip hits are not one run of the actuator "
                     f"inputs of chains {chain}, {pair[0]} and {pair[1]} (live {capture.live})")


def read_events(path):
    """Events of a loop or loop_case run. The loop's windows and captures, the polls, the picks
    and the failed verdicts with their plant windows."""
    events = {"windows": [], "window_swaps": {}, "switch": [], "poll": [], "env": {},
              "observations": {}, "hold": [], "captures": [], "baseline": {}, "trailers": {},
              "disabled": set(), "picks": [], "status": [], "verdicts": {},
              "verdict_windows": {}, "verdict_counts": {}, "bad_images": []}
    try:
        lines = pathlib.Path(path).read_text().splitlines()
    except OSError as error:
        raise CheckError(f"{path}: {error}") from error
    for number, line in enumerate(lines, 1):
        words = line.split()
        try:
            if not words:
                continue
            kind = words[0]
            numbers = [int(word) for word in words[2:]] if kind != "worse_image" else []
            if kind == "window":
                events["windows"].append((words[1], numbers[1]))
            elif kind == "window_swaps":
                events["window_swaps"].setdefault(words[1], {})[numbers[0]] = numbers[1]
            elif kind == "capture":
                events["captures"].append((words[1], *numbers[:4]))
            elif kind == "trailer":
                events["trailers"][words[1]] = tuple(numbers[:6])
            elif kind == "disabled":
                events["disabled"].add(int(words[1]))
            elif kind == "switch":
                events["switch"].append(tuple(int(word) for word in words[1:5]))
            elif kind == "poll":
                events["poll"].append(tuple(int(word) for word in words[1:7]))
            elif kind in ("env", "baseline"):
                events[kind][int(words[1])] = numbers[0]
            elif kind == "observations":
                events["observations"][int(words[1])] = tuple(numbers[:2])
            elif kind == "hold":
                events["hold"].append((int(words[1]), numbers[0]))
            elif kind in ("solve_ctrl", "slot_period", "sweeps", "clip_level", "guard_margin"):
                events[kind] = int(words[1])
            elif kind == "status":
                events["status"].append(tuple(int(word) for word in words[1:6]))
            elif kind == "pick":
                events["picks"].append(tuple(int(word) for word in words[1:5]))
            elif kind == "verdict":
                verdict, chain, cycle, plant_cycle, stored, last = (int(w) for w in words[1:7])
                events["verdicts"][verdict] = {"chain": chain, "cycle": cycle,
                                               "plant_cycle": plant_cycle, "stored": stored,
                                               "last": last}
            elif kind == "verdict_window":
                events["verdict_windows"][words[1]] = (int(words[2]), int(words[3]))
            elif kind == "verdict_counts":
                events["verdict_counts"][words[1]] = tuple(int(word) for word in words[2:7])
            elif kind == "bad_image":
                events["bad_images"].append((words[1], *numbers[:3]))
            elif kind not in ("global", "sweep", "result", "recheck", "revisit", "power",
                              "unmuted", "worse_image"):
                raise ValueError(f"unknown entry {kind}")
        except (IndexError, ValueError) as error:
            raise CheckError(f"{path}:{number}: {error}") from error
    return events


def step_sequence(solve_ctrl, updates):
    """Full steps while the active set's update count is below ACQ, then mu.

    The loop starts from the identity set of an init, whose count is 0, and every update adds one.
    """
    mu = 2.0 ** -(solve_ctrl & 3)
    acquisition = (solve_ctrl >> 24) & 7
    return [1.0 if count < acquisition else mu for count in range(updates)]


def lagrange_weights(mu):
    """Weights of the samples at offsets -3..+4 for the value at offset mu."""
    nodes = np.arange(-3, 5)
    return np.array([np.prod([(mu - m) / (k - m) for m in nodes if m != k]) for k in nodes])


def align(observed, reference, window, lags):
    """The observation interpolated to match the reference over the window, as the specification's
    aligner does it in double precision: the lag of the largest |R|^2, a parabola through it and
    its two neighbors, and the 8-tap Lagrange interpolator."""
    index = np.arange(window.start, window.stop)
    power = np.array([abs(np.sum(observed[index] * np.conj(reference[index - lag]))) ** 2
                      for lag in lags])
    best = int(np.argmax(power))
    delay = float(lags[best])
    if 0 < best < len(power) - 1:
        left, peak, right = power[best - 1:best + 2]
        if 2 * peak - left - right > 0:
            delay += (right - left) / (2 * (2 * peak - left - right))
    base = int(np.floor(delay))
    aligned = np.zeros_like(observed)
    for offset, weight in zip(range(-3, 5), lagrange_weights(delay - base)):
        aligned[index] += weight * observed[index + base + offset]
    return aligned, delay


class Reference:
    """Double-precision direct learning on the exported captures, as the specification states it.

    The observation is aligned to the actuator output, and the step is the solution of the Gram
    system for the error x - y/G over the solver's window, with the Tikhonov term
    maxdiag * 2^-TIKH on its diagonal. The coefficients in use during the capture are identified
    from its actuator input and output, which checks that the 40 columns explain the capture.
    """

    def __init__(self, plant, envs, solve_ctrl, clip_level):
        self.plant = plant
        self.envs = envs
        self.clip_level = clip_level
        self.limit = min(clip_level * clip_level, ENVELOPE_MAX) if clip_level else ENVELOPE_MAX
        self.tikh = (solve_ctrl >> 8) & 0x1f
        self.delays = []
        self.residuals = []
        self.hits = []

    def columns(self, chain, x, neighbor_a, neighbor_b, hit):
        return basis(x, neighbor_a, neighbor_b, self.envs[chain] & 7, hit, self.limit)

    def solve(self, capture, chain):
        """Coefficients in use and the step, both zero in the columns of a neighbor not live."""
        kept = np.ones(len(COLUMNS), bool)
        for live, columns in zip(capture.live, NEIGHBOR_COLUMNS):
            kept[list(columns)] = live
        columns = self.columns(chain, capture.x, capture.a, capture.b,
                               capture.hit)[SOLVE_WINDOW][:, kept]
        applied = capture.y[SOLVE_WINDOW] / FULL_SCALE
        weights = np.zeros(len(COLUMNS), complex)
        weights[kept] = np.linalg.lstsq(columns, applied, rcond=None)[0]
        self.residuals.append(np.linalg.norm(columns @ weights[kept] - applied)
                              / np.linalg.norm(applied))
        aligned, delay = align(capture.observed, capture.y, SOLVE_WINDOW, LAGS)
        self.delays.append(delay)
        x = capture.x[SOLVE_WINDOW] / FULL_SCALE
        y = aligned[SOLVE_WINDOW]
        error = x - y / (np.vdot(x, y) / np.vdot(x, x))

        # The Gram matrix is badly conditioned, so leaving out the Tikhonov term changes dw by far
        # more than 2^-8 of max |dw| and its ACLR on a later window by more than 1 dB.
        gram = columns.conj().T @ columns
        load = np.max(gram.diagonal().real) * 2.0 ** -self.tikh
        step = np.zeros(len(COLUMNS), complex)
        step[kept] = np.linalg.solve(gram + load * np.eye(int(kept.sum())),
                                     columns.conj().T @ error)
        return weights, step

    def aclr(self, window, chain, weights):
        """ACLR of the chain with these coefficients in place of its own, the others as dumped."""
        a, b = neighbors(self.envs[chain], chain, self.plant.chains)
        dac = window.dac / FULL_SCALE
        dac[chain] = self.columns(chain, window.actuator[chain], window.actuator[a],
                                  window.actuator[b], window.hit[chain]) @ weights
        return figure(self.plant.outputs(dac, window.cycles)[chain], window, chain,
                      self.clip_level)


def figure(pa, window, chain, clip_level):
    """ACLR at the PA output. With the clipper on, the regrowth of the clipped actuator input is
    no fault of the PA or the DPD, so the figure is the ACLR of what the PA adds to it."""
    if not clip_level:
        return aclr_db(pa[SETTLE_SAMPLES:])
    return distortion_aclr_db(pa[SETTLE_SAMPLES:], window.actuator[chain][SETTLE_SAMPLES:])


def swap_cycles(events, chain):
    """Cycle of the first poll that saw each swap of the chain after the identity set."""
    cycles = []
    for cycle, polled, _, updates, _, _ in events["poll"]:
        if polled == chain:
            while (updates & 0xffff) - events["baseline"][chain] > len(cycles):
                cycles.append(cycle)
    return cycles


def timing(events, chains):
    """Switch-on time per pick, pick spacing per input, and cycles between swaps of a chain."""
    print("chain  picks  mean switch-on  max switch-on  swaps seen  max cycles between swaps")
    for chain in range(chains):
        spans = [fall - rise for _, picked, rise, fall in events["switch"] if picked == chain]
        swaps = swap_cycles(events, chain)
        gaps = [later - earlier for earlier, later in zip(swaps, swaps[1:])]
        print(f"{chain:5d}  {len(spans):5d}  {np.mean(spans) if spans else 0:14.0f}  "
              f"{max(spans, default=0):13d}  {len(swaps):10d}  {max(gaps, default=0):24d}")
    for obs_input in sorted({entry[0] for entry in events["switch"]}):
        rises = [rise for used, _, rise, _ in events["switch"] if used == obs_input]
        spacing = np.diff(rises)[1:]
        if spacing.size:
            print(f"input {obs_input}: {spacing.mean():.0f} cycles from one pick to the next "
                  f"(first pick left out)")
    held = sum(end - start for start, end in events["hold"])
    exports = [done - fall for _, _, _, fall, done in events["captures"]]
    print("Switch-on covers settle, the wait for the capture buffer and the capture. Every "
          "capture is exported, and the export holds the buffer (on average "
          f"{np.mean(exports) if exports else 0:.0f} cycles from the end of the capture to the "
          "end of the export). Swaps are seen at the register polls, about 2,000 cycles apart, "
          f"and wait for the strobes, which were held for {held} cycles in all while windows "
          "were dumped.")


def load(folder):
    plant = Plant(folder / "plant.txt")
    events = read_events(folder / "loop_events.txt")
    for key in ("solve_ctrl", "slot_period", "sweeps"):
        if key not in events:
            raise CheckError(f"loop_events.txt: no {key}")
    chains = plant.chains
    if sorted(events["env"]) != list(range(chains)) or len(events["baseline"]) != chains:
        raise CheckError("CH_ENV or the identity baseline of some chain is not in the events")
    names = [name for name, _ in events["windows"]]
    if names[:2] != ["loop_bypass", "loop_identity"]:
        raise CheckError(f"windows {names[:2]}, expected loop_bypass and loop_identity first")
    signal = read_table(folder / "ofdm.txt", 2 * chains)
    inputs = (signal[:, 0::2] + 1j * signal[:, 1::2]).T
    clip_level = events.get("clip_level", 0)
    if clip_level:
        actuator, hits = clip(inputs, clip_level)
    else:
        actuator, hits = inputs.copy(), np.zeros(inputs.shape, bool)
    for chain in events["disabled"]:
        actuator[chain] = 0
        hits[chain] = False

    windows = {}
    for name, length in events["windows"]:
        window = Window(folder / f"{name}.txt", chains)
        if window.cycles.size != length:
            raise CheckError(f"{name}: {window.cycles.size} samples, events say {length}")
        if sorted(events["window_swaps"].get(name, {})) != list(range(chains)):
            raise CheckError(f"{name}: swap counts missing from the events")
        if names[0] in windows and np.any(window.index != windows[names[0]].index):
            raise CheckError(f"{name}: not the input samples of {names[0]}")
        if np.any(inputs[:, window.index % inputs.shape[1]] != window.x):
            raise CheckError(f"{name}: inputs are not the samples of ofdm.txt at their indices")
        window.actuator = actuator[:, window.index % inputs.shape[1]]
        window.hit = hits[:, window.index % inputs.shape[1]]

        # the C plant and its mirror here must agree before any figure counts
        mirror = plant.outputs(window.dac / FULL_SCALE, window.cycles)[:, SETTLE_SAMPLES:]
        measured = window.pa[:, SETTLE_SAMPLES:]
        if np.abs(mirror - measured).max() > 1e-9 * np.abs(measured).max():
            raise CheckError(f"{name}: PA mirror differs from the plant")
        windows[name] = window
    for name in names[:2]:
        if np.any(windows[name].dac != windows[name].actuator):
            raise CheckError(f"{name}: DAC samples differ from the actuator inputs of the samples "
                             "96 cycles earlier")
    return plant, events, names, windows, actuator, hits


def measure_chain(folder, events, names, windows, actuator, hits, reference, chain, steps):
    """Hardware and NumPy ACLR after each update of the chain, and the full last step."""
    counts = [(name, events["window_swaps"][name][chain]) for name in names[1:]]
    swaps = swap_cycles(events, chain)
    pair = neighbors(events["env"][chain], chain, reference.plant.chains)
    hardware, numpy = [], []

    # The reference adds its steps to its own set from the identity of the init. A set identified
    # from the 3,840 samples of a capture is loose in the weak directions of the basis, and with
    # ENV_SHIFT 2 that moved its figure on a window by more than 1 dB.
    weights = np.zeros(len(COLUMNS), complex)
    weights[0] = 1.0
    for update, mu in enumerate(steps, 1):
        after = [name for name, count in counts if count == update]
        if len(swaps) < update or not after:
            raise CheckError(f"chain {chain}: no window after update {update}")
        earlier = swaps[update - 2] if update > 1 else 0
        used = [entry for entry in events["captures"]
                if entry[2] == chain and earlier < entry[3] < swaps[update - 1]]
        if not used:
            raise CheckError(f"chain {chain}: no capture exported before update {update}")
        name = used[-1][0]
        if name not in events["trailers"]:
            raise CheckError(f"{name}: no trailer in the events")
        capture = Capture(folder / f"{name}.txt", events["trailers"][name])
        live = tuple(neighbor not in events["disabled"] for neighbor in pair)
        if (capture.chain != chain or not capture.complete or capture.live != live
                or capture.limit != reference.limit):
            raise CheckError(f"{name}: trailer chain {capture.chain}, complete "
                             f"{capture.complete}, live {capture.live}, limit {capture.limit}; "
                             f"expected chain {chain}, complete, live {live}, "
                             f"limit {reference.limit}")
        locate(capture, actuator, hits, chain, pair, name)
        reference.hits.append(capture.hit[SOLVE_WINDOW].mean())
        _, step = reference.solve(capture, chain)
        window = windows[after[0]]
        hardware.append(figure(window.pa[chain], window, chain, reference.clip_level))
        numpy.append(reference.aclr(window, chain, weights + mu * step))
        undamped = weights + step
        weights = weights + mu * step
    return hardware, numpy, reference.aclr(window, chain, undamped)


def main(judge_undamped=False):
    if len(sys.argv) != 2:
        print(f"usage: {sys.argv[0]} RUN_FOLDER")
        return 2
    folder = pathlib.Path(sys.argv[1])
    try:
        plant, events, names, windows, actuator, hits = load(folder)
        chains = plant.chains
        clip_level = events.get("clip_level", 0)
        print(f"slot strobe period {events['slot_period']} cycles, "
              f"SOLVE_CTRL 0x{events['solve_ctrl']:08x}, CH_ENV 0x{events['env'][0]:08x}")
        if clip_level:
            print(f"CFR on, clip level {clip_level}, ACLR of the PA output less its linear part "
                  "in the clipped actuator input")
        if events["disabled"]:
            print(f"chains {sorted(events['disabled'])} disabled, their neighbors' columns left "
                  "out of the NumPy solution")
        timing(events, chains)

        updates = events["sweeps"]
        steps = step_sequence(events["solve_ctrl"], updates)
        reference = Reference(plant, events["env"], events["solve_ctrl"], clip_level)
        rows = []
        for chain in sorted(set(range(chains)) - events["disabled"]):
            bypass = figure(windows["loop_bypass"].pa[chain], windows["loop_bypass"], chain,
                            clip_level)
            rows.append((chain, bypass) + measure_chain(folder, events, names, windows, actuator,
                                                        hits, reference, chain, steps))
        if max(reference.residuals) > 1e-2:
            raise CheckError("the 40 columns do not explain the actuator output of a capture")
        observations = [events["observations"].get(chain) for chain in range(chains)]
        if None in observations:
            raise CheckError("observation counts missing from the events")
    except CheckError as error:
        print(f"error: {error}")
        print("FAIL")
        return 1

    print("ACLR at the PA output, dBc, after each update of the chain")
    print("chain  bypass" + "".join(f"  update {u}  NumPy" for u in range(1, updates + 1))
          + "  improvement  reached at  difference  NumPy mu=1")
    passed = True
    for chain, bypass, hardware, numpy, undamped in rows:
        gain = bypass - hardware[-1]
        reached = next((f"update {u}" for u, value in enumerate(hardware, 1)
                        if bypass - value >= IMPROVEMENT_TARGET_DB), "not reached")
        difference = hardware[-1] - (undamped if judge_undamped else numpy[-1])
        passed &= gain >= IMPROVEMENT_TARGET_DB and abs(difference) <= AGREEMENT_DB
        figures = "".join(f"  {h:8.1f}  {n:5.1f}" for h, n in zip(hardware, numpy))
        print(f"{chain:5d}  {bypass:6.1f}{figures}  {gain:11.1f}  {reached:>10}"
              f"  {difference:10.1f}  {undamped:10.1f}")
    print(f"NumPy: steps {', '.join(f'{mu:g}' for mu in steps)}, each from the capture the solver "
          f"used, Tikhonov term maxdiag * 2^-{reference.tikh}, "
          f"coefficients in use identified to {max(reference.residuals):.1e}, "
          f"observation delays {min(reference.delays):+.2f} to {max(reference.delays):+.2f}, "
          f"clip hits {100 * min(reference.hits):.2f} to {100 * max(reference.hits):.2f} % of the "
          "window")
    if judge_undamped:
        print("NumPy mu=1: the last update applied in full, the reference of the difference")
    else:
        print("NumPy mu=1: the last update applied in full, for information")
    print("chain  observations  aborts")
    for chain, (completed, aborts) in enumerate(observations):
        print(f"{chain:5d}  {completed:12d}  {aborts:6d}")
        passed &= aborts == 0
    print(f"targets: {IMPROVEMENT_TARGET_DB} dB or more over bypass after {updates} updates of "
          f"every chain, within {AGREEMENT_DB} dB of NumPy, no capture aborted with the gate open")
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
