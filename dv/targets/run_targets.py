#!/usr/bin/env python3
"""Accuracy and slip targets of the requirements, measured with the C model at LANES = 128"""

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

import numpy as np

import fd_float

TARGET_BER = 2e-2
THEORY_MARGIN_DB = 1.0
FLOAT_MARGIN_DB = 0.3
SYMBOL_RATE = 42.67e9
LASER_LINEWIDTH = 100e3

# Carrier recovery settings of each measured case (B = 16 throughout)
CASES = [
    dict(name="DP-64QAM, two 100 kHz lasers", format=2, linewidth=2 * LASER_LINEWIDTH / SYMBOL_RATE,
         spacing=32, avg_m=1, window_n=15, ml_stages=2, triangular=0),
    dict(name="DP-16QAM, linewidth times T 1e-4", format=1, linewidth=1e-4,
         spacing=32, avg_m=1, window_n=10, ml_stages=1, triangular=0),
]
STEPS_DB = np.arange(-0.25, 2.01, 0.25)

# Whole slice from reset on the seeded channel: acquired by the sequencer at the first SNR of the
# sweep, settled for the time after ACQ_DONE that the equalizer section gives, then one point per
# SNR from the highest down, each settled for a few frames and measured over whole frames. The
# carrier settings are those of CASES.
CHAIN_SETTLE_FRAMES = 64
CHAIN_STEP_FRAMES = 8
CHAIN_FRAMES = 16
CHAIN_STEPS_DB = np.arange(2.0, -0.26, -0.25)
CHAIN_CONFIDENCE = 0.05
CHAIN_CASES = [
    dict(name="DP-64QAM, two 100 kHz lasers", format=2, linewidth=2 * LASER_LINEWIDTH / SYMBOL_RATE,
         frame_cpr=0x12F1),
    dict(name="DP-16QAM, linewidth times T 1e-4", format=1, linewidth=1e-4, frame_cpr=0x11A1),
]

# Acquisition from reset at LANES = 128: frame lock within 2^20 symbols at each corner, and no
# lock on noise over the same span. The sequencer's default limits leave a quarter of that span
# for seed-to-seed spread, so every seed of every corner must lock by three quarters of it.
# Dispersion is in CDC_BETA units of the 512-point FFT, whose scan range is -2^30/512 to
# 31 * 2^25/512, and the frequency offset in turns per symbol (4 GHz is 0.0937 at 42.67 GBd).
# The last corner loses the signal after lock and counts from its return.
LOCK_SYMBOLS = 1 << 20
LOCK_MARGIN_SYMBOLS = 3 * LOCK_SYMBOLS // 4
ACQ_NOMINAL = dict(beta=62500, freq=0.02, theta=0.4, dgd=0.0, ppm=20.0, los=0)
ACQ_CORNERS = [
    ("nominal", {}),
    ("offset +3.99 GHz", dict(freq=0.0935)),
    ("offset -3.99 GHz", dict(freq=-0.0935)),
    ("offset +21 MHz", dict(freq=0.0005)),
    ("dispersion at the high end", dict(beta=1930000)),
    ("dispersion at the low end", dict(beta=-1990000)),
    ("polarization swap", dict(theta=1.5708)),
    ("polarization at 45 degrees", dict(theta=0.7854)),
    ("half a symbol of DGD", dict(dgd=0.5)),
    ("clock +100 ppm", dict(ppm=100.0)),
    ("clock -100 ppm", dict(ppm=-100.0)),
    ("from loss of signal", dict(los=1)),
]
ACQ_SEEDS = 3
NOISE_SEEDS = 3
ACQ_SNR_DB = 12.0

# Frequency search on random captures of QPSK at the acquisition SNR across +-4 GHz: every result
# inside the pull-in range of the pilot-difference loop, in frequency word units, and no wrong
# coarse winner. The seeded case is the corner whose first search once returned a wrong word.
SEARCH_CAPTURES = 1024
SEARCH_RANGE_TURNS = 0.09375
PULL_IN_WORD = 1 << 22
ACQ_SEEDED = [("dispersion at the low end, seed 5", dict(beta=-1990000), 5)]
# The same sweep on 16QAM and 64QAM captures 1 dB above each format's threshold, with the capture
# scaled by the gains that CMA can leave, under the same rule
SEARCH_QAM = [(1, "16QAM", 13.7, gain) for gain in (0.85, 1.0, 1.15)] + \
    [(2, "64QAM", 19.4, gain) for gain in (0.85, 1.0, 1.15)]

