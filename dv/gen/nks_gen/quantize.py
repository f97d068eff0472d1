from dataclasses import dataclass, field

import numpy as np

ENTRY_MAX = 32767
NVR_MAX = 65535
SHIFT_MAX = 63
FIRST_ALPHA_SET = (102, 96, 90, 83, 77, 70, 64, 64)


@dataclass(frozen=True)
class Build:
    name: str
    layers: int
    k_max: int

    @property
    def levels(self):
        return 2 * self.layers

    @staticmethod
    def by_name(name):
        return {"large": Build("large", 4, 16), "small": Build("small", 2, 8)}[name]


@dataclass
class Vector:
    tag: int
    last: bool
    z: list
    sent: list


@dataclass
class Context:
    tag: int
    layers: int
    k: int
    prune: int
    mods: list
    nvr: int
    clip: int
    shift: int
    alpha: list
    r: np.ndarray
    scale: float = 0.0
    sigma2: float = 0.0
    llr_gain: float = 0.0
    vectors: list = field(default_factory=list)


def llr_scaling(scale, sigma2, diagonal, llr_target):
    """Pick nvr and shift so a typical nearest-neighbour LLR lands near llr_target.

    A metric unit is 64 squared R LSBs, 64/scale^2 in channel units, and the true
    max-log LLR is the distance difference over 2 sigma^2.  The gain puts the
    LLR of a neighbour at distance 2 R_jj, with R_jj the median active
    diagonal, at llr_target.
    """
    typical = 2.0 * float(np.median(diagonal)) ** 2 / sigma2
    gain = llr_target / max(typical, 1e-12)
    ratio = gain * 32.0 / (scale * scale * sigma2)
    shift = 0
    while shift < SHIFT_MAX and ratio * 2.0 ** (shift + 1) <= NVR_MAX:
        shift += 1
    nvr = int(min(NVR_MAX, max(1, round(ratio * 2.0 ** shift))))
    effective = nvr / 2.0 ** shift * scale * scale * sigma2 / 32.0
    return nvr, shift, effective


def quantize_context(build, tag, mods, k, prune, r, z, sent, sigma2,
                     alpha=FIRST_ALPHA_SET, fill=0.9, llr_target=32.0, clip=127):
    """Scale R and every z of one context by one factor into 16-bit entries.

    r is the active 2n x 2n triangle, z and sent are (vectors, 2n).  Rows and
    columns of inactive layers are left at zero.
    """
    active = 2 * len(mods)
    z = np.atleast_2d(z)
    peak = max(np.abs(r).max(), np.abs(z).max())
    scale = fill * ENTRY_MAX / peak

    r_full = np.zeros((build.levels, build.levels), dtype=np.int64)
    r_full[:active, :active] = np.clip(np.rint(np.triu(r) * scale), -ENTRY_MAX - 1, ENTRY_MAX)
    z_int = np.clip(np.rint(z * scale), -ENTRY_MAX - 1, ENTRY_MAX).astype(np.int64)

    nvr, shift, gain = llr_scaling(scale, sigma2, np.diag(r), llr_target)
    mods_full = list(mods) + [0] * (4 - len(mods))
    context = Context(tag=tag & 0xFF, layers=len(mods), k=k, prune=prune, mods=mods_full,
                      nvr=nvr, clip=clip, shift=shift, alpha=list(alpha), r=r_full,
                      scale=scale, sigma2=sigma2, llr_gain=gain)
    count = z_int.shape[0]
    for index in range(count):
        z_row = [0] * 8
        s_row = [0] * 8
        z_row[:active] = [int(v) for v in z_int[index]]
        s_row[:active] = [int(v) for v in sent[index]]
        context.vectors.append(Vector(tag=context.tag, last=index == count - 1, z=z_row, sent=s_row))
    return context
