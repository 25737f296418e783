import numpy as np

from btn_model import channel, fixed, floating, gf2, load_code


def test_quantize():
    values = np.array([-40.0, -7.6, -0.2, 0.0, 0.26, 3.3, 7.4, 100.0])
    assert channel.quantize(values, 2.0).tolist() == [-15, -15, 0, 0, 1, 7, 15, 15]


def test_frames_fixed_seed():
    code = load_code("a", "910", 16)
    first = channel.frames(code, 3, 4.0, 21)
    second = channel.frames(code, 3, 4.0, 21)
    for a, b in zip(first, second):
        assert np.array_equal(a, b)
    words, llrs, quantized = first
    assert all(gf2.check_codeword(code, w) for w in words)
    assert quantized.min() >= -15 and quantized.max() <= 15


def test_noise_level():
    code = load_code("a", "34", 64)
    rng = np.random.default_rng(2)
    llrs = channel.transmit(np.zeros((20, code.n)), 2.0, 0.75, rng)
    # LLR = 2y / sigma^2 has mean 2 / sigma^2 and variance 4 / sigma^2
    mean = 2 / channel.sigma(2.0, 0.75) ** 2
    assert abs(llrs.mean() / mean - 1) < 0.02
    assert abs(llrs.var() / (2 * mean) - 1) < 0.05


def test_floating_decoder():
    code = load_code("a", "34", 64)
    words, llrs, quantized = channel.frames(code, 40, 3.6, 5)
    decoded, iterations = floating.decode_batch(code, llrs, 8, True)
    assert np.array_equal(decoded, words)
    assert iterations.max() <= 8
    fixed_out = fixed.decode_batch(code, quantized, 8, True)
    assert np.array_equal(fixed_out["words"], words)
    assert fixed_out["parity_ok"].all()

    noiseless = np.where(words == 0, 20.0, -20.0)
    decoded, iterations = floating.decode_batch(code, noiseless, 8, True)
    assert np.array_equal(decoded, words) and np.all(iterations == 1)
