# Per-pixel demosaic

from klt_model import cfa, recip


def mirror(index, size):
    if index < 0:
        return -index
    if index >= size:
        return 2 * (size - 1) - index
    return index


def sample(plane, row, col):
    height, width = len(plane), len(plane[0])
    return plane[mirror(row, height)][mirror(col, width)]


def weight(num, den):
    if den == 0:
        return 512
    mantissa, shift = (int(value) for value in recip.lookup(den))
    rounding = 1 << (shift - 1) if shift > 0 else 0
    return min(1024, (num * mantissa + rounding) >> shift)


def choose(first, second, first_side, second_side):
    if first and first_side:
        return 1
    if second and second_side:
        return 2
    if first:
        return 3
    if second:
        return 4
    return 5


def green_at(raw, row, col, cfg):
    def p(i, j):
        return int(sample(raw, row + i, col + j))

    c = p(0, 0)
    ech = abs(p(0, -2) - 2 * c + p(0, 2))
    el = abs(p(0, -3) - 2 * p(0, -1) + p(0, 1))
    er = abs(p(0, 3) - 2 * p(0, 1) + p(0, -1))
    ecv = abs(p(-2, 0) - 2 * c + p(2, 0))
    eu = abs(p(-3, 0) - 2 * p(-1, 0) + p(1, 0))
    ed = abs(p(3, 0) - 2 * p(1, 0) + p(-1, 0))
    eh = ech + el + er
    ev = ecv + eu + ed
    hor = 256 * ev > cfg["ratio"] * eh and ev + eh > cfg["t1"] and eh < cfg["t2"]
    ver = 256 * eh > cfg["ratio"] * ev and ev + eh > cfg["t1"] and ev < cfg["t2"]
    case = choose(hor, ver, abs(el - er) > cfg["de"], abs(eu - ed) > cfg["de"])

    ah = 2 * (p(0, -1) + p(0, 1)) + (c - p(0, -2)) + (c - p(0, 2))
    av = 2 * (p(-1, 0) + p(1, 0)) + (c - p(-2, 0)) + (c - p(2, 0))
    if case == 1:
        b, t, w = 2 * (p(0, -1) + p(0, 1)) + c - p(0, 2), p(0, 2) - p(0, -2), weight(er, el + er)
    elif case == 2:
        b, t, w = 2 * (p(-1, 0) + p(1, 0)) + c - p(2, 0), p(2, 0) - p(-2, 0), weight(ed, eu + ed)
    elif case == 3:
        b, t, w = ah, 0, 0
    elif case == 4:
        b, t, w = av, 0, 0
    else:
        b, t, w = ah, av - ah, weight(eh, ev + eh)
    return min(max((1024 * b + w * t + 2048) >> 12, 0), 16383)


def blend(b, t, w):
    return (1024 * b + w * t + 1024) >> 11


def pass1_at(raw, green, row, col, cfg):
    def p(i, j):
        return int(sample(raw, row + i, col + j))

    def g(i, j):
        return int(sample(green, row + i, col + j))

    def q(i, j):
        return p(i, j) - g(i, j)

    ene = abs(p(-3, 3) - 2 * p(-1, 1) + p(1, -1))
    esw = abs(p(3, -3) - 2 * p(1, -1) + p(-1, 1))
    enw = abs(p(-3, -3) - 2 * p(-1, -1) + p(1, 1))
    ese = abs(p(3, 3) - 2 * p(1, 1) + p(-1, -1))
    ecr = abs(p(-2, 2) - 2 * p(0, 0) + p(2, -2))
    ecf = abs(p(-2, -2) - 2 * p(0, 0) + p(2, 2))
    ech = abs(p(0, -2) - 2 * p(0, 0) + p(0, 2))
    ecv = abs(p(-2, 0) - 2 * p(0, 0) + p(2, 0))
    egh = abs(g(0, -2) - g(0, 0)) + abs(g(0, -1) - g(0, 1)) + abs(g(0, 0) - g(0, 2))
    egv = abs(g(-2, 0) - g(0, 0)) + abs(g(-1, 0) - g(1, 0)) + abs(g(0, 0) - g(2, 0))
    er_ = ecr + ene + esw
    ef = ecf + enw + ese
    et = er_ + ef + ech + egh + ecv + egv
    tr = 256 * ef > cfg["ratio"] * er_ and et > cfg["t1"] and er_ < cfg["t2"]
    tf = 256 * er_ > cfg["ratio"] * ef and et > cfg["t1"] and ef < cfg["t2"]
    case = choose(tr, tf, abs(ene - esw) > cfg["de"], abs(enw - ese) > cfg["de"])
    if case == 1:
        return blend(2 * q(1, -1), 2 * (q(-1, 1) - q(1, -1)), weight(esw, ene + esw))
    if case == 2:
        return blend(2 * q(1, 1), 2 * (q(-1, -1) - q(1, 1)), weight(ese, enw + ese))
    if case == 3:
        return blend(q(-1, 1) + q(1, -1), 0, 0)
    if case == 4:
        return blend(q(-1, -1) + q(1, 1), 0, 0)
    b = q(-1, -1) + q(1, 1)
    return blend(b, q(-1, 1) + q(1, -1) - b, weight(ef, er_ + ef))


