import numpy as np

PREAMBLE_LEN = 64
WINDOW_LEN = 128
EXP_MAX = 8
TW_FRAC = 14
COS = [round(16384 * np.cos(2 * np.pi * i / 16)) for i in range(16)]
SIN = [round(16384 * np.sin(2 * np.pi * i / 16)) for i in range(16)]
DFT_HALF = round(16384 / np.sqrt(2))
ROT = round(65536 / np.sqrt(2))


def preamble_signs(preamble):
    return np.array([-1 if (preamble >> k) & 1 else 1 for k in range(PREAMBLE_LEN)], dtype=np.int64)


def compress(value, exponent):
    return np.clip(value >> (EXP_MAX - exponent), -128, 127)


def expand(mantissa, exponent):
    return mantissa << (EXP_MAX - exponent)


def round14(value):
    return (value + (1 << (TW_FRAC - 1))) >> TW_FRAC


def twiddle(re, im, step, conjugate):
    """(re + j im) times exp(-+ j 2 pi step / 16) in Q14, rounded."""
    c = COS[step % 16]
    s = SIN[step % 16]
    if conjugate:
        return round14(re * c + im * s), round14(im * c - re * s)
    return round14(re * c - im * s), round14(im * c + re * s)


def dft8(re, im):
    """Decimation in frequency, the two 1/sqrt(2) twiddles rounded, re/im shape (..., 8)."""
    u_re = re[..., 0:4] + re[..., 4:8]
    u_im = im[..., 0:4] + im[..., 4:8]
    v_re = re[..., 0:4] - re[..., 4:8]
    v_im = im[..., 0:4] - im[..., 4:8]
    w_re = np.empty_like(v_re)
    w_im = np.empty_like(v_im)
    w_re[..., 0] = v_re[..., 0]
    w_im[..., 0] = v_im[..., 0]
    w_re[..., 1] = round14((v_re[..., 1] + v_im[..., 1]) * DFT_HALF)
    w_im[..., 1] = round14((v_im[..., 1] - v_re[..., 1]) * DFT_HALF)
    w_re[..., 2] = v_im[..., 2]
    w_im[..., 2] = -v_re[..., 2]
    w_re[..., 3] = round14((v_im[..., 3] - v_re[..., 3]) * DFT_HALF)
    w_im[..., 3] = round14((-v_re[..., 3] - v_im[..., 3]) * DFT_HALF)
    out_re = np.empty_like(re)
    out_im = np.empty_like(im)
    for first, (g_re, g_im) in enumerate(((u_re, u_im), (w_re, w_im))):
        e_re = g_re[..., 0] + g_re[..., 2]
        e_im = g_im[..., 0] + g_im[..., 2]
        f_re = g_re[..., 1] + g_re[..., 3]
        f_im = g_im[..., 1] + g_im[..., 3]
        p_re = g_re[..., 0] - g_re[..., 2]
        p_im = g_im[..., 0] - g_im[..., 2]
        q_re = g_re[..., 1] - g_re[..., 3]
        q_im = g_im[..., 1] - g_im[..., 3]
        out_re[..., first + 0] = e_re + f_re
        out_im[..., first + 0] = e_im + f_im
        out_re[..., first + 2] = p_re + q_im
        out_im[..., first + 2] = p_im - q_re
        out_re[..., first + 4] = e_re - f_re
        out_im[..., first + 4] = e_im - f_im
        out_re[..., first + 6] = p_re - q_im
        out_im[..., first + 6] = p_im + q_re
    return out_re, out_im


def magnitude_estimate(re, im):
    """max(L, L - L // 8 + S // 2) on the parts, a negative part taken as -v - 1."""
    a = np.where(re < 0, -re - 1, re)
    b = np.where(im < 0, -im - 1, im)
    larger = np.maximum(a, b)
    smaller = np.minimum(a, b)
    return np.maximum(larger, larger - (larger >> 3) + (smaller >> 1))


def cell_of(position):
    hypothesis = position // 16 - 1
    within = position % 16
    m = within % 8
    if m >= 4:
        m -= 8
    return 8 * hypothesis + 2 * m + within // 8


def nearest_hypothesis(cell):
    """Hypothesis whose acquisition sums are recorded for a winning cell."""
    return -1 if cell <= -5 else (1 if cell >= 5 else 0)


