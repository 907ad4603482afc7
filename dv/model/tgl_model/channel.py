import numpy as np
from py3gpp import nrSymbolModulate

from .constants import H_FRAC, MOD_NAMES, SIGMA2_FRAC, bits_per_symbol


def quantize(values, frac=H_FRAC, width=16):
    """Complex array to (I, Q) two's-complement codes with round-to-nearest and saturation."""
    values = np.asarray(values)
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    re = np.clip(np.round(values.real * (1 << frac)), low, high).astype(np.int64)
    im = np.clip(np.round(values.imag * (1 << frac)), low, high).astype(np.int64)
    return re, im


def quantize_sigma2(sigma2):
    return int(min(max(round(sigma2 * (1 << SIGMA2_FRAC)), 0), (1 << 16) - 1))


def rayleigh(rng, ports, layers, count=None, gain=1.0):
    shape = (ports, layers) if count is None else (count, ports, layers)
    return gain * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


def modulate(bits, modulation):
    """NR symbols of a bit array (..., Qm), one symbol per last axis."""
    bits = np.asarray(bits, dtype=np.int64)
    flat = bits.reshape(-1)
    symbols = np.asarray(nrSymbolModulate(flat.astype(np.int8), MOD_NAMES[modulation]))
    return symbols.reshape(bits.shape[:-1])


def random_bits(rng, shape, modulation):
    return rng.integers(0, 2, size=tuple(shape) + (bits_per_symbol(modulation),), dtype=np.int64)


def noise(rng, shape, sigma2):
    return np.sqrt(sigma2 / 2.0) * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def receive(rng, h, bits, modulation, sigma2):
    """Received samples y (REs, ports) for channel h (ports, layers) and bits (REs, layers, Qm)."""
    symbols = modulate(bits, modulation)
    clean = symbols @ h.T
    return clean + noise(rng, clean.shape, sigma2)


def pad_channel(h_re, h_im):
    out_re = np.zeros((16, 8), dtype=np.int64)
    out_im = np.zeros((16, 8), dtype=np.int64)
    out_re[:h_re.shape[0], :h_re.shape[1]] = h_re
    out_im[:h_im.shape[0], :h_im.shape[1]] = h_im
    return out_re, out_im


def pad_samples(y_re, y_im):
    out_re = np.zeros((y_re.shape[0], 16), dtype=np.int64)
    out_im = np.zeros((y_im.shape[0], 16), dtype=np.int64)
    out_re[:, :y_re.shape[1]] = y_re
    out_im[:, :y_im.shape[1]] = y_im
    return out_re, out_im


# DIRECTED CHANNELS FOR THE REDUCTION

def cap_heavy(rng, ports, layers, column_norm=6.0):
    """A Rayleigh channel times a unimodular matrix of Gaussian integers, so LLL needs many swaps.

    The columns are scaled to a largest norm of column_norm, which keeps R inside S5.10.
    """
    def gaussian_integers(shape):
        return rng.integers(-1, 2, shape) + 1j * rng.integers(-1, 2, shape)

    eye = np.eye(layers)
    lower = eye + np.tril(gaussian_integers((layers, layers)), -1)
    upper = eye + np.triu(gaussian_integers((layers, layers)), 1)
    h = rayleigh(rng, ports, layers) @ lower @ upper
    return h * (column_norm / np.linalg.norm(h, axis=0).max())


def overflow_channel(rng, ports, layers):
    """A weak column of 8 codes on port 0 beside two strong columns with +-15 on port 0, the second of which is
    30 times the first's part on the other ports plus a Rayleigh part. Use it with sigma^2 = 0.

    With three layers or more, group 0 of the final size reduction needs a multiplier near 31 times 15 over
    the weak diagonal of about 4 codes, far beyond MU_MAX, so most of these bases end with OVERFLOW. The basis
    is singular by the test of lll.singular.
    """
    h = rayleigh(rng, ports, layers, gain=0.5)
    h[:, 0] = 0.0
    h[0, 0] = 0.004
    if layers >= 3:
        h[1:, 1] *= 0.8 / np.linalg.norm(h[1:, 1])
        h[0, 1] = 15.0
        h[1:, 2] = 30.0 * h[1:, 1] + h[1:, 2] * (1.5 / np.linalg.norm(h[1:, 2]))
        h[0, 2] = -15.0
    return h


