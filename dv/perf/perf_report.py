#!/usr/bin/env python3
"""BER curves of the RTL against exhaustive ML and of pruning on against off."""

import argparse
import math
import os
import subprocess
import sys
import time

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "gen"))

from nks_gen import MlSearch, read_case  # noqa: E402
from nks_gen.labels import vector_bits  # noqa: E402

TARGET_BER = 1e-3


def read_dump(path):
    """TUSER of every received beat, by vector index."""
    users = {}
    with open(path) as source:
        for line in source:
            words = line.split()
            if len(words) == 7 and words[0] == "beat":
                users[int(words[1])] = int(words[2], 16)
    return users


def case_arrays(path):
    """Modulations, stacked R, z and sent symbols of a case whose contexts all look alike."""
    build, contexts = read_case(path)
    layers = contexts[0].layers
    mods = list(contexts[0].mods[:layers])
    counts = {len(context.vectors) for context in contexts}
    if len(counts) != 1 or any(list(c.mods[:c.layers]) != mods for c in contexts):
        raise ValueError(f"{path}: contexts differ in shape")
    active = 2 * layers
    r = np.stack([context.r[:active, :active] for context in contexts])
    z = np.array([[vector.z[:active] for vector in context.vectors] for context in contexts])
    sent = np.array([[vector.sent[:active] for vector in context.vectors] for context in contexts])
    return mods, r, z, sent


def hard_bits_from_users(users, mods, count):
    """Hard bits (vectors, bits) from TUSER, in the order of vector_bits."""
    columns = [(8 * layer + bit) for layer, m in enumerate(mods) for bit in range(2 * m)]
    out = np.zeros((count, len(columns)), dtype=np.int8)
    for index in range(count):
        user = users[index]
        out[index] = [(user >> column) & 1 for column in columns]
    return out


def crossing(points):
    """SNR where a BER curve falls through TARGET_BER, interpolated in log BER, or None."""
    points = sorted(points)
    for (snr_low, ber_low), (snr_high, ber_high) in zip(points, points[1:]):
        if ber_low >= TARGET_BER > ber_high and ber_high > 0:
            slope = (math.log10(ber_high) - math.log10(ber_low)) / (snr_high - snr_low)
            return snr_low + (math.log10(TARGET_BER) - math.log10(ber_low)) / slope
    return None


def parse_points(values, width):
    if len(values) % width:
        raise SystemExit(f"--point takes {width} values")
    return [values[index:index + width] for index in range(0, len(values), width)]


def format_snr(value):
    return "not reached" if value is None else f"{value:.2f} dB"


def ber_command(args):
    rows = []
    ml_curve = []
    rtl_curve = []
    for snr, case, dump in parse_points(args.point, 3):
        snr = float(snr)
        mods, r, z, sent = case_arrays(case)
        vectors = sent.shape[0] * sent.shape[1]
        users = read_dump(dump)
        if len(users) != vectors:
            raise SystemExit(f"{dump}: {len(users)} beats for {vectors} vectors")

        start = time.time()
        ml = MlSearch(mods).detect_batch(r, z).reshape(vectors, -1)
        ml_seconds = time.time() - start
        sent_bits = vector_bits(sent.reshape(vectors, -1), mods)
        ml_bits = vector_bits(ml, mods)
        rtl_bits = hard_bits_from_users(users, mods, vectors)

        bits = sent_bits.size
        ml_errors = int(np.sum(ml_bits != sent_bits))
        rtl_errors = int(np.sum(rtl_bits != sent_bits))
        differ = int(np.sum(np.any(rtl_bits != ml_bits, axis=1)))
        rows.append((snr, vectors, bits, ml_errors, rtl_errors, differ, ml_seconds))
        ml_curve.append((snr, ml_errors / bits))
        rtl_curve.append((snr, rtl_errors / bits))

    lines = ["snr_db vectors bits ml_errors ml_ber rtl_errors rtl_ber rtl_decisions_not_ml ml_seconds"]
    for snr, vectors, bits, ml_errors, rtl_errors, differ, seconds in rows:
        lines.append(f"{snr:.1f} {vectors} {bits} {ml_errors} {ml_errors / bits:.3e} {rtl_errors} "
                     f"{rtl_errors / bits:.3e} {differ} {seconds:.1f}")
    ml_snr = crossing(ml_curve)
    rtl_snr = crossing(rtl_curve)
    gap = None if ml_snr is None or rtl_snr is None else rtl_snr - ml_snr
    lines.append(f"ML reaches BER 1e-3 at {format_snr(ml_snr)}")
    lines.append(f"RTL reaches BER 1e-3 at {format_snr(rtl_snr)}")
    if args.sanity:
        ratio, slack = args.sanity
        met = all(rtl_errors <= ratio * ml_errors + slack for _, _, _, ml_errors, rtl_errors, _, _ in rows)
        lines.append(f"sanity: RTL bit errors at most {ratio} times ML's plus {slack:g}: {'met' if met else 'MISSED'}")
        return finish(lines, args.out, met)
    met = gap is not None and gap <= args.gap
    gap_text = "not measured" if gap is None else f"{gap:.2f} dB"
    lines.append(f"gap {gap_text}, requirement at most {args.gap} dB: {'met' if met else 'MISSED'}")
    return finish(lines, args.out, met)


