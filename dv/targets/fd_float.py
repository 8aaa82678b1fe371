"""Floating-point carrier recovery and hard-decision BER, and the AWGN theory of Gray square QAM"""

import numpy as np
from scipy.special import erfc

FRAME_LEN = 16384
HEADER_LEN = 64
INPUT_SCALE = 512 * np.sqrt(2.0)
LEVELS = {0: 2, 1: 4, 2: 8}
QUARTER = np.pi / 2


# AWGN theory


def gray_bits(levels, count):
    """Bit labels of the odd integer levels -L+1 ... L-1 of one dimension, with the channel's
    Hamming distances"""
    index = (np.asarray(levels) + count - 1) // 2
    gray = index ^ (index >> 1)
    return gray


def theory_ber(fmt, snr_db):
    """Exact bit error ratio of Gray square QAM on AWGN at Es/N0 per symbol"""
    count = LEVELS[fmt]
    levels = np.arange(-count + 1, count, 2)
    energy = 2.0 * np.mean(levels.astype(float) ** 2)
    snr = 10.0 ** (np.asarray(snr_db, dtype=float) / 10.0)
    sigma = np.sqrt(energy / (2.0 * snr))
    labels = gray_bits(levels, count)
    bits = int(np.log2(count))
    edges = np.concatenate(([-np.inf], levels[:-1] + 1.0, [np.inf]))
    errors = 0.0
    for sent, sent_label in zip(levels, labels):
        for region, label in enumerate(labels):
            flipped = bin(int(sent_label ^ label)).count("1")
            if flipped == 0:
                continue
            upper = 0.5 * erfc((edges[region] - sent) / (np.sqrt(2.0) * sigma))
            lower = 0.5 * erfc((edges[region + 1] - sent) / (np.sqrt(2.0) * sigma))
            errors = errors + flipped * (upper - lower)
    return errors / (count * bits)


def required_snr(fmt, target, low=0.0, high=30.0):
    """Es/N0 in dB at which the theory reaches the target BER, by bisection"""
    for _ in range(60):
        middle = 0.5 * (low + high)
        if theory_ber(fmt, middle) > target:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


# Constellation


def unit(fmt):
    return 1.0 / np.sqrt(2.0 * np.mean(np.arange(-LEVELS[fmt] + 1, LEVELS[fmt], 2) ** 2.0))


def decide(z, fmt):
    """Nearest point of the square grid, in level units (odd integers)"""
    count = LEVELS[fmt]
    scale = unit(fmt)

    def one(x):
        return np.clip(2.0 * np.floor(x / (2.0 * scale)) + 1.0, -count + 1, count - 1)

    return one(z.real) + 1j * one(z.imag)


# Carrier recovery


def frame_roles(index, spacing):
    """0 payload, 1 header, 2 pilot"""
    roles = np.zeros(index.shape, dtype=int)
    roles[index < HEADER_LEN] = 1
    pilot = (index >= HEADER_LEN) & ((index - HEADER_LEN) % spacing == 0)
    roles[pilot] = 2
    return roles


def references(z, known, index, roles, avg_m):
    """Positions and phases of the averaged header-group and pilot references"""
    product = z * np.conj(known)
    product[roles == 0] = 0.0
    closes = ((roles == 1) & (index % 16 == 15)) | (roles == 2)
    positions = np.nonzero(closes)[0]
    running = np.concatenate(([0.0], np.cumsum(product)))
    values = np.where(roles[positions] == 1, running[positions + 1] - running[np.maximum(positions - 15, 0)],
                      product[positions])
    padded = np.concatenate((np.zeros(avg_m), values, np.zeros(avg_m)))
    average = sum(padded[k:k + len(values)] for k in range(2 * avg_m + 1))
    return positions, np.angle(average)


def pilot_phase(count, positions, phases):
    """Linear interpolation between references along the short way, held at the ends"""
    unwrapped = np.unwrap(phases)
    return np.interp(np.arange(count), positions, unwrapped)