# Blind mode: bit error ratio after differential decoding over that of the same symbols decided
# against the point sent, with the 64QAM settings above, 0.25 dB above the theory's threshold
BLIND_FACTOR = 1.43
BLIND_TOLERANCE = 0.15
BLIND_CONFIDENCE = 0.05
BLIND_SNR_OFFSET_DB = 0.25


def run_model(driver, case, snr, symbols, seed, dump=None, blind=0):
    command = [driver, "--lanes", "128", "--blind", str(blind), "--format", str(case["format"]),
               "--spacing", str(case["spacing"]),
               "--avg-m", str(case["avg_m"]), "--window-n", str(case["window_n"]),
               "--ml-stages", str(case["ml_stages"]), "--bps-16", "1", "--triangular", str(case["triangular"]),
               "--linewidth", repr(case["linewidth"]), "--snr", "%.3f" % snr, "--symbols", str(symbols),
               "--seed", str(seed)]
    if dump:
        command += ["--dump", dump]
    result = subprocess.run(command, capture_output=True, text=True)
    line = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    fields = dict(re.findall(r"(\w+)=(\S+)", line))
    if result.returncode != 0 or "ber" not in fields:
        raise RuntimeError("fd_targets failed at %.2f dB: %s %s" % (snr, line, result.stderr.strip()))
    return fields


def run_acquire(driver, settings, seed, noise, symbols):
    command = [driver, "--acquire", "--lanes", "128", "--seed", str(seed), "--snr", "%.1f" % ACQ_SNR_DB,
               "--noise", str(int(noise)), "--symbols", str(symbols)]
    for key in ("beta", "freq", "theta", "dgd", "ppm"):
        command += ["--" + key, repr(settings[key])]
    command += ["--los", str(settings["los"])]
    result = subprocess.run(command, capture_output=True, text=True)
    line = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    fields = dict(re.findall(r"(\w+)=(\S+)", line))
    if result.returncode != 0 or "lock_symbols" not in fields:
        raise RuntimeError("fd_targets --acquire failed: %s %s" % (line, result.stderr.strip()))
    return fields


def acquisition(driver, seed, jobs):
    """One row per corner with the worst of its seeds, and one for noise"""
    runs = []
    for k, (name, change) in enumerate(ACQ_CORNERS):
        for j in range(ACQ_SEEDS):
            runs.append((name, dict(ACQ_NOMINAL, **change), False, seed + 16 * j + k))
    for j in range(NOISE_SEEDS):
        runs.append(("noise only", dict(ACQ_NOMINAL), True, seed + 16 * j + len(ACQ_CORNERS)))

    def one(k):
        name, settings, noise, run_seed = runs[k]
        try:
            return run_acquire(driver, settings, run_seed, noise, 2 * LOCK_SYMBOLS if not noise else LOCK_SYMBOLS)
        except RuntimeError as error:
            print(error, file=sys.stderr)
            return None

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(one, range(len(runs))))
    # Symbols of each step of the pass that locked, DETECT to FRAME, for the limits
    for (name, _, noise, run_seed), fields in zip(runs, results):
        if fields is not None and not noise:
            print("  %s, seed %d: lock %s, steps %s, first search %s against %s" % (
                name, run_seed, fields["lock_symbols"], fields["step_symbols"],
                fields["first_search_word"], fields["offset_word"]))
    rows = []
    names = [name for name, _ in ACQ_CORNERS] + ["noise only"]
    for name in names:
        members = [(run, fields) for run, fields in zip(runs, results) if run[0] == name]
        noise = members[0][0][2]
        seeds = ", ".join(str(run[3]) for run, _ in members)
        if any(fields is None for _, fields in members):
            rows.append((name, "seeds %s, a run did not finish" % seeds, "FAIL"))
            continue
        if noise:
            ok = all(int(f["first_lock_symbols"]) < 0 and int(f["lock_symbols"]) < 0 and
                     int(f["fec_words"]) == 0 for _, f in members)
            detail = "seeds %s, %s symbols each, frame locks %s, FEC words %s, timeouts %s" % (
                seeds, members[0][1]["symbols"],
                "/".join("none" if int(f["first_lock_symbols"]) < 0 else f["first_lock_symbols"]
                         for _, f in members),
                "/".join(f["fec_words"] for _, f in members), "/".join(f["timeouts"] for _, f in members))
        else:
            locks = [int(f["lock_symbols"]) for _, f in members]
            dones = [int(f["done_symbols"]) for _, f in members]
            ok = all(0 <= lock <= LOCK_MARGIN_SYMBOLS for lock in locks) and all(done >= 0 for done in dones)
            worst = max(locks) if all(lock >= 0 for lock in locks) else -1
            detail = "seeds %s, FRAME left on lock at %s symbols (worst %s), ACQ_DONE at %s, timeouts %s" % (
                seeds, "/".join(str(lock) if lock >= 0 else "never" for lock in locks),
                worst if worst >= 0 else "never", "/".join(str(done) for done in dones),
                "/".join(f["timeouts"] for _, f in members))
        rows.append((name, detail, "pass" if ok else "FAIL"))
    return rows


