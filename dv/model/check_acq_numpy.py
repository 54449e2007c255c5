#!/usr/bin/env python3
"""Check the model's acquisition surfaces against NumPy's floating-point FFT.

For every case the acquisition self-test wrote, the folded data rows and the
code row are correlated again in floating point. Each case must meet the
limits of the interface specification (Transform, Range and Loss):

* every inverse output ``z`` within 18 bits, and the power of
  ``z - 2^(e + sc - 15) * r / B`` at most 2% of the power of ``z`` per row,
  with the row's exponent ``e = s0 + g``;
* the cells equal to ``floor(|z|^2 * 2^(22 - 2 e))`` summed over the blocks,
  computed here again from ``z``;
* the peak-to-mean ratio ``peak * cells / T`` within 0.5 dB of the same ratio
  from the double-precision cells ``sum |r|^2``;
* the model's peak on the floating-point peak cell, or on a cell whose
  floating-point value lies within the rounding noise that the 2% limit
  allows (four standard deviations) of it.
"""

import argparse
import pathlib
import sys

import numpy as np

ROW_ERROR = 0.02  # of the power of z, per row
LOSS_DB = 0.5
RANGE = 1 << 17

# Cases listed as known issues in the README, with the reason there
KNOWN_ISSUES = set()


def load(folder, name):
    meta = (folder / f"{name}.meta").read_text().split()
    bins, dopplers, phases, blocks, coherent, code_exp, violations = (int(v) for v in meta)
    rows_total = dopplers * phases * blocks

    def cpx(suffix):
        raw = np.fromfile(folder / f"{name}.{suffix}", dtype="<i8").reshape(-1, bins, 2)
        return raw[..., 0], raw[..., 1]

    code = cpx("code")
    rows = cpx("rows")
    z = cpx("z")
    exps = np.fromfile(folder / f"{name}.exp", dtype="<i8")
    cells = np.fromfile(folder / f"{name}.cells", dtype="<u8").reshape(dopplers * phases, bins)
    if rows[0].shape[0] != rows_total or z[0].shape[0] != rows_total or exps.size != rows_total:
        raise ValueError(f"{name}: rows, z or exponents do not match {dopplers} x {phases} x {blocks}")
    return bins, blocks, code_exp, violations, code, rows, z, exps, cells


def check(folder, name):
    bins, blocks, code_exp, violations, code, rows, z, exps, cells = load(folder, name)
    problems = []

    # Double-precision correlation r[k] = sum(n) b[n + k] c[n]
    data = rows[0] + 1j * rows[1]
    spectrum = np.conj(np.fft.fft(code[0] + 1j * code[1]))
    spectrum[..., 0] = 0  # the product's DC bin is dropped, so r is less its mean
    r = np.fft.ifft(np.fft.fft(data, axis=1) * spectrum, axis=1)

    # Range and row error
    z_re, z_im = z
    largest = int(max(np.abs(z_re).max(), np.abs(z_im).max()))
    if violations or largest >= RANGE:
        problems.append(f"{violations} values outside 18 bits, largest z {largest}")
    zc = z_re + 1j * z_im
    ideal = r * (2.0 ** (exps[:, None] + code_exp - 15) / bins)
    power = np.sum(np.abs(zc) ** 2, axis=1)
    error = np.sum(np.abs(zc - ideal) ** 2, axis=1) / np.where(power > 0, power, 1)
    worst_row = float(error.max())
    if worst_row > ROW_ERROR:
        problems.append(f"row error {100 * worst_row:.2f}% over {100 * ROW_ERROR:.0f}%")

    # Cells from z by the power rule, in integers
    squares = z_re.astype(object) ** 2 + z_im.astype(object) ** 2
    shifts = 22 - 2 * exps
    q = np.array([[v << int(s) if s >= 0 else v >> int(-s) for v in row] for row, s in zip(squares, shifts)],
                 dtype=object)
    want = q.reshape(-1, blocks, bins).sum(axis=1)
    mismatched = int(np.count_nonzero(want != cells.astype(object)))
    if mismatched:
        problems.append(f"{mismatched} cells differ from the power of z")

    # Peak-to-mean ratio and peak
    exact = (np.abs(r) ** 2).reshape(-1, blocks, bins).sum(axis=1)
    model = cells.astype(np.float64)
    ratio_model = model.max() * model.size / model.sum() if model.sum() > 0 else 0.0
    ratio_exact = exact.max() * exact.size / exact.sum() if exact.sum() > 0 else 0.0
    loss = 10 * np.log10(ratio_exact / ratio_model) if ratio_model > 0 and ratio_exact > 0 else 0.0
    if abs(loss) > LOSS_DB:
        problems.append(f"loss {loss:.3f} dB over {LOSS_DB} dB")
    model_peak = np.unravel_index(int(model.argmax()), model.shape)
    exact_peak = np.unravel_index(int(exact.argmax()), exact.shape)
    if model_peak != exact_peak and exact.max() > 0:
        mean = exact.mean()
        margin = 4 * np.sqrt(2 * ROW_ERROR * exact.max() * mean)
        if exact[model_peak] < exact.max() - margin:
            problems.append(f"peak at {tuple(map(int, model_peak))}, double precision at {tuple(map(int, exact_peak))}")

    summary = (f"B {bins}, {model.shape[0]} rows of {blocks} blocks, peak {tuple(map(int, model_peak))}, "
               f"peak-to-mean {ratio_model:.1f} against {ratio_exact:.1f}, loss {loss:.3f} dB, "
               f"worst row error {100 * worst_row:.2f}%, exponents {int(exps.min())} to {int(exps.max())}, "
               f"code {code_exp}")
    return problems, summary


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    args = parser.parse_args()

    names = sorted(p.stem for p in args.folder.glob("*.meta"))
    passed = failed = known = 0
    if not names:
        print(f"no surfaces in {args.folder}")
        failed += 1
    for name in names:
        problems, summary = check(args.folder, name)
        if not problems:
            verdict = "PASS"
            passed += 1
        elif name in KNOWN_ISSUES:
            verdict = "KNOWN"
            known += 1
        else:
            verdict = "FAIL"
            failed += 1
        print(f"{verdict} {name}: {summary}" + "".join(f"; {p}" for p in problems))
    print(f"{known} known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