def window_sum(values, half, triangular):
    """Sum over 2N+1 symbols, or over two cascaded rectangles of N+1 for the triangle"""
    def rectangle(x, before, after):
        running = np.concatenate((np.zeros((1,) + x.shape[1:]), np.cumsum(x, axis=0)))
        top = np.minimum(np.arange(len(x)) + after + 1, len(x))
        bottom = np.maximum(np.arange(len(x)) - before, 0)
        return running[top] - running[bottom]

    if not triangular:
        return rectangle(values, half, half)
    return rectangle(rectangle(values, half // 2, half - half // 2), half - half // 2, half // 2)


def decision(turned, fmt, known):
    """Nearest point of the lane's grid, QPSK on header and pilot lanes"""
    return np.where(known, unit(0) * decide(turned, 0), unit(fmt) * decide(turned, fmt))


def phase_search(derotated, fmt, known, angles, half, triangular):
    """Offset from the pilot phase with the least windowed distance, inside a quarter turn"""
    offsets = (np.arange(angles) - angles // 2) * (QUARTER / angles)
    metric = np.empty((len(derotated), angles))
    for b, offset in enumerate(offsets):
        turned = derotated * np.exp(-1j * offset)
        metric[:, b] = np.abs(turned - decision(turned, fmt, known)) ** 2
    return offsets[np.argmin(window_sum(metric, half, triangular), axis=1)]


def ml_stage(derotated, offset, fmt, known, half, triangular):
    """Angle of the windowed sum of the pilot-derotated symbols times the conjugate decisions
    at the previous offset"""
    levels = decision(derotated * np.exp(-1j * offset), fmt, known)
    return np.angle(window_sum(derotated * np.conj(levels), half, triangular))


def unwrap_and_correct(offset, positions):
    """Quarter-turn unwrapping of the folded offset from each reference to the next, slips
    found at the next reference and taken back from the last quarter crossing on"""
    folded = (offset + QUARTER / 2) % QUARTER - QUARTER / 2
    steps = np.round(np.diff(folded, prepend=folded[0]) / QUARTER)
    corrected = folded.copy()
    slips = 0
    anchors = np.concatenate(([0], positions))
    for start, end in zip(anchors[:-1], anchors[1:]):
        turns = -np.cumsum(steps[start + 1:end + 1])
        quadrant = turns.astype(int)
        corrected[start + 1:end + 1] = folded[start + 1:end + 1] + QUARTER * turns
        final = quadrant[-1]
        if final != 0:
            slips += 1
            changed = np.nonzero(quadrant != final)[0]
            crossing = start + 1 + (changed[-1] + 1 if len(changed) else 0)
            corrected[crossing:end + 1] -= QUARTER * final
    return corrected, slips


def recover(z, known_values, index, fmt, spacing, avg_m, half, angles, stages, triangular):
    roles = frame_roles(index, spacing)
    positions, phases = references(z, known_values, index, roles, avg_m)
    phase = pilot_phase(len(z), positions, phases)
    derotated = z * np.exp(-1j * phase)
    known_lanes = roles != 0
    offset = phase_search(derotated, fmt, known_lanes, angles, half, triangular)
    # the first ML stage decides at the search offset unwrapped in quarter turns
    if stages:
        offset = np.unwrap(offset, period=QUARTER)
    for _ in range(stages):
        offset = ml_stage(derotated, offset, fmt, known_lanes, half, triangular)
    offset, slips = unwrap_and_correct(offset, positions)
    return z * np.exp(-1j * (phase + offset)), roles, slips


def bit_errors(decided, sent, fmt):
    """Bit errors between decided and sent levels, both in level units"""
    count = LEVELS[fmt]
    errors = 0
    for a, b in ((decided.real, sent.real), (decided.imag, sent.imag)):
        difference = gray_bits(a.astype(int), count) ^ gray_bits(b.astype(int), count)
        errors += int(sum(np.count_nonzero(difference & (1 << k)) for k in range(int(np.log2(count)))))
    return errors


def read_dump(path):
    """Carrier input and transmitted levels as fd_targets writes them"""
    header = np.fromfile(path, dtype=np.int32, count=4)
    lanes, fmt, spacing, start = (int(v) for v in header)
    record = np.dtype([("input", np.int16, 4), ("level", np.int8, 4)])
    data = np.fromfile(path, dtype=record, offset=16)
    z = [(data["input"][:, 2 * p] + 1j * data["input"][:, 2 * p + 1]) / INPUT_SCALE for p in range(2)]
    levels = [data["level"][:, 2 * p] + 1j * data["level"][:, 2 * p + 1] for p in range(2)]
    index = (start + np.arange(len(data))) % FRAME_LEN
    return fmt, spacing, z, levels, index


def measure(path, avg_m, half, angles, stages, triangular):
    """Hard-decision BER over the payload of both polarizations, and the slips"""
    fmt, spacing, inputs, levels, index = read_dump(path)
    errors = 0
    bits = 0
    slips = 0
    for z, sent in zip(inputs, levels):
        roles = frame_roles(index, spacing)
        known = np.where(roles != 0, sent / np.sqrt(2.0), 0.0)
        out, roles, count = recover(z, known, index, fmt, spacing, avg_m, half, angles, stages, triangular)
        payload = roles == 0
        errors += bit_errors(decide(out[payload], fmt), sent[payload], fmt)
        bits += 2 * int(np.log2(LEVELS[fmt])) * int(np.count_nonzero(payload))
        slips += count
    return errors / bits, bits, slips
