#!/usr/bin/env python3
"""Write Rayleigh channel cases for the top-level testbench."""

import argparse
import sys

import numpy as np

from nks_gen import Build, quantize_context, rayleigh, to_real, qr_nonnegative, noise_variance
from nks_gen.channel import random_symbols
from nks_gen.case_file import write_case
from nks_gen.quantize import FIRST_ALPHA_SET


def parse_mods(text):
    return [int(m) for m in text.split(",")]


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", choices=("large", "small"), default="large")
    parser.add_argument("--mods", action="append", required=True,
                        help="bits per real dimension per layer, e.g. 2,2,3; repeat to cycle sets")
    parser.add_argument("--receive", type=int, default=0, help="receive antennas, default the layer count")
    parser.add_argument("--k", type=int, action="append", required=True, help="repeat to cycle values")
    parser.add_argument("--prune", type=int, action="append", default=None, help="repeat to cycle values")
    parser.add_argument("--alpha", default=None, help="eight header alphas, 64 is 1.0")
    parser.add_argument("--snr", type=float, required=True, help="SNR per bit in dB")
    parser.add_argument("--contexts", type=int, default=8)
    parser.add_argument("--vectors", type=int, default=12, help="vectors per context")
    parser.add_argument("--fill", type=float, default=0.9, help="largest |z| or |R| as a fraction of full scale")
    parser.add_argument("--llr-target", type=float, default=32.0)
    parser.add_argument("--clip", type=int, default=127)
    parser.add_argument("--first-tag", type=int, default=0)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    build = Build.by_name(args.build)
    rng = np.random.default_rng(args.seed)
    prunes = args.prune or [0]
    alpha = [int(a) for a in args.alpha.split(",")] if args.alpha else list(FIRST_ALPHA_SET)
    contexts = []
    for index in range(args.contexts):
        mods = parse_mods(args.mods[index % len(args.mods)])
        if not 1 <= len(mods) <= build.layers:
            parser.error(f"{len(mods)} layers do not fit the {build.name} build")
        receive = args.receive or len(mods)
        channel = to_real(rayleigh(rng, receive, len(mods)))
        q, r = qr_nonnegative(channel)
        sigma2 = noise_variance(args.snr, mods, receive)
        sent = random_symbols(rng, mods, args.vectors)
        noise = rng.standard_normal((args.vectors, 2 * receive)) * np.sqrt(sigma2)
        received = sent @ channel.T + noise
        z = received @ q
        contexts.append(quantize_context(build, args.first_tag + index, mods,
                                         args.k[index % len(args.k)], prunes[index % len(prunes)],
                                         r, z, sent, sigma2, alpha=alpha, fill=args.fill,
                                         llr_target=args.llr_target, clip=args.clip))
    write_case(args.out, build, contexts, comment=" ".join(sys.argv[1:] if argv is None else argv))
    return 0


if __name__ == "__main__":
    sys.exit(main())