# An 8 x 8 channel in S4.11 codes, row p for port p, (I, Q) per layer. At sigma^2 code 8 and a cap of
# 16 its loop ends on the cap's last swap without CAP, and the final size reduction pushes rows of R
# past 16 bits before the lower groups bring them back.
WIDE_ROW_CODES = (
    ((-1885, 1331), (-807, -957), (261, 641), (-537, 665), (344, 476), (-1161, 773), (-941, 121), (673, -663)),
    ((534, 904), (1396, -439), (693, -864), (-1882, -225), (327, -275), (188, 984), (4313, 860), (-734, -2075)),
    ((-841, 1497), (227, -2517), (1509, 2640), (2303, -3281), (-1063, -126), (-1428, -2825), (-1583, 560),
     (-736, -221)),
    ((-1355, 293), (512, -2077), (1430, -813), (1413, -1253), (-1963, -2541), (3323, -495), (1003, -634),
     (449, 2541)),
    ((-2302, 815), (729, 497), (-526, -921), (0, -224), (-1294, 1133), (-306, 3222), (-14, -348), (1210, 592)),
    ((-522, 153), (-512, -2007), (325, 995), (243, -786), (-1353, 565), (4202, -419), (2051, -496), (1615, -1580)),
    ((-3217, 271), (-2335, -1211), (1470, -556), (-1027, 1241), (-466, -1134), (640, -558), (-106, -1061),
     (388, 62)),
    ((-1520, 1936), (145, -2349), (2071, 576), (1441, 1810), (1464, 1421), (889, 1230), (1276, 1177),
     (1145, 3354)),
)
WIDE_ROW_SIGMA2 = 8


def wide_row_channel():
    """WIDE_ROW_CODES padded to 16 ports as (h_re, h_im) codes."""
    codes = np.array(WIDE_ROW_CODES, dtype=np.int64)
    return pad_channel(codes[:, :, 0], codes[:, :, 1])


def directed_channel(codes):
    """(h_re, h_im) codes padded to 16 ports from S4.11 codes given as rows of (I, Q) per layer."""
    codes = np.array(codes, dtype=np.int64)
    return pad_channel(codes[:, :, 0], codes[:, :, 1])


# Two equal columns on 10 ports. At sigma^2 code 6 the basis is not singular, and the loop must swap the
# pair through a rho2 far below 2^10.
_EQUAL_COLUMN = ((-90, 379), (-38, 561), (-81, 274), (202, -224), (-505, -660), (-94, 146), (-277, 373),
                 (127, 70), (282, 140), (646, -180))
EQUAL_COLUMNS_CODES = tuple((entry, entry) for entry in _EQUAL_COLUMN)
EQUAL_COLUMNS_JOB = {"layers": 2, "ports": 10, "sigma2": 6, "modulation": "16QAM", "k": 4, "cap": 16}


def equal_columns_channel():
    return directed_channel(EQUAL_COLUMNS_CODES)


# A strong 8 x 8 channel whose loop takes a word of R past 16 bits.
LOOP_ROW_CODES = (
    ((1830, 1249), (633, -1984), (1074, 1333), (-712, 1414), (1803, -1217), (1635, -1719), (-40, 2233),
     (-3315, 1869)),
    ((2922, -1957), (1830, 3911), (-100, 2062), (1289, 2181), (731, 909), (-1679, 3261), (1060, 70), (821, 319)),
    ((-548, -1441), (1995, -746), (-1624, -2280), (-1344, 4085), (891, 1616), (-1006, 273), (-6, 1136),
     (411, 362)),
    ((-398, 335), (-2461, 1020), (84, 3980), (-731, -1817), (198, -72), (156, 556), (2308, 2508), (-1174, -503)),
    ((1460, -2425), (-19, 2186), (-2486, -1011), (-1480, 155), (-2333, -896), (209, 2220), (135, -773),
     (4321, -1438)),
    ((-1084, 589), (-174, -2771), (417, -1041), (-1408, 178), (789, -1162), (602, 2723), (-1034, -277),
     (897, 4668)),
    ((1202, -412), (-1359, -219), (-1896, 2075), (-1172, -2646), (-5131, 1538), (1602, -210), (-571, -2525),
     (-2754, 1431)),
    ((582, 2295), (-530, 277), (-2097, -1468), (-1041, -1193), (1437, -822), (1337, -2121), (1343, -3097),
     (-323, 820)),
)
LOOP_ROW_JOB = {"layers": 8, "ports": 8, "sigma2": 0x01D4, "modulation": "64QAM", "k": 8, "cap": 16}


def loop_row_channel():
    return directed_channel(LOOP_ROW_CODES)


# Two ports, two layers, entries near full scale. Its swaps push R past 16 bits.
STRONG_PAIR_CODES = (((9216, 27648), (31744, 0)), ((12288, -10240), (-4096, -17408)))
STRONG_PAIR_JOB = {"layers": 2, "ports": 2, "sigma2": 0x4000, "modulation": "16QAM", "k": 8, "cap": 16}


def strong_pair_channel():
    return directed_channel(STRONG_PAIR_CODES)


