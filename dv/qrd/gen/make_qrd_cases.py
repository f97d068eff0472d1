#!/usr/bin/env python3
"""Write channel cases for the preprocessing engine's testbenches."""

import argparse
import os
import shlex
import sys

import numpy as np

BUILDS = {"large": (4, 8), "small": (2, 4)}
FIRST_ALPHA_SET = 0x4040464D535A6066
FORMAT_LINE = "nks_qrd-cases 1"


def parse_mods(text):
    mods = [int(value) for value in text.split(",")]
    if not mods or any(mod < 1 or mod > 4 for mod in mods):
        raise argparse.ArgumentTypeError(f"bad modulation list {text}")
    return mods


def options(argv):
    parser = argparse.ArgumentParser(description=__doc__, prog="make_qrd_cases.py")
    parser.add_argument("--build", choices=sorted(BUILDS), default="large")
    parser.add_argument("--antennas", type=int, required=True)
    parser.add_argument("--layers", type=int, required=True)
    parser.add_argument("--mods", type=parse_mods, action="append", required=True,
                        help="bits per real dimension per layer, e.g. 2,2,3,4; repeat to cycle sets")
    parser.add_argument("--channel", choices=("rayleigh", "correlated", "spread"), default="rayleigh")
    parser.add_argument("--rho", type=float, default=0.7, help="exponential correlation at both ends")
    parser.add_argument("--spread-db", type=float, default=40.0, help="power of the first layer over the last")
    parser.add_argument("--snr", type=float, action="append", required=True, help="Es/N0 per layer in dB; repeat")
    parser.add_argument("--contexts", type=int, default=4, help="contexts per SNR")
    parser.add_argument("--vectors", type=int, default=12, help="vectors per context")
    parser.add_argument("--mmse", type=int, choices=(0, 1), default=1)
    parser.add_argument("--sort", type=int, choices=(0, 1), default=1)
    parser.add_argument("--k", type=int, default=0, help="detector K, default the build's K max")
    parser.add_argument("--prune", type=int, default=0)
    parser.add_argument("--clip", type=int, default=127)
    parser.add_argument("--alphas", type=lambda text: int(text, 0), default=FIRST_ALPHA_SET)
    parser.add_argument("--fill", type=float, default=0.5, help="largest |H| or |y| part as a fraction of 2^15")
    parser.add_argument("--first-tag", type=int, default=0)
    parser.add_argument("--seed", type=int, required=True)
    args = parser.parse_args(argv)
    layers_max, antennas_max = BUILDS[args.build]
    if not 1 <= args.layers <= layers_max or not 1 <= args.antennas <= antennas_max:
        parser.error("layers or antennas outside the build")
    if any(len(mods) != args.layers for mods in args.mods):
        parser.error("every --mods needs one value per layer")
    if not args.mmse and args.antennas < args.layers:
        parser.error("zero forcing needs at least as many antennas as layers")
    if not 0 < args.fill <= 1:
        parser.error("--fill must be in (0, 1]")
    return args


def exponential(size, rho):
    index = np.arange(size)
    return rho ** np.abs(index[:, None] - index[None, :])


def matrix_sqrt(matrix):
    values, vectors = np.linalg.eigh(matrix)
    return vectors @ np.diag(np.sqrt(np.maximum(values, 0))) @ vectors.conj().T


def channel(rng, args):
    shape = (args.antennas, args.layers)
    g = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)
    if args.channel == "correlated":
        g = matrix_sqrt(exponential(args.antennas, args.rho)) @ g @ matrix_sqrt(exponential(args.layers, args.rho))
    elif args.channel == "spread" and args.layers > 1:
        loss_db = args.spread_db * np.arange(args.layers) / (args.layers - 1)
        g = g * 10 ** (-loss_db / 20)
    return g


