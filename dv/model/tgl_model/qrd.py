import numpy as np

from .constants import MAX_LAYERS, MAX_PORTS, RECIP_FRAC, RECIP_W, R_FRAC
from .fixed import comp, cordic_rotate, cordic_vector, recip, rnd, sat

ROW_WIDTH = MAX_LAYERS + MAX_PORTS + 1  # R columns, Q1^H columns, displacement
DISP_COLUMN = MAX_LAYERS + MAX_PORTS


def _input_rows(h_re, h_im, layers):
    """Array input x for every sorted row k, shape (N, 16, 25), S13.14."""
    count = h_re.shape[0]
    x_re = np.zeros((count, MAX_PORTS, ROW_WIDTH), dtype=np.int64)
    x_im = np.zeros_like(x_re)
    x_re[:, :, :MAX_LAYERS] = h_re << 3
    x_im[:, :, :MAX_LAYERS] = h_im << 3
    for k in range(MAX_PORTS):
        x_re[:, k, MAX_LAYERS + k] = 1 << 14

    used = (np.arange(MAX_LAYERS)[None, :] < layers[:, None])[:, None, :]
    x_re[:, :, DISP_COLUMN] = (np.where(used, h_re - h_im, 0).sum(axis=2)) << 3
    x_im[:, :, DISP_COLUMN] = (np.where(used, h_re + h_im, 0).sum(axis=2)) << 3
    return x_re, x_im


def qr_array(h_re, h_im, sigma, layers, ports):
    """Run the systolic QR on a batch of sorted matrices.

    h_re, h_im: (N, 16, 8) S4.11 codes; sigma, layers, ports: (N,).
    Returns the S13.14 state arrays (N, 8, 25) for real and imaginary parts.
    """
    h_re = np.asarray(h_re, dtype=np.int64).reshape(-1, MAX_PORTS, MAX_LAYERS)
    h_im = np.asarray(h_im, dtype=np.int64).reshape(-1, MAX_PORTS, MAX_LAYERS)
    count = h_re.shape[0]
    sigma = np.broadcast_to(np.asarray(sigma, dtype=np.int64), (count,))
    layers = np.broadcast_to(np.asarray(layers, dtype=np.int64), (count,))
    ports = np.broadcast_to(np.asarray(ports, dtype=np.int64), (count,))

    # INITIAL STATE
    s_re = np.zeros((count, MAX_LAYERS, ROW_WIDTH), dtype=np.int64)
    s_im = np.zeros_like(s_re)
    for i in range(MAX_LAYERS):
        s_re[:, i, i] = sigma
        used = i < layers
        s_re[:, i, DISP_COLUMN] = np.where(used, sigma, 0)
        s_im[:, i, DISP_COLUMN] = np.where(used, sigma, 0)

    x_rows_re, x_rows_im = _input_rows(h_re, h_im, layers)

    # ROWS THROUGH THE ARRAY
    for k in range(MAX_PORTS):
        active = k < ports
        if not active.any():
            break
        x_re = x_rows_re[:, k, :].copy()
        x_im = x_rows_im[:, k, :].copy()

        for i in range(MAX_LAYERS):
            # boundary cell
            negate = x_re[:, i] < 0
            a_re = np.where(negate, -x_re[:, i], x_re[:, i])
            a_im = np.where(negate, -x_im[:, i], x_im[:, i])
            mag, _, dir1 = cordic_vector(a_re, a_im)
            mag = comp(mag)
            diag, _, dir2 = cordic_vector(s_re[:, i, i], mag)
            diag = comp(diag)

            # internal cells
            cols = slice(i + 1, ROW_WIDTH)
            in_re = np.where(negate[:, None], -x_re[:, cols], x_re[:, cols])
            in_im = np.where(negate[:, None], -x_im[:, cols], x_im[:, cols])
            rot_re, rot_im = cordic_rotate(in_re, in_im, dir1[:, None, :])
            rot_re = comp(rot_re)
            rot_im = comp(rot_im)
            new_s_re, out_re = cordic_rotate(s_re[:, i, cols], rot_re, dir2[:, None, :])
            new_s_im, out_im = cordic_rotate(s_im[:, i, cols], rot_im, dir2[:, None, :])

            mask = active[:, None]
            s_re[:, i, i] = np.where(active, diag, s_re[:, i, i])
            s_re[:, i, cols] = np.where(mask, comp(new_s_re), s_re[:, i, cols])
            s_im[:, i, cols] = np.where(mask, comp(new_s_im), s_im[:, i, cols])
            x_re[:, cols] = comp(out_re)
            x_im[:, cols] = comp(out_im)

    return s_re, s_im


def qr_outputs(s_re, s_im):
    """Array outputs as stored codes: R S5.10, Q1^H S1.14, displacement S7.8, recip U10.14."""
    count = s_re.shape[0]
    upper = np.triu(np.ones((MAX_LAYERS, MAX_LAYERS), dtype=bool))
    r_re = np.where(upper, sat(rnd(s_re[:, :, :MAX_LAYERS], 4), 16), 0)
    r_im = np.where(upper, sat(rnd(s_im[:, :, :MAX_LAYERS], 4), 16), 0)
    q_re = sat(s_re[:, :, MAX_LAYERS:DISP_COLUMN], 16)
    q_im = sat(s_im[:, :, MAX_LAYERS:DISP_COLUMN], 16)
    disp = np.zeros((count, 2 * MAX_LAYERS), dtype=np.int64)
    disp[:, 0::2] = sat(rnd(s_re[:, :, DISP_COLUMN], 6), 16)
    disp[:, 1::2] = sat(rnd(s_im[:, :, DISP_COLUMN], 6), 16)
    recips = np.zeros((count, MAX_LAYERS), dtype=np.int64)
    for n in range(count):
        for i in range(MAX_LAYERS):
            recips[n, i] = recip(int(r_re[n, i, i]), R_FRAC, RECIP_FRAC, RECIP_W)
    return {"r_re": r_re, "r_im": r_im, "q_re": q_re, "q_im": q_im, "disp": disp, "recip": recips}


def qrd(h_re, h_im, sigma, layers, ports):
    s_re, s_im = qr_array(h_re, h_im, sigma, layers, ports)
    return qr_outputs(s_re, s_im)