def search_sweep(driver, seed, form=(0, "QPSK", ACQ_SNR_DB, 1.0)):
    """One row for the sweep over random captures, with its worst capture and run time"""
    code, label, snr_db, gain = form
    name = "Frequency search, %d captures of %s at %.1f dB, gain %.2f, across +-4 GHz" % (
        SEARCH_CAPTURES, label, snr_db, gain)
    if PULL_IN_WORD is None:
        return (name, "no pull-in range given", "FAIL")
    command = [driver, "--search", "--lanes", "128", "--captures", str(SEARCH_CAPTURES), "--snr",
               "%.1f" % snr_db, "--seed", str(seed), "--range", repr(SEARCH_RANGE_TURNS),
               "--pull-in", str(PULL_IN_WORD), "--format", str(code), "--gain", repr(gain)]
    start = time.monotonic()
    result = subprocess.run(command, capture_output=True, text=True)
    seconds = time.monotonic() - start
    line = result.stdout.strip().splitlines()[-1] if result.stdout.strip() else ""
    fields = dict(re.findall(r"(\w+)=(\S+)", line))
    if result.returncode != 0 or "worst_error" not in fields:
        print("fd_targets --search failed: %s %s" % (line, result.stderr.strip()), file=sys.stderr)
        return (name, "did not run", "FAIL")
    for miss in result.stdout.strip().splitlines()[:-1]:
        print("  " + miss)
    worst = int(fields["worst_error"])
    ok = int(fields["outside"]) == 0 and int(fields["wrong_coarse"]) == 0
    detail = ("worst |R - w| %d (%s fine steps, %.2f MHz, %.0f%% of the pull-in range) at capture %s, "
              "worst |c* - w| %s coarse steps, RMS %s, %s outside, %s wrong coarse winners, %.0f s" % (
                  worst, fields["worst_fine_steps"], worst / 2.0 ** 32 * SYMBOL_RATE / 1e6,
                  100.0 * worst / PULL_IN_WORD, fields["worst_capture"], fields["worst_coarse_steps"],
                  fields["rms_error"], fields["outside"], fields["wrong_coarse"], seconds))
    return (name, detail, "pass" if ok else "FAIL")


def seeded_acquisition(driver):
    """Fixed-seed corners: lock within 2^20 symbols and a first search result inside the pull-in range"""
    rows = []
    for name, change, seed in ACQ_SEEDED:
        try:
            fields = run_acquire(driver, dict(ACQ_NOMINAL, **change), seed, False, 2 * LOCK_SYMBOLS)
        except RuntimeError as error:
            print(error, file=sys.stderr)
            rows.append((name, "did not run", "FAIL"))
            continue
        lock = int(fields["lock_symbols"])
        word = int(fields["first_search_word"])
        offset = int(fields["offset_word"])
        landed = int(fields["first_search_coarse"]) != -1
        inside = PULL_IN_WORD is not None and landed and abs(word - offset) < PULL_IN_WORD
        ok = inside and 0 <= lock <= LOCK_MARGIN_SYMBOLS
        detail = "first search %s against %d, FRAME left on lock at %s symbols, %s timeouts" % (
            word if landed else "never landed", offset, lock if lock >= 0 else "never", fields["timeouts"])
        rows.append((name, detail, "pass" if ok else "FAIL"))
    return rows


