#!/usr/bin/env python3
"""Self-check of the channel generator and the exhaustive search."""

import os
import sys
import tempfile

import numpy as np

from nks_gen import Build, MlSearch, labels, noise_variance, qr_nonnegative, quantize_context, rayleigh, to_real
from nks_gen.case_file import read_case, write_case
from nks_gen.channel import random_symbols, to_real_vector
from nks_gen.labels import vector_bits

NR_LABELS = {
    1: "1 0",
    2: "11 10 00 01",
    3: "111 110 100 101 001 000 010 011",
    4: "1111 1110 1100 1101 1001 1000 1010 1011 0011 0010 0000 0001 0101 0100 0110 0111",
}


def main():
    failures = []

    def check(ok, what):
        if not ok:
            failures.append(what)

    for bits, text in NR_LABELS.items():
        check([format(v, f"0{bits}b") for v in labels(bits)] == text.split(), f"labels for m={bits}")

    rng = np.random.default_rng(7)
    channel = rayleigh(rng, 4, 3)
    symbols = rng.choice([-3, -1, 1, 3], size=3) + 1j * rng.choice([-3, -1, 1, 3], size=3)
    real = to_real(channel) @ to_real_vector(symbols)
    check(np.allclose(real, to_real_vector(channel @ symbols)), "real-valued decomposition")

    q, r = qr_nonnegative(to_real(channel))
    check(np.allclose(q @ r, to_real(channel)) and np.all(np.diag(r) >= 0) and np.allclose(r, np.triu(r)),
          "QR with a non-negative diagonal")

    # the paper's 4x4 16-QAM setup, Es = 10 and 4 bits a symbol
    check(np.isclose(noise_variance(10.0, [2] * 4, 4), 0.5 * 4 * 10 / 4 * 0.1), "noise variance")

    for mods in ([2, 2, 2, 2], [4, 4], [1, 3]):
        search = MlSearch(mods)
        layers = len(mods)
        channel = to_real(rayleigh(rng, layers, layers))
        q, r = qr_nonnegative(channel)
        sigma2 = noise_variance(35.0, mods, layers)
        sent = random_symbols(rng, mods, 40)
        z = (sent @ channel.T + rng.standard_normal((40, 2 * layers)) * np.sqrt(sigma2)) @ q
        found, _ = search.detect(r, z)
        check(np.array_equal(found, sent), f"ML search at high SNR for {mods}")
        llr = search.llr(r, z, sigma2)
        check(np.array_equal((llr < 0).astype(np.int8), vector_bits(found, mods)), f"LLR signs for {mods}")

        build = Build.by_name("large" if layers > 2 else "small")
        context = quantize_context(build, 9, mods, 2, 1, r, z, sent, sigma2)
        check(0 < context.nvr <= 65535 and 0 <= context.shift <= 63, "nvr and shift in range")
        check(np.abs(context.r).max() <= 32767, "R fits 16 bits")
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "one.case")
            write_case(path, build, [context])
            _, contexts = read_case(path)
            check(np.array_equal(contexts[0].r, context.r) and contexts[0].nvr == context.nvr
                  and [v.z for v in contexts[0].vectors] == [v.z for v in context.vectors], "case file round trip")

    for failure in failures:
        print(f"FAIL: {failure}")
    print(f"generator check: {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