def steps(re, im, exponent, preamble):
    """Every step of one context: power, cell position, energy and acquisition sums."""
    exponent = np.minimum(exponent.astype(np.int64), EXP_MAX)
    x_re = expand(compress(re.astype(np.int64), exponent), exponent)
    x_im = expand(compress(im.astype(np.int64), exponent), exponent)
    pad = np.zeros(WINDOW_LEN - 1, dtype=np.int64)
    w_re = np.lib.stride_tricks.sliding_window_view(np.concatenate([pad, x_re]), WINDOW_LEN)
    w_im = np.lib.stride_tricks.sliding_window_view(np.concatenate([pad, x_im]), WINDOW_LEN)
    energy = (w_re * w_re + w_im * w_im).sum(axis=1)

    signs = preamble_signs(preamble)
    mid_weight = np.zeros(PREAMBLE_LEN, dtype=np.int64)
    mid_weight[:-1] = (signs[:-1] - signs[1:]) // 2
    y_re = w_re[:, 0::2] * signs
    y_im = w_im[:, 0::2] * signs
    z_re = w_re[:, 1::2] * mid_weight
    z_im = w_im[:, 1::2] * mid_weight
    count = len(re)
    seg = lambda v: v.reshape(count, 8, 8)

    cos8 = np.array(COS[:8], dtype=np.int64)
    sin8 = np.array(SIN[:8], dtype=np.int64)
    odd = np.where(np.arange(8) % 2 == 1, -1, 1)

    def hypotheses(v_re, v_im):
        """Segment sums under h = -1, 0, +1, each derotated by h / 16 of a turn per symbol."""
        a = seg(v_re)
        b = seg(v_im)
        out = []
        # h = -1 multiplies by the twiddle, h = +1 by its conjugate
        for positive in (False, True):
            if positive:
                p_re = (a * cos8 + b * sin8).sum(axis=2)
                p_im = (b * cos8 - a * sin8).sum(axis=2)
            else:
                p_re = (a * cos8 - b * sin8).sum(axis=2)
                p_im = (b * cos8 + a * sin8).sum(axis=2)
            out.append((round14(p_re) * odd, round14(p_im) * odd))
        out.insert(1, (a.sum(axis=2), b.sum(axis=2)))
        return out

    hyps = hypotheses(y_re, y_im)
    mid_hyps = hypotheses(z_re, z_im)

    cells_re = []
    cells_im = []
    k = np.arange(8)
    for s_re, s_im in hyps:
        c = np.array([COS[i] for i in k], dtype=np.int64)
        s = np.array([SIN[i] for i in k], dtype=np.int64)
        h_re = round14(s_re * c + s_im * s)
        h_im = round14(s_im * c - s_re * s)
        for d_re, d_im in ((s_re, s_im), (h_re, h_im)):
            o_re, o_im = dft8(d_re, d_im)
            cells_re.append(o_re)
            cells_im.append(o_im)
    cells_re = np.concatenate(cells_re, axis=1)
    cells_im = np.concatenate(cells_im, axis=1)
    position = np.argmax(magnitude_estimate(cells_re, cells_im), axis=1)
    chosen_re = cells_re[np.arange(count), position]
    chosen_im = cells_im[np.arange(count), position]
    best_power = chosen_re * chosen_re + chosen_im * chosen_im

    def rotate(v_re, v_im):
        return (((v_re + v_im) * ROT + (1 << 15)) >> 16, ((v_im - v_re) * ROT + (1 << 15)) >> 16)

    on = [rotate(*h) for h in hyps]
    mid = [rotate(*h) for h in mid_hyps]
    return {
        "power": best_power,
        "position": position,
        "energy": energy,
        "on": on,  # [hypothesis index][re or im][step][segment]
        "mid": mid,
    }


def last_step(guard, rate):
    return (12 * guard // 125) >> (3 - rate)


def decide(result, guard, rate, low, high, search_steps, length):
    """Hybrid maximum and double threshold. Returns (detected, start, step index or None)."""
    last = last_step(guard, rate)
    span = max(search_steps, 1)
    searching = False
    remaining = 0
    best = None
    for index in range(length):
        s = index - (WINDOW_LEN - 1)
        final = s == last + 1
        in_range = -1 <= s <= last + 1
        power = int(result["power"][index])
        energy = int(result["energy"][index])
        if in_range:
            above_low = (power << 10) > low * energy
            above_high = (power << 10) > high * energy
            opening = not searching and above_low
            take = opening
            if searching and best is not None:
                take = power * best[2] > best[1] * energy
            if take:
                best = (index, power, energy, above_high)
            window_open = searching or opening
            remaining = span - 1 if opening else remaining - 1
            if window_open and (remaining == 0 or final):
                best_s = best[0] - (WINDOW_LEN - 1)
                if best[3] and 0 <= best_s <= last:
                    return True, best_s, best[0]
                searching = False
            else:
                searching = window_open
            if final:
                return False, 0, None
        if index == length - 1:
            return False, 0, None
    return False, 0, None