# Seven nearly parallel layers on 14 ports. The cap is reached after 16 swaps, and the final size reduction
# makes every group, with T entries up to 28.
CAPPED_GROUP_CODES = (
    ((1236, 896), (1177, 861), (-1252, -1042), (1226, 796), (-1257, -875), (1254, 898), (-1087, -832)),
    ((-41, 445), (57, 529), (81, -356), (-51, 495), (-54, -425), (73, 385), (157, -402)),
    ((-1327, 726), (-1347, 719), (1361, -721), (-1338, 647), (1304, -714), (-1298, 775), (1394, -705)),
    ((473, 2988), (471, 3094), (-358, -2962), (391, 3077), (-493, -3001), (530, 3020), (-458, -2903)),
    ((-1014, -1641), (-1056, -1608), (1068, 1715), (-1001, -1588), (985, 1590), (-1053, -1622), (986, 1631)),
    ((-3706, -1439), (-3799, -1567), (3804, 1480), (-3649, -1326), (3581, 1432), (-3705, -1509), (3783, 1469)),
    ((3003, 1293), (3013, 1288), (-2950, -1381), (2981, 1363), (-3053, -1324), (3040, 1250), (-3078, -1317)),
    ((-5532, -679), (-5489, -631), (5451, 727), (-5614, -617), (5424, 730), (-5460, -601), (5509, 641)),
    ((4246, 1744), (4201, 1741), (-4302, -1791), (4237, 1816), (-4191, -1767), (4299, 1757), (-4257, -1719)),
    ((-3163, -1587), (-3102, -1557), (3139, 1547), (-3142, -1668), (3113, 1539), (-3131, -1548), (3134, 1590)),
    ((3059, -448), (3063, -428), (-3004, 423), (3060, -403), (-3000, 410), (3190, -470), (-3049, 483)),
    ((1191, 1707), (1253, 1759), (-1142, -1698), (1187, 1640), (-1245, -1632), (1238, 1756), (-1186, -1763)),
    ((49, -1858), (42, -1874), (-108, 1874), (138, -1873), (14, 1859), (104, -1831), (-80, 1758)),
    ((-915, -799), (-911, -822), (873, 731), (-1024, -786), (886, 788), (-871, -826), (881, 814)),
)
CAPPED_GROUP_JOB = {"layers": 7, "ports": 14, "sigma2": 0x000A, "modulation": "QPSK", "k": 8, "cap": 16}


def capped_group_channel():
    return directed_channel(CAPPED_GROUP_CODES)


# An 8 x 8 channel with entries drawn over the whole 16-bit range. At a cap of 16 its loop takes a word past
# 18 bits once (pass 41, k = 11), and the clean-up lets it end without a flag after 16 swaps.
ONE_CLEANUP_CODES = (
    ((-3184, -15541), (11375, 18921), (7254, -31433), (4996, -21503), (1841, 6206), (-19464, 4039), (1672, -28398),
     (-2200, -25173)),
    ((-12320, -2921), (-9028, -21917), (-28857, -25335), (25489, 2982), (-19431, -22925), (-13710, -3182),
     (5149, 9453), (6345, -21089)),
    ((11160, 5315), (6585, -9074), (19975, 31462), (6237, 4083), (27584, -2060), (24887, 10577), (-24227, 8287),
     (-21190, 31701)),
    ((-10777, -1473), (22203, -27917), (10347, 29463), (-8535, -2405), (2500, -6499), (-30463, 26888),
     (-9418, 22011), (-4773, -31794)),
    ((-26775, 14036), (-20188, 30522), (6816, -6580), (15355, 940), (-9951, 20832), (6723, 26127), (10401, 30183),
     (-21326, -1510)),
    ((-31738, 7245), (9641, 10722), (13440, -23797), (-2969, -30723), (18896, -22481), (13255, 15867),
     (31120, 31753), (-24267, 4007)),
    ((-21486, -12121), (14216, -5243), (-21817, -21732), (-9560, -6599), (-1031, 24898), (11034, 26989),
     (-19190, 27528), (-32628, -15933)),
    ((-15817, -18416), (31158, 28476), (16975, 8605), (-22532, 24996), (-7061, -5060), (-5821, -18560),
     (-26371, -15074), (-22700, 7522)),
)
ONE_CLEANUP_JOB = {"layers": 8, "ports": 8, "sigma2": 58402, "modulation": "256QAM", "k": 8, "cap": 16}


def one_cleanup_channel():
    return directed_channel(ONE_CLEANUP_CODES)


# A 4 x 5 channel, a Rayleigh channel times a unimodular matrix. At a cap of 32 its loop ends without a word
# limit after 24 swaps, one of which saturates d, so the context ends with OVERFLOW and is marked in error.
D_SATURATED_CODES = (
    ((-17349, -21313), (15430, -32768), (-19164, -32768), (-32768, -22594)),
    ((16290, -4466), (8925, 16887), (31393, 18331), (22720, -9893)),
    ((9850, 2571), (5770, 19941), (22459, 6785), (25727, -15479)),
    ((-15856, -10736), (5917, -27544), (-21119, -32768), (-32768, -10211)),
    ((-11481, -4930), (4050, -17520), (-14663, -20802), (-24488, -5630)),
)
D_SATURATED_JOB = {"layers": 4, "ports": 5, "sigma2": 63, "modulation": "16QAM", "k": 8, "cap": 32}


