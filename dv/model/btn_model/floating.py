import numpy as np

from .fixed import _row_tables

TANH_LIMIT = 1.0 - 1e-12  # keeps atanh finite, about 28.3 in LLR
APP_LIMIT = 1e3


def layer_update(app, r_old, gather):
    """One layer of sum-product (tanh rule) on a batch, in place."""
    q = app[:, gather] - r_old
    t = np.tanh(0.5 * q)

    # Leave-one-out products without division
    count, width, z = t.shape
    before = np.ones_like(t)
    after = np.ones_like(t)
    if width > 1:
        before[:, 1:] = np.cumprod(t[:, :-1], axis=1)
        after[:, :-1] = np.cumprod(t[:, :0:-1], axis=1)[:, ::-1]
    product = np.clip(before * after, -TANH_LIMIT, TANH_LIMIT)
    r_new = 2.0 * np.arctanh(product)
    app[:, gather] = np.clip(q + r_new, -APP_LIMIT, APP_LIMIT)
    return r_new


def decode_batch(code, llrs, max_iter=8, early_term=True):
    """Decode float channel LLRs (F, 40Z) with the code's layer order.

    A frame stops early when its hard decisions satisfy every check. Returns
    hard decisions (F, 40Z) uint8 and iterations (F,).
    """
    llrs = np.atleast_2d(np.asarray(llrs, dtype=np.float64))
    count = llrs.shape[0]
    tables = _row_tables(code)
    app = llrs.copy()
    messages = [np.zeros((count, t.shape[0], code.z)) for t in tables]
    active = np.arange(count)
    words = np.zeros((count, code.n), np.uint8)
    iterations = np.full(count, max_iter)

    for n in range(1, max_iter + 1):
        for r in code.order:
            messages[r] = layer_update(app, messages[r], tables[r])
        hard = app < 0
        words[active] = hard
        if not early_term or n == max_iter:
            continue
        ok = np.ones(active.size, bool)
        for t in tables:
            ok &= ~np.any(np.count_nonzero(hard[:, t], axis=1) & 1, axis=1)
        iterations[active[ok]] = n
        keep = ~ok
        active = active[keep]
        if active.size == 0:
            break
        app = app[keep]
        messages = [m[keep] for m in messages]
    return words, iterations