def pass2_at(green, value, row, col, cfg):
    def g(i, j):
        return int(sample(green, row + i, col + j))

    def v(i, j):
        return int(sample(value, row + i, col + j))

    hn, hs = abs(g(-1, 0) - g(0, 0)), abs(g(1, 0) - g(0, 0))
    hw, he = abs(g(0, -1) - g(0, 0)), abs(g(0, 1) - g(0, 0))
    eh = hw + he + abs(v(0, -1) - v(0, 1))
    ev = hn + hs + abs(v(-1, 0) - v(1, 0))
    th = 256 * ev > cfg["ratio"] * eh and eh + ev > cfg["t1"] and eh < cfg["t2"]
    tv = 256 * eh > cfg["ratio"] * ev and eh + ev > cfg["t1"] and ev < cfg["t2"]
    case = choose(th, tv, abs(hw - he) > cfg["de"], abs(hn - hs) > cfg["de"])
    if case == 1:
        return blend(2 * v(0, -1), 2 * (v(0, 1) - v(0, -1)), weight(hw, hw + he))
    if case == 2:
        return blend(2 * v(1, 0), 2 * (v(-1, 0) - v(1, 0)), weight(hs, hn + hs))
    if case == 3:
        return blend(v(0, -1) + v(0, 1), 0, 0)
    if case == 4:
        return blend(v(-1, 0) + v(1, 0), 0, 0)
    b = v(-1, 0) + v(1, 0)
    return blend(b, v(0, -1) + v(0, 1) - b, weight(ev, eh + ev))


def demosaic(raw, bayer, green_cfg, cdiff_cfg):
    """R, G and B lists of rows, one pixel at a time."""
    raw = [[int(value) for value in row] for row in raw]
    height, width = len(raw), len(raw[0])

    def colour(row, col):
        return cfa.cfa_at(bayer, row, col)

    def is_green(row, col):
        return colour(row, col) in (cfa.CFA_GR, cfa.CFA_GB)

    green = [
        [raw[r][c] if is_green(r, c) else green_at(raw, r, c, green_cfg) for c in range(width)]
        for r in range(height)
    ]
    red_diff = [[0] * width for _ in range(height)]
    blue_diff = [[0] * width for _ in range(height)]
    for r in range(height):
        for c in range(width):
            site = colour(r, c)
            if site == cfa.CFA_R:
                red_diff[r][c] = raw[r][c] - green[r][c]
                blue_diff[r][c] = pass1_at(raw, green, r, c, cdiff_cfg)
            elif site == cfa.CFA_B:
                blue_diff[r][c] = raw[r][c] - green[r][c]
                red_diff[r][c] = pass1_at(raw, green, r, c, cdiff_cfg)
    red_full = [row[:] for row in red_diff]
    blue_full = [row[:] for row in blue_diff]
    for r in range(height):
        for c in range(width):
            if is_green(r, c):
                red_full[r][c] = pass2_at(green, red_diff, r, c, cdiff_cfg)
                blue_full[r][c] = pass2_at(green, blue_diff, r, c, cdiff_cfg)
    rgb = [
        [
            (
                min(max(green[r][c] + red_full[r][c], 0), 16383),
                green[r][c],
                min(max(green[r][c] + blue_full[r][c], 0), 16383),
            )
            for c in range(width)
        ]
        for r in range(height)
    ]
    return rgb