def d_saturated_channel():
    return directed_channel(D_SATURATED_CODES)


# Two layers on 11 ports whose first column saturates R[0][0] at 32767 in the QR. After one swap, the swap due
# at k = 1 has a = 0 and c = 20915, where rnd(c w, 14) is 16385. The clamp of sg to 2^14 keeps its new R[1][1]
# at 32767 rather than 32769, so the swap is made, and the loop ends after 5 swaps with no flag set.
DIAGONAL_ROUND_CODES = (
    ((14489, -30952), (-12826, -31783)),
    ((20568, 2682), (32767, -5670)),
    ((-3287, -32474), (-13586, -32768)),
    ((-12583, -22785), (-25766, -16990)),
    ((-7583, 5583), (-11580, 5297)),
    ((-11974, 7487), (-15635, 17453)),
    ((-9785, 3640), (-2641, -3752)),
    ((8848, 5723), (7549, -6362)),
    ((-4173, 14537), (-11833, 13358)),
    ((-20985, 10872), (-15368, 11599)),
    ((9308, 9963), (10932, 9439)),
)
DIAGONAL_ROUND_JOB = {"layers": 2, "ports": 11, "sigma2": 26, "modulation": "QPSK", "k": 8, "cap": 16}


def diagonal_round_channel():
    return directed_channel(DIAGONAL_ROUND_CODES)


# Six layers on 7 ports with entries drawn over the whole 16-bit range. Group 1 of the final size reduction
# takes mu = 1 for R[1][7] = 1.5 R[1][1], because recip of R[1][1] = 28341 has only 10 significant bits. The
# R[1][7] = 14232 that it leaves meets the size tolerance (14615) only through its 2^-6 R[1][1] term, which
# is 443 codes here.
RECIP_SIZE_CODES = (
    ((7698, -8884), (20369, -6178), (18865, -30927), (21833, 3145), (10074, -12831), (-20769, 3623)),
    ((-5301, 19279), (3086, -26617), (27022, 2792), (22670, 8497), (-6855, 30726), (-27888, -30441)),
    ((-13867, 4740), (578, -21295), (-23842, 13819), (-23192, -880), (2431, -26814), (23319, -31509)),
    ((14050, -29293), (-19438, 6633), (24936, -8279), (12010, 16431), (-32508, -3257), (23471, -27243)),
    ((24166, 13639), (-25675, 16119), (-13081, 11698), (13362, 25560), (-5997, -29003), (17681, -27357)),
    ((-10411, 8038), (-26600, -19017), (21615, 7127), (-27915, 28468), (-29260, 11872), (11995, 21214)),
    ((531, 21432), (-7037, -26740), (-25224, -15253), (13850, -24455), (9615, 20679), (-12587, -23214)),
)
RECIP_SIZE_JOB = {"layers": 6, "ports": 7, "sigma2": 7093, "modulation": "QPSK", "k": 8, "cap": 16}


def recip_size_channel():
    return directed_channel(RECIP_SIZE_CODES)


# Three nearly parallel layers on 3 ports, 256-QAM at sigma^2 code 17, PRB 207 of bank 1.
CORRELATED_THREE_CODES = (
    ((-267, -2369), (-218, -2444), (300, 2410)),
    ((971, 210), (1049, 310), (-1004, -200)),
    ((4142, 1439), (4153, 1491), (-4049, -1354)),
)
CORRELATED_THREE_JOB = {"layers": 3, "ports": 3, "sigma2": 0x11, "modulation": "256QAM", "k": 8, "cap": 16,
                        "prb": 207, "bank": 1}


def correlated_three_channel():
    return directed_channel(CORRELATED_THREE_CODES)


# Three nearly parallel layers on 3 ports, 16-QAM at sigma^2 code 0, PRB 220 of bank 0. The basis is full rank.
FULL_RANK_ZERO_CODES = (
    ((1097, -1207), (1099, -1229), (-1105, 1294)),
    ((-2511, -2595), (-2451, -2568), (2538, 2547)),
    ((716, -980), (671, -961), (-733, 1001)),
)
FULL_RANK_ZERO_JOB = {"layers": 3, "ports": 3, "sigma2": 0, "modulation": "16QAM", "k": 8, "cap": 16,
                      "prb": 220, "bank": 0}


def full_rank_zero_channel():
    return directed_channel(FULL_RANK_ZERO_CODES)
