import numpy as np

from tgl_model import channel
from tgl_model.detector import prepare
from tgl_model.fixed import recip
from tgl_model.float_model import sorted_mmse_qr
from tgl_model.ingress import noise_terms, sort_channel


def draw(rng, ports, layers, sigma2=0.05):
    h = channel.rayleigh(rng, ports, layers)
    h_re, h_im = channel.pad_channel(*channel.quantize(h))
    return h_re, h_im, channel.quantize_sigma2(sigma2)


def test_double_precision_qr_reproduces_extended_channel():
    rng = np.random.default_rng(1)
    for layers, ports in [(1, 1), (4, 8), (8, 16), (8, 8)]:
        h = channel.rayleigh(rng, ports, layers)
        sigma2 = 0.1
        perm, r, qh = sorted_mmse_qr(h, sigma2, layers)
        extended = np.vstack([h[:, perm], np.sqrt(sigma2) * np.eye(layers)])
        q, _ = np.linalg.qr(extended)
        full_q = extended @ np.linalg.inv(r)
        assert np.allclose(full_q @ r, extended)
        assert np.allclose(full_q.conj().T @ full_q, np.eye(layers))
        assert np.allclose(qh, full_q[:ports].conj().T)
        assert np.all(np.diag(r).real > 0) and np.allclose(np.diag(r).imag, 0)
        assert np.allclose(np.tril(r, -1), 0)


def test_bit_true_qr_close_to_double_precision():
    rng = np.random.default_rng(2)
    for layers, ports in [(2, 4), (4, 8), (8, 16), (8, 8), (3, 3)]:
        h_re, h_im, sigma2 = draw(rng, ports, layers)
        ctx = prepare(h_re, h_im, sigma2, layers, ports)
        h = (h_re + 1j * h_im)[:ports, :layers] / 2048.0
        perm, r, qh = sorted_mmse_qr(h, sigma2 / 16384.0, layers)
        assert perm == ctx["perm"][:layers]
        r_fixed = (ctx["r_re"] + 1j * ctx["r_im"])[:layers, :layers] / 1024.0
        q_fixed = (ctx["q_re"] + 1j * ctx["q_im"])[:layers, :ports] / 16384.0
        assert np.abs(r_fixed - r).max() < 0.01 * max(1.0, np.abs(r).max())
        assert np.abs(q_fixed - qh).max() < 0.01
        disp = ctx["disp"][0:2 * layers:2] + 1j * ctx["disp"][1:2 * layers:2]
        assert np.abs(disp / 256.0 - r @ np.full(layers, 1 + 1j)).max() < 0.05


def test_reciprocals_of_diagonal():
    rng = np.random.default_rng(3)
    h_re, h_im, sigma2 = draw(rng, 6, 5)
    ctx = prepare(h_re, h_im, sigma2, 5, 6)
    for i in range(8):
        assert ctx["recip"][i] == recip(int(ctx["r_re"][i][i]), 10, 14, 24)


def test_sort_is_stable_and_pads():
    rng = np.random.default_rng(4)
    h_re, h_im, _ = draw(rng, 8, 4)
    h_re[:, 2] = h_re[:, 0]
    h_im[:, 2] = h_im[:, 0]
    sorted_re, _, perm, norms = sort_channel(h_re, h_im, 4, 8)
    assert perm[4:] == [4, 5, 6, 7]
    assert sorted(perm[:4]) == [0, 1, 2, 3]
    assert perm.index(0) + 1 == perm.index(2)
    assert [norms[p] for p in perm[:4]] == sorted(norms)
    assert not sorted_re[:, 4:].any() and not sorted_re[8:, :].any()


def test_unused_entries_are_ignored():
    rng = np.random.default_rng(5)
    h_re, h_im, sigma2 = draw(rng, 5, 3)
    noisy_re = h_re.copy()
    noisy_im = h_im.copy()
    noisy_re[5:, :] = rng.integers(-32768, 32768, (11, 8))
    noisy_im[:, 3:] = rng.integers(-32768, 32768, (16, 5))
    clean = prepare(h_re, h_im, sigma2, 3, 5)
    noisy = prepare(noisy_re, noisy_im, sigma2, 3, 5)
    for key in ("r_re", "r_im", "q_re", "q_im", "disp", "recip", "nr", "r2"):
        assert np.array_equal(clean[key], noisy[key]), key


def test_noise_terms():
    assert noise_terms(0) == (0, (1 << 24) - 1)
    sigma, inv_s2 = noise_terms(16384)
    assert sigma == 16384 and inv_s2 == 1023
    sigma, inv_s2 = noise_terms(65535)
    assert sigma == 32767


def test_full_scale_inputs_stay_in_array_words():
    rng = np.random.default_rng(6)
    for _ in range(4):
        h_re = np.where(rng.random((16, 8)) < 0.5, -32768, 32767)
        h_im = np.where(rng.random((16, 8)) < 0.5, -32768, 32767)
        ctx = prepare(h_re, h_im, 65535, 8, 16)
        assert ctx["r_re"].max() <= 32767
    ctx = prepare(np.full((16, 8), -32768), np.full((16, 8), -32768), 0, 8, 16)
    assert ctx["r_re"][0][0] == 32767
