from .constants import MAX_LEVELS


def field(value, width):
    return int(value) & ((1 << width) - 1)


def pack_words(values, width):
    """Element i at bits [width*i +: width]."""
    word = 0
    for i, value in enumerate(values):
        word |= field(value, width) << (width * i)
    return word


def complex_word(re, im):
    return field(re, 16) | (field(im, 16) << 16)


def hex_word(value, bits):
    return format(int(value), "0{}x".format((bits + 3) // 4))


# MAT_HDR_T (field order of tgl_pkg, first field most significant)
MAT_HDR_FIELDS = (("slot", 9), ("bank", 1), ("prb", 9), ("layers", 4), ("ports", 5), ("modulation", 2),
                  ("swap_cap", 8), ("perm", 24), ("sigma2", 16), ("sigma", 16), ("inv_s2", 24), ("error", 1))
MAT_HDR_W = sum(width for _, width in MAT_HDR_FIELDS)


def pack_struct(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | field(values.get(name, 0), width)
    return word


def mat_hdr(values):
    return pack_struct(MAT_HDR_FIELDS, values)


# KB_LEVEL_T
KB_LEVEL_W = MAX_LEVELS * 16 + 16 + 8 + 8


def kb_level(column, r2, zmin, zmax):
    word = pack_words(column, 16)
    word = (word << 16) | field(r2, 16)
    word = (word << 8) | field(zmin, 8)
    return (word << 8) | field(zmax, 8)


# CAND_T
CAND_W = 1 + 24 + MAX_LEVELS * 8


def cand(valid, metric, z):
    word = 1 if valid else 0
    word = (word << 24) | field(metric, 24)
    return (word << (MAX_LEVELS * 8)) | pack_words(z, 8)
