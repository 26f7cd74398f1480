# =============================================================================
# stimulus.py : random pixel clusters, ToT and trigger times
# =============================================================================

import numpy as np

import params

# -----------------------------------------------------------------------------
# Cluster shapes
# -----------------------------------------------------------------------------
# Width in pixel columns, height in pixel rows, probability. The mix gives a
# mean of exactly 4 pixels per cluster.
CLUSTER_SHAPES = (
    ("2x2", 2, 2, 0.500),
    ("1x4", 1, 4, 0.250),
    ("2x3", 2, 3, 0.125),
    ("1x2", 1, 2, 0.125),
)

MEAN_CLUSTER = sum(w * h * p for _, w, h, p in CLUSTER_SHAPES)

# -----------------------------------------------------------------------------
# ToT
# -----------------------------------------------------------------------------
# Pulse length in edges. Unsaturated lengths 1..14 follow k * exp(-k / 4),
# and a saturated pulse lasts 15..20 edges.
TOT_SAT_FRACTION = 0.05
_TOT_LEN = np.arange(1, params.TOT_SAT)
_TOT_WEIGHT = _TOT_LEN * np.exp(-_TOT_LEN / 4.0)
_TOT_PROB = _TOT_WEIGHT / _TOT_WEIGHT.sum()


def draw_lengths(rng, count):
    lengths = rng.choice(_TOT_LEN, size=count, p=_TOT_PROB)
    saturated = rng.random(count) < TOT_SAT_FRACTION
    lengths[saturated] = rng.integers(params.TOT_SAT, params.TOT_SAT + 6, saturated.sum())
    return lengths


# -----------------------------------------------------------------------------
# Clusters
# -----------------------------------------------------------------------------
def cluster_rate(geometry, scale=1.0):
    """Clusters per crossing on the whole matrix at scale x 3 GHz/cm2."""
    return scale * params.HITS_PER_PIXEL * geometry.pixels / MEAN_CLUSTER


def draw_clusters(rng, geometry, first, last, scale=1.0, quiet=()):
    """Pulses (n, col, row, len) of Poisson clusters in crossings first..last.

    A cluster lies wholly inside the matrix at a uniform random offset. No
    cluster starts in a quiet interval (lo, hi), both ends included.
    """
    crossings = np.arange(first, last + 1)
    counts = rng.poisson(cluster_rate(geometry, scale), crossings.size)
    for lo, hi in quiet:
        counts[(crossings >= lo) & (crossings <= hi)] = 0
    starts = np.repeat(crossings, counts)

    shape_prob = np.array([p for *_, p in CLUSTER_SHAPES])
    shape_index = rng.choice(len(CLUSTER_SHAPES), size=starts.size, p=shape_prob)

    pulses = []
    for index, (_, width, height, _) in enumerate(CLUSTER_SHAPES):
        n = starts[shape_index == index]
        col0 = rng.integers(0, geometry.cols - width + 1, n.size)
        row0 = rng.integers(0, geometry.rows - height + 1, n.size)
        for dc in range(width):
            for dr in range(height):
                lengths = draw_lengths(rng, n.size)
                pulses.extend(zip(n.tolist(), (col0 + dc).tolist(), (row0 + dr).tolist(),
                                  lengths.tolist()))
    pulses.sort()
    return pulses


# -----------------------------------------------------------------------------
# Fine time
# -----------------------------------------------------------------------------
# The bins come from a generator of their own, seeded from the case seed and
# this second word, so that adding them leaves every other draw of a case
# as it was.
FT_SEED_WORD = 0xF7


def ft_rng(seed):
    return np.random.default_rng((seed, FT_SEED_WORD))


def draw_bins(rng, count, ft_bits):
    return [int(b) for b in rng.integers(0, 1 << ft_bits, count)]


def gray(value):
    return value ^ (value >> 1)


def injection_bin(col, row, ft_bits):
    return (3 * row + col) % (1 << ft_bits)


# -----------------------------------------------------------------------------
# Triggers
# -----------------------------------------------------------------------------
def draw_trigger_crossings(rng, first, last, rate=params.TRIGGER_RATE):
    """Poisson trigger crossings, at most one per crossing."""
    crossings = np.arange(first, last + 1)
    return [int(x) for x in crossings[rng.random(crossings.size) < rate]]