def prune_command(args):
    rows = []
    curves = {"off": [], "on": []}
    totals = {}
    for snr, case, off_dump, on_dump in parse_points(args.point, 4):
        snr = float(snr)
        mods, _, _, sent = case_arrays(case)
        vectors = sent.shape[0] * sent.shape[1]
        sent_bits = vector_bits(sent.reshape(vectors, -1), mods)
        rtl = {}
        for setting, dump in (("off", off_dump), ("on", on_dump)):
            users = read_dump(dump)
            if len(users) != vectors:
                raise SystemExit(f"{dump}: {len(users)} beats for {vectors} vectors")
            rtl[setting] = int(np.sum(hard_bits_from_users(users, mods, vectors) != sent_bits))
            curves[setting].append((snr, rtl[setting] / sent_bits.size))

        output = subprocess.run([args.tool, "prune", args.build, case], check=True, capture_output=True,
                                text=True).stdout
        model = {}
        for line in output.splitlines():
            fields = dict(word.split("=", 1) for word in line.split())
            model[fields["setting"]] = {key: int(value) for key, value in fields.items() if key != "setting"}
        for setting, values in model.items():
            for key, value in values.items():
                totals[(setting, key)] = totals.get((setting, key), 0) + value
        rows.append((snr, vectors, sent_bits.size, rtl, model))

    lines = ["snr_db vectors bits rtl_errors_off rtl_errors_on model_errors_off model_errors_on "
             "model_errors_nofloor fallback_on fallback_nofloor expansions_off expansions_on"]
    for snr, vectors, bits, rtl, model in rows:
        lines.append(f"{snr:.1f} {vectors} {bits} {rtl['off']} {rtl['on']} {model['off']['bit_errors']} "
                     f"{model['on']['bit_errors']} {model['nofloor']['bit_errors']} {model['on']['fallback']} "
                     f"{model['nofloor']['fallback']} {model['off']['expansions']} {model['on']['expansions']}")
    off_snr = crossing(curves["off"])
    on_snr = crossing(curves["on"])
    loss = None if off_snr is None or on_snr is None else on_snr - off_snr
    vectors = totals[("off", "vectors")]
    reduction = 1.0 - totals[("on", "expansions")] / totals[("off", "expansions")]
    kept = 1.0 - totals[("on", "kept_children")] / totals[("off", "kept_children")]
    agree = all(rtl[setting] == model[setting]["bit_errors"] for _, _, _, rtl, model in rows
                for setting in ("off", "on"))
    lines.append(f"pruning off reaches BER 1e-3 at {format_snr(off_snr)}, pruning on at {format_snr(on_snr)}")
    lines.append(f"expansions reduced by {100 * reduction:.1f} %, children kept reduced by {100 * kept:.1f} %")
    lines.append(f"fallback rate with the floor {100 * totals[('on', 'fallback')] / vectors:.3f} %, "
                 f"without it {100 * totals[('nofloor', 'fallback')] / vectors:.2f} % over {vectors} vectors")
    lines.append(f"model bit errors equal to the RTL's: {'yes' if agree else 'NO'}")
    if args.sanity:
        ratio, slack = args.sanity
        met = agree and reduction > 0.2 and totals[("on", "fallback")] < totals[("nofloor", "fallback")]
        met = met and all(rtl["on"] <= ratio * rtl["off"] + slack for _, _, _, rtl, _ in rows)
        lines.append(f"sanity: pruning on at most {ratio} times the bit errors of off plus {slack:g}, "
                     f"expansions cut by over 20 %, fewer fallbacks with the floor: {'met' if met else 'MISSED'}")
        return finish(lines, args.out, met)
    met = loss is not None and loss <= args.loss and agree
    loss_text = "not measured" if loss is None else f"{loss:.2f} dB"
    lines.append(f"loss {loss_text}, requirement at most {args.loss} dB: {'met' if met else 'MISSED'}")
    return finish(lines, args.out, met)


def run_tool(tool, mode, build, case):
    """Settings printed by perf_model, as {setting: {key: int}}."""
    output = subprocess.run([tool, mode, build, case], check=True, capture_output=True, text=True).stdout
    model = {}
    for line in output.splitlines():
        fields = dict(word.split("=", 1) for word in line.split())
        model[fields["setting"]] = {key: int(value) for key, value in fields.items() if key != "setting"}
    if not model:
        raise SystemExit(f"{tool} {mode} printed no settings for {case}")
    return model


