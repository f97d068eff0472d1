import numpy as np

from .labels import points, vector_bits

CANDIDATE_LIMIT = 1 << 16


class MlSearch:
    """Exhaustive ML detection and max-log LLRs for one modulation set.

    Sized for up to 2x2 256-QAM and 4x4 16-QAM (65,536 candidates).  R is the
    real upper-triangular matrix of the active rows, row 2l real and 2l+1
    imaginary of layer l, and z the matching rotated vectors.
    """

    def __init__(self, mods):
        self.mods = list(mods)
        axes = []
        for m in self.mods:
            axes += [points(m), points(m)]
        count = int(np.prod([len(a) for a in axes]))
        if count > CANDIDATE_LIMIT:
            raise ValueError(f"{count} candidates is beyond the exhaustive search limit")
        grid = np.meshgrid(*axes, indexing="ij")
        self.candidates = np.stack([g.ravel() for g in grid], axis=1).astype(np.float64)
        self.bits = vector_bits(self.candidates.astype(np.int64), self.mods).astype(bool)

    def distances(self, r, z):
        """Squared distances (vectors, candidates) of every candidate."""
        z = np.atleast_2d(np.asarray(z, dtype=np.float64))
        image = self.candidates @ np.asarray(r, dtype=np.float64).T
        cross = z @ image.T
        return (np.sum(z * z, axis=1)[:, None] - 2.0 * cross
                + np.sum(image * image, axis=1)[None, :])

    def detect_batch(self, r, z, chunk=256):
        """ML symbols (contexts, vectors, 2n) for stacked R (contexts, 2n, 2n) and z (contexts, vectors, 2n).

        Integer R and z give exact distances in float64, so ties go to the lower candidate index.
        """
        r = np.asarray(r, dtype=np.float64)
        z = np.asarray(z, dtype=np.float64)
        contexts, vectors, _ = z.shape
        step = max(1, chunk // max(1, vectors))
        out = np.empty(z.shape, dtype=np.int64)
        for first in range(0, contexts, step):
            part = slice(first, first + step)
            image = np.matmul(self.candidates[None], np.swapaxes(r[part], 1, 2))
            norm = np.sum(image * image, axis=2)
            distance = np.matmul(z[part], np.swapaxes(image, 1, 2))
            distance *= -2.0
            distance += norm[:, None, :]
            best = np.argmin(distance, axis=2)
            out[part] = self.candidates[best].astype(np.int64)
        return out

    def detect(self, r, z):
        """ML symbols (vectors, 2n) and their squared distances."""
        distance = self.distances(r, z)
        best = np.argmin(distance, axis=1)
        metric = np.maximum(distance[np.arange(len(best)), best], 0.0)
        return self.candidates[best].astype(np.int64), metric

    def llr(self, r, z, sigma2):
        """Max-log LLRs (vectors, bits), positive favouring bit 0."""
        distance = self.distances(r, z)
        out = np.empty((distance.shape[0], self.bits.shape[1]))
        for bit in range(self.bits.shape[1]):
            ones = self.bits[:, bit]
            out[:, bit] = (distance[:, ones].min(axis=1) - distance[:, ~ones].min(axis=1)) / (2.0 * sigma2)
        return out

    def hard_bits(self, r, z):
        symbols, _ = self.detect(r, z)
        return vector_bits(symbols, self.mods)
