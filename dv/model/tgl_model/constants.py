import math

MAX_LAYERS = 8
MAX_PORTS = 16
MAX_LEVELS = 16
MAX_K = 8

DATA_W = 16
H_FRAC = 11
SIGMA2_FRAC = 14
SIGMA_FRAC = 14
INV_S2_W = 24
INV_S2_FRAC = 10
R_FRAC = 10
Q_FRAC = 14
DISP_FRAC = 8
RECIP_W = 24
RECIP_FRAC = 14
NROW_FRAC = 11
R2_FRAC = 8
CTR_FRAC = 8
Z_W = 8
METRIC_W = 24
METRIC_FRAC = 6
LLR_SCALE_W = 32
LLR_W = 8
LLR_CLAMP = 127

# MODULATIONS
QPSK, QAM16, QAM64, QAM256 = 0, 1, 2, 3
MOD_NAMES = {QPSK: "QPSK", QAM16: "16QAM", QAM64: "64QAM", QAM256: "256QAM"}
MOD_BY_NAME = {name: code for code, name in MOD_NAMES.items()}
G_MOD = {QPSK: 5793, QAM16: 12953, QAM64: 26545, QAM256: 53405}
FOUR_A2 = {QPSK: 8388608, QAM16: 1677722, QAM64: 399458, QAM256: 98690}
OMEGA = {QPSK: (0, 1), QAM16: (-1, 2), QAM64: (-3, 4), QAM256: (-7, 8)}


def bits_per_symbol(modulation):
    return 2 * (modulation + 1)


def levels_per_dim(modulation):
    return 1 << (modulation + 1)


def amplitude(modulation):
    return 1.0 / math.sqrt(2.0 * (levels_per_dim(modulation) ** 2 - 1) / 3.0)


def parse_modulation(value):
    if isinstance(value, int):
        return value
    key = str(value).upper().replace("-", "").replace("_", "")
    aliases = {"QPSK": QPSK, "16QAM": QAM16, "QAM16": QAM16, "64QAM": QAM64, "QAM64": QAM64,
               "256QAM": QAM256, "QAM256": QAM256}
    return aliases[key]


# GRAY LABELS PER DIMENSION

def dimension_label(level, modulation):
    """Bits (b0, b2, ..) of amplitude level v = 2z - 1 on one dimension, NR mapper order."""
    bits_per_dim = modulation + 1
    labels = [1 if level < 0 else 0]
    remainder = abs(level)
    for position in range(1, bits_per_dim):
        half = 1 << (bits_per_dim - position)
        if remainder < half:
            labels.append(0)
            remainder = half - remainder
        else:
            labels.append(1)
            remainder = remainder - half
    return tuple(labels)


# LATTICE REDUCTION
T_W = 16
T_MAX = 32767  # T and Tinv entries, S15.0
MU_MAX = 32767
Z_MAX = 127  # lattice integers and bounds
BOUND_SUM_W = 23  # row sums of the bounds before the clamp
RHO2_MIN = 1 << 10  # smallest input of the inverse square root
RHO2_SHIFT = 10  # rho2 below RHO2_MIN is taken times 2^10, a and c times 2^5
LOOP_R_W = 18
LOOP_DIAG_W = 16
FINAL_R_W = 20  # above the diagonal during the final size reduction and the clean-ups
OUT_R_W = 16
CLEANUP_CAP_STEP = 16  # one clean-up per 16 swaps of the cap, at least one
