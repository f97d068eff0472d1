"""Text case format read by the top-level testbench.

    build large|small
    context TAG LAYERS K PRUNE MOD0 MOD1 MOD2 MOD3 NVR CLIP SHIFT ALPHA1..ALPHA8 r ENTRIES
    meta scale SCALE sigma2 SIGMA2 gain GAIN
    vector TAG LAST z Z0..Z7 s S0..S7

R entries are the build's upper triangle in row-major order.  Lines that
start with # are comments.  Vectors follow their context.
"""

import numpy as np

from .quantize import Build, Context, Vector


def _triangle(r, levels):
    return [int(r[row, col]) for row in range(levels) for col in range(row, levels)]


def write_case(path, build, contexts, comment=None):
    with open(path, "w") as out:
        if comment:
            for line in comment.splitlines():
                out.write(f"# {line}\n")
        out.write(f"build {build.name}\n")
        for context in contexts:
            header = [context.tag, context.layers, context.k, context.prune, *context.mods,
                      context.nvr, context.clip, context.shift, *context.alpha]
            entries = _triangle(context.r, build.levels)
            out.write("context " + " ".join(map(str, header)) + " r " + " ".join(map(str, entries)) + "\n")
            out.write(f"meta scale {context.scale:.9g} sigma2 {context.sigma2:.9g} gain {context.llr_gain:.9g}\n")
            for vector in context.vectors:
                out.write(f"vector {vector.tag} {int(vector.last)} z " + " ".join(map(str, vector.z))
                          + " s " + " ".join(map(str, vector.sent)) + "\n")


def read_case(path):
    build = None
    contexts = []
    with open(path) as source:
        for line in source:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            kind = words[0]
            if kind == "build":
                build = Build.by_name(words[1])
            elif kind == "context":
                head = [int(w) for w in words[1:20]]
                assert words[20] == "r"
                entries = [int(w) for w in words[21:]]
                r = np.zeros((build.levels, build.levels), dtype=np.int64)
                position = 0
                for row in range(build.levels):
                    for col in range(row, build.levels):
                        r[row, col] = entries[position]
                        position += 1
                contexts.append(Context(tag=head[0], layers=head[1], k=head[2], prune=head[3],
                                        mods=head[4:8], nvr=head[8], clip=head[9], shift=head[10],
                                        alpha=head[11:19], r=r))
            elif kind == "meta":
                contexts[-1].scale = float(words[2])
                contexts[-1].sigma2 = float(words[4])
                contexts[-1].llr_gain = float(words[6])
            elif kind == "vector":
                assert words[3] == "z" and words[12] == "s"
                contexts[-1].vectors.append(Vector(tag=int(words[1]), last=words[2] == "1",
                                                   z=[int(w) for w in words[4:12]],
                                                   sent=[int(w) for w in words[13:21]]))
            else:
                raise ValueError(f"{path}: unknown line kind {kind}")
    return build, contexts
