# =============================================================================
# params.py : geometry, widths and timing of the TRIG build
# =============================================================================

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------
CORE_PIX         = 8
DC_PER_CORE      = 4
ROWS_PER_CORE    = 4
REGION_ENTRIES   = 8
POOL_ENTRIES     = 4

# -----------------------------------------------------------------------------
# Time base
# -----------------------------------------------------------------------------
TS_W             = 9
BCID_W           = 12
BCID_MOD         = 1 << BCID_W
BX_MOD           = 1 << 16
TOT_SAT          = 15
FT_MAX           = 3
DEC_PIPE         = 8
EDGE_PIPE        = 1    # crossings of the matrix edge registers, inside DEC_PIPE
LATENCY_MIN      = 24
LATENCY_MAX      = 511
WIN_MAX          = 8
EVQ_DEPTH        = 128
EV_CNT_MOD       = 1 << 16
RESET_SYNC_EDGES = 2    # periphery reset synchronizer
BX_RESET_EDGES   = 4    # matrix in reset up to edge b + 4, b its last low edge
INJ_EDGES        = 4

# -----------------------------------------------------------------------------
# Command stream
# -----------------------------------------------------------------------------
NIBBLES          = 4
SYNC_INTERVAL    = 32
BCR_PERIOD       = 3564

# -----------------------------------------------------------------------------
# Link
# -----------------------------------------------------------------------------
LANES            = 4
LANE_W           = 32

# -----------------------------------------------------------------------------
# Stimulus at 3 GHz/cm2
# -----------------------------------------------------------------------------
HITS_PER_PIXEL   = 1.875e-3
TRIGGER_RATE     = 1.0 / 40.0


class Geometry:
    def __init__(self, n_ccol, n_crow, tag_bits=6, ft_bits=FT_MAX):
        if not 0 <= ft_bits <= FT_MAX:
            raise ValueError(f"FT_BITS {ft_bits} outside 0..{FT_MAX}")
        self.n_ccol = n_ccol
        self.n_crow = n_crow
        self.tag_bits = tag_bits
        self.ft_bits = ft_bits
        self.cols = CORE_PIX * n_ccol
        self.rows = CORE_PIX * n_crow
        self.tags = 1 << tag_bits

    @property
    def pixels(self):
        return self.cols * self.rows

    @property
    def dcs(self):
        return self.cols // 2

    def region(self, col, row):
        return (col // 2, row // 2)

    def core(self, col, row):
        return (col // CORE_PIX, row // CORE_PIX)