def symbols(rng, mods, count):
    """Odd-integer symbols [vector][layer][re, im] and their unit-power values."""
    layers = len(mods)
    points = np.array([2 ** mod for mod in mods])
    index = rng.integers(0, points[None, :, None], size=(count, layers, 2))
    odd = 2 * index - (points[None, :, None] - 1)
    scale = np.array([1 / np.sqrt(2 * (4 ** mod - 1) / 3) for mod in mods])
    x = (odd[:, :, 0] + 1j * odd[:, :, 1]) * scale[None, :]
    return odd, x


def quantize(values, scale):
    parts = np.stack([values.real, values.imag], axis=-1) * scale
    return np.clip(np.rint(parts), -32768, 32767).astype(np.int64)


def context_lines(rng, args, tag, mods, snr_db):
    h = channel(rng, args)
    n0 = 10 ** (-snr_db / 10)
    odd, x = symbols(rng, mods, args.vectors)
    w_shape = (args.vectors, args.antennas)
    w = np.sqrt(n0 / 2) * (rng.standard_normal(w_shape) + 1j * rng.standard_normal(w_shape))
    y = x @ h.T + w

    # one scale for H and y, so both stay in the same integer units
    peak = max(np.abs(h.real).max(), np.abs(h.imag).max(), np.abs(y.real).max(), np.abs(y.imag).max())
    scale = args.fill * 32767 / peak
    n0_code = min(int(round(n0 * scale * scale * 16)), 2 ** 32 - 1)
    k = args.k or (16 if args.build == "large" else 8)
    padded = list(mods) + [0] * (4 - len(mods))

    fields = [tag, args.layers, args.antennas, k, args.prune, args.clip, args.mmse, args.sort] + padded
    lines = ["context " + " ".join(str(value) for value in fields) + f" {n0_code} 0x{args.alphas:016x} {snr_db:g}"]
    lines.append("h " + " ".join(str(value) for value in quantize(h, scale).reshape(-1)))
    for vector in range(args.vectors):
        y_parts = quantize(y[vector], scale).reshape(-1)
        lines.append("y " + " ".join(str(value) for value in y_parts) + " " +
                     " ".join(str(value) for value in odd[vector].reshape(-1)))
    lines.append("end")
    return lines


def generate(argv, source):
    args = options(argv)
    rng = np.random.default_rng(args.seed)
    lines = [FORMAT_LINE, f"# {source}", f"build {args.build}"]
    tag = args.first_tag
    count = 0
    for snr_db in args.snr:
        for _ in range(args.contexts):
            mods = args.mods[count % len(args.mods)]
            lines.extend(context_lines(rng, args, tag % 256, mods, snr_db))
            tag += 1
            count += 1
    return "\n".join(lines) + "\n"


def read_list(path):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            words = shlex.split(line, comments=True)
            if not words:
                continue
            if len(words) < 2:
                raise ValueError(f"{path}:{number}: a name and options are needed")
            entries.append((words[0], words[1:], number))
    if not entries:
        raise ValueError(f"{path}: no cases")
    return entries


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="case list, one name and its options a line")
    parser.add_argument("--out", required=True, help="folder for NAME.cases")
    parser.add_argument("--only", action="append", help="write only these names")
    args = parser.parse_args(argv)
    try:
        entries = read_list(args.list)
    except (OSError, ValueError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    names = [name for name, _, _ in entries]
    if len(set(names)) != len(names):
        print(f"error: {args.list}: repeated case name", file=sys.stderr)
        return 1
    unknown = set(args.only or []) - set(names)
    if unknown:
        print(f"error: no case named {', '.join(sorted(unknown))}", file=sys.stderr)
        return 1
    os.makedirs(args.out, exist_ok=True)
    for name, words, number in entries:
        if args.only and name not in args.only:
            continue
        source = f"written by dv/qrd/gen/make_qrd_cases.py from {args.list} line {number} ({name})"
        text = generate(words, source)
        with open(os.path.join(args.out, f"{name}.cases"), "w", encoding="utf-8") as handle:
            handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