def crossing(snrs, bers):
    """SNR where log BER crosses the target, by linear interpolation between bracketing points"""
    logs = np.log10(np.maximum(bers, 1e-9))
    goal = np.log10(TARGET_BER)
    for k in range(len(snrs) - 1):
        if logs[k] >= goal >= logs[k + 1]:
            return snrs[k] + (goal - logs[k]) * (snrs[k + 1] - snrs[k]) / (logs[k + 1] - logs[k])
    return None


def accuracy(driver, case, symbols, seed, work, jobs):
    theory = fd_float.required_snr(case["format"], TARGET_BER)
    snrs = theory + STEPS_DB

    def point(k):
        dump = os.path.join(work, "%s_%d.bin" % (case["format"], k))
        fields = run_model(driver, case, snrs[k], symbols, seed + k, dump)
        ber_float, _, _ = fd_float.measure(dump, case["avg_m"], case["window_n"], 16, case["ml_stages"],
                                           bool(case["triangular"]))
        os.remove(dump)
        return float(fields["ber"]), ber_float

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        results = list(pool.map(point, range(len(snrs))))
    model = crossing(snrs, [r[0] for r in results])
    floating = crossing(snrs, [r[1] for r in results])
    return theory, model, floating, list(zip(snrs, results))


def whole_chain(driver, seed, jobs, settle_frames=CHAIN_SETTLE_FRAMES):
    """One row per case: required SNR through the whole slice against the AWGN theory"""

    def one(case):
        theory = fd_float.required_snr(case["format"], TARGET_BER)
        snrs = ",".join("%.3f" % (theory + step) for step in CHAIN_STEPS_DB)
        command = [driver, "--chain", "--lanes", "128", "--seed", str(seed), "--format", str(case["format"]),
                   "--linewidth", repr(case["linewidth"]), "--frame-cpr", hex(case["frame_cpr"]),
                   "--snrs", snrs, "--settle-frames", str(settle_frames), "--step-frames",
                   str(CHAIN_STEP_FRAMES), "--frames", str(CHAIN_FRAMES)]
        result = subprocess.run(command, capture_output=True, text=True)
        lines = result.stdout.strip().splitlines()
        fields = dict(re.findall(r"(\w+)=(\S+)", lines[-1])) if lines else {}
        return case, lines, fields, result

    with ThreadPoolExecutor(max_workers=max(1, min(jobs, len(CHAIN_CASES)))) as pool:
        results = list(pool.map(one, CHAIN_CASES))
    rows = []
    for case, lines, fields, result in results:
        for line in lines:
            if line.startswith("point") or line.startswith("acquisition"):
                print("  %s, %s" % (case["name"], line))
        if result.returncode != 0 or "penalty" not in fields or fields.get("acquired") != "1":
            print("fd_targets --chain failed: %s %s" % (lines[-1] if lines else "", result.stderr.strip()),
                  file=sys.stderr)
            rows.append((case["name"], "did not run", "FAIL"))
            continue
        penalty = float(fields["penalty"])
        confidence = float(fields["confidence"])
        ok = (0 <= confidence <= CHAIN_CONFIDENCE and penalty <= THEORY_MARGIN_DB and fields["syncs_ok"] == "1"
              and fields["losses"] == "0" and fields["accounting"] == "0" and fields["model_errors"] == "0")
        converged = int(fields["converged_symbols"])
        detail = ("required %s dB against %s dB (%+.2f dB), +-%.1f%% at 95%%, ACQ_DONE at %s symbols, "
                  "equalizer converged %s symbols after it, %s lock losses" % (
                      fields["required_snr"], fields["theory_snr"], penalty, 100 * confidence,
                      fields["done_symbols"], converged if converged >= 0 else "not", fields["losses"]))
        rows.append((case["name"], detail, "pass" if ok else "FAIL"))
    return rows