def floors_command(args):
    points = []
    for snr, case in parse_points(args.point, 2):
        points.append((float(snr), run_tool(args.tool, "floors", args.build, case)))
    settings = list(points[0][1])
    if "off" not in settings or any(list(model) != settings for _, model in points):
        raise SystemExit("floors: settings differ between points or pruning off is missing")

    def crossing_of(setting):
        return crossing([(snr, model[setting]["bit_errors"] / model[setting]["bits"]) for snr, model in points])

    def total(setting, key):
        return sum(model[setting][key] for _, model in points)

    off_snr = crossing_of("off")
    if off_snr is None:
        raise SystemExit("floors: pruning off does not reach BER 1e-3 within the points")
    rows = []
    for setting in settings[1:]:
        snr = crossing_of(setting)
        loss = None if snr is None else snr - off_snr
        reduction = 1.0 - total(setting, "expansions") / total("off", "expansions")
        fallback = total(setting, "fallback") / total(setting, "vectors")
        rows.append((setting, snr, loss, reduction, fallback))

    lines = [f"pruning off reaches BER 1e-3 at {off_snr:.2f} dB over {total('off', 'vectors')} vectors",
             "setting snr_db loss_db expansion_reduction_percent fallback_percent"]
    for setting, snr, loss, reduction, fallback in rows:
        snr_text = "-" if snr is None else f"{snr:.2f}"
        loss_text = "-" if loss is None else f"{loss:.2f}"
        lines.append(f"{setting} {snr_text} {loss_text} {100 * reduction:.1f} {100 * fallback:.2f}")
    eligible = [row for row in rows if row[0].startswith(args.alpha_set + "-") and row[2] is not None
                and row[2] <= args.loss]
    if not eligible:
        best = min((row for row in rows if row[0].startswith(args.alpha_set + "-") and row[2] is not None),
                   key=lambda row: row[2], default=None)
        best_text = "none measured" if best is None else f"{best[0]} at {best[2]:.2f} dB"
        lines.append(f"choice: no floor keeps the {args.alpha_set} set within {args.loss} dB, best {best_text}")
        return finish(lines, args.out, False)
    choice = max(eligible, key=lambda row: row[3])
    lines.append(f"choice: {choice[0]}, loss {choice[2]:.2f} dB, expansions reduced by {100 * choice[3]:.1f} %")
    return finish(lines, args.out, True)


def finish(lines, path, met):
    text = "\n".join(lines) + "\n"
    sys.stdout.write(text)
    if path:
        with open(path, "w") as out:
            out.write(text)
    return 0 if met else 1


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    ber = commands.add_parser("ber", help="RTL against exhaustive ML")
    ber.add_argument("--point", nargs=3, action="extend", default=[], metavar=("SNR", "CASE", "DUMP"))
    ber.add_argument("--gap", type=float, default=0.3, help="largest gap at BER 1e-3 in dB")
    ber.add_argument("--sanity", nargs=2, type=float, metavar=("RATIO", "SLACK"),
                     help="check RTL bit errors against RATIO times ML's plus SLACK instead of the gap")
    ber.add_argument("--out")

    prune = commands.add_parser("prune", help="pruning on against off")
    prune.add_argument("--point", nargs=4, action="extend", default=[],
                       metavar=("SNR", "CASE", "OFF_DUMP", "ON_DUMP"))
    prune.add_argument("--tool", required=True, help="perf_model program")
    prune.add_argument("--build", default="large")
    prune.add_argument("--loss", type=float, default=0.1, help="largest loss at BER 1e-3 in dB")
    prune.add_argument("--sanity", nargs=2, type=float, metavar=("RATIO", "SLACK"),
                       help="check bit errors with pruning against RATIO times without plus SLACK instead of the loss")
    prune.add_argument("--out")

    floors = commands.add_parser("floors", help="threshold floors of the model against pruning off")
    floors.add_argument("--point", nargs=2, action="extend", default=[], metavar=("SNR", "CASE"))
    floors.add_argument("--tool", required=True, help="perf_model program")
    floors.add_argument("--build", default="large")
    floors.add_argument("--loss", type=float, default=0.1, help="largest loss at BER 1e-3 in dB")
    floors.add_argument("--alpha-set", default="first", help="alpha set that must meet the loss")
    floors.add_argument("--out")

    args = parser.parse_args(argv)
    if args.command == "ber":
        return ber_command(args)
    if args.command == "floors":
        return floors_command(args)
    return prune_command(args)


if __name__ == "__main__":
    sys.exit(main())