def chain_lines(rows, seed, settle_frames):
    header = ("Whole-chain case", "Figures", "Result")
    widths = [max(len(str(row[k])) for row in rows + [header]) for k in range(3)]
    lines = ["Required Es/N0 at BER %.0e through the whole slice, LANES = 128, seed %d, %d frames of settling "
             "after ACQ_DONE, %d frames per point" % (TARGET_BER, seed, settle_frames, CHAIN_FRAMES)]
    for row in [header] + rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    return lines


def timed(part, started):
    """Print the wall time of one part of the run, so a whole run shows where its time went"""
    print("part %s: %.0f s" % (part, time.monotonic() - started), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--driver", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--symbols", type=int, default=1 << 20)
    parser.add_argument("--slip-symbols", type=int, default=1 << 22)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", choices=["accuracy", "acquisition", "search", "chain"], default=None)
    args = parser.parse_args()
    run_started = time.monotonic()
    os.makedirs(args.work, exist_ok=True)

    chain_rows = []
    if args.only in (None, "chain"):
        started = time.monotonic()
        chain_rows = whole_chain(args.driver, args.seed, args.jobs)
        timed("whole chain", started)
    chain_failed = sum(row[-1] != "pass" for row in chain_rows)
    if args.only == "chain":
        report = "\n".join(chain_lines(chain_rows, args.seed, CHAIN_SETTLE_FRAMES))
        print(report)
        with open(os.path.join(args.work, "report.txt"), "w") as handle:
            handle.write(report + "\n")
        print("targets: %d of %d failed" % (chain_failed, len(chain_rows)))
        return 1 if chain_failed else 0

    acquisition_rows = []
    if args.only in (None, "search"):
        started = time.monotonic()
        acquisition_rows.append(search_sweep(args.driver, args.seed))
        for form in SEARCH_QAM:
            acquisition_rows.append(search_sweep(args.driver, args.seed, form))
        timed("search sweep", started)
    if args.only in (None, "acquisition", "search"):
        started = time.monotonic()
        acquisition_rows += seeded_acquisition(args.driver)
        timed("seeded acquisition", started)
    if args.only in (None, "acquisition"):
        started = time.monotonic()
        acquisition_rows += acquisition(args.driver, args.seed, args.jobs)
        timed("acquisition sweep", started)
    acquisition_failed = sum(row[-1] != "pass" for row in acquisition_rows)
    acquisition_lines = []
    if acquisition_rows:
        header = ("Acquisition case", "Figures", "Result")
        widths = [max(len(str(row[k])) for row in acquisition_rows + [header]) for k in range(3)]
        acquisition_lines.append("Frequency search and acquisition from reset, LANES = 128, QPSK at %.0f dB, "
                                 "lock by %d symbols (3/4 of 2^20), seeds from %d" % (ACQ_SNR_DB, LOCK_MARGIN_SYMBOLS, args.seed))
        for row in [header] + acquisition_rows:
            acquisition_lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    if args.only in ("acquisition", "search"):
        report = "\n".join(acquisition_lines)
        print(report)
        with open(os.path.join(args.work, "report.txt"), "w") as handle:
            handle.write(report + "\n")
        print("targets: %d of %d failed" % (acquisition_failed, len(acquisition_rows)))
        return 1 if acquisition_failed else 0

    rows = []
    failed = 0
    for case in CASES:
        started = time.monotonic()
        try:
            theory, model, floating, points = accuracy(args.driver, case, args.symbols, args.seed,
                                                       args.work, args.jobs)
        except RuntimeError as error:
            print(error, file=sys.stderr)
            theory, model, floating, points = fd_float.required_snr(case["format"], TARGET_BER), None, None, []
        for snr, (ber_model, ber_float) in points:
            print("  %s at %.2f dB: C model %.3e, float %.3e, theory %.3e" %
                  (case["name"], snr, ber_model, ber_float, fd_float.theory_ber(case["format"], snr)))
        timed("accuracy, " + case["name"], started)
        ok = model is not None and floating is not None
        ok = ok and model - theory <= THEORY_MARGIN_DB and abs(model - floating) <= FLOAT_MARGIN_DB
        failed += not ok
        settings = "S %d, M %d, N %d, %d ML, %s" % (case["spacing"], case["avg_m"], case["window_n"],
                                                  case["ml_stages"], "triangular" if case["triangular"] else "rectangular")
        rows.append((case["name"], settings, "%.2f dB" % theory, "%.2f dB" % model if model is not None else "no crossing",
                     "%.2f dB" % floating if floating is not None else "no crossing",
                     "%+.2f / %+.2f dB" % (model - theory, model - floating)
                     if model is not None and floating is not None else "-", "pass" if ok else "FAIL"))

    # Slips at 1 dB above the 64QAM threshold of the theory
    case = CASES[0]
    snr = fd_float.required_snr(case["format"], TARGET_BER) + 1.0
    started = time.monotonic()
    try:
        fields = run_model(args.driver, case, snr, args.slip_symbols, args.seed + 100)
        ok = int(fields["runs_over_pilot"]) == 0 and int(fields["longest_run"]) <= case["spacing"]
        detail = ("%s slips (corrections with a pilot turn of an eighth or more), %s corrections of "
                  "fold crossings of the symbol path, %s quarter-turn runs, longest %s symbols, "
                  "%s past a pilot") % (
            fields.get("slips", "?"), fields.get("fold_crossings", "?"), fields["runs"], fields["longest_run"],
            fields["runs_over_pilot"])
    except RuntimeError as error:
        print(error, file=sys.stderr)
        ok = False
        detail = "did not run"
    failed += not ok
    timed("slips", started)
    rows.append(("Slips, DP-64QAM at %.2f dB, 2^%d symbols" % (snr, int(np.log2(args.slip_symbols))),
                 "as above", "", "", "", detail, "pass" if ok else "FAIL"))

    # Differential-coding factor in blind mode. The interval is the 95% one of the ratio of two
    # counts, taken as independent, which overstates it because both count the same symbols.
    snr = fd_float.required_snr(case["format"], TARGET_BER) + BLIND_SNR_OFFSET_DB
    started = time.monotonic()
    try:
        fields = run_model(args.driver, case, snr, args.symbols, args.seed + 200, blind=1)
        errors = int(fields["errors"])
        plain_errors = int(fields["plain_errors"])
        if errors == 0 or plain_errors == 0:
            raise RuntimeError("no bit errors at %.2f dB" % snr)
        factor = float(fields["ber"]) / float(fields["ber_plain"])
        spread = 1.96 * np.sqrt(1.0 / errors + 1.0 / plain_errors)
        ok = abs(factor - BLIND_FACTOR) <= BLIND_TOLERANCE * BLIND_FACTOR and spread <= BLIND_CONFIDENCE
        detail = "factor %.3f (target %.2f +- %d%%), %.3e over %.3e, +- %.1f%%, %s slips" % (
            factor, BLIND_FACTOR, round(100 * BLIND_TOLERANCE), float(fields["ber"]),
            float(fields["ber_plain"]), 100 * spread, fields.get("slips", "?"))
    except RuntimeError as error:
        print(error, file=sys.stderr)
        ok = False
        detail = "did not run"
    failed += not ok
    timed("blind mode", started)
    rows.append(("Blind mode, DP-64QAM at %.2f dB, %d symbols" % (snr, args.symbols), "as above", "", "",
                 "", detail, "pass" if ok else "FAIL"))

    header = ("Case", "Settings (B = 16)", "Theory", "C model", "Float model", "C - theory / C - float", "Result")
    widths = [max(len(str(row[k])) for row in rows + [header]) for k in range(len(header))]
    lines = ["Required Es/N0 at BER %.0e, LANES = 128, %d symbols per point, seed %d" %
             (TARGET_BER, args.symbols, args.seed)]
    for row in [header] + rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    report = "\n".join(lines + [""] + chain_lines(chain_rows, args.seed, CHAIN_SETTLE_FRAMES) + [""] +
                       acquisition_lines)
    print(report)
    with open(os.path.join(args.work, "report.txt"), "w") as handle:
        handle.write(report + "\n")
    failed += acquisition_failed + chain_failed
    timed("whole run", run_started)
    print("targets: %d of %d failed" % (failed, len(rows) + len(chain_rows) + len(acquisition_rows)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
