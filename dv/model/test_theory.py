import numpy as np
import pytest
import scipy.linalg

from gmd_model import channels, theory


@pytest.mark.parametrize("rho", [0.0, 0.7])
def test_mmse_matches_direct_solve(rho):
    link = channels.make_link(f"theory solve {rho}", 8, 8, 4, 16, 4, 20.0, rho=rho, spread_db=6.0)
    estimates, sinr = theory.unbiased_estimates(link.h, link.y, link.noise_var)
    inverse_noise = np.diag(1.0 / link.noise_var)
    for sc in range(link.num_sc):
        h = link.h[sc]
        system = h.conj().T @ inverse_noise @ h + np.eye(8)
        covariance = scipy.linalg.inv(system)
        mu = 1.0 - np.real(np.diag(covariance))
        for sym in range(link.num_sym):
            biased = scipy.linalg.solve(system, h.conj().T @ inverse_noise @ link.y[sym, sc],
                                        assume_a="her")
            assert np.allclose(estimates[sym, sc], biased / mu, rtol=1e-9, atol=1e-12)
        assert np.allclose(sinr[sc], 1.0 / np.real(np.diag(covariance)) - 1.0, rtol=1e-9)


@pytest.mark.parametrize("rho", [0.0, 0.7])
def test_filtered_noise_identities(rho):
    """With a noise spread, the filtered noise of G y equals lambda ||row k of P^-1 H_n^H||^2 and
    mu_k (1 - mu_k) less the squared couplings."""
    link = channels.make_link(f"theory filtered noise {rho}", 8, 8, 4, 16, 1, 30.0, rho=rho, spread_db=10.0)
    result = theory.mmse(link.h, link.noise_var)
    noise = (np.abs(result["g"]) ** 2 * link.noise_var).sum(axis=-1)

    white, _, sigma2 = theory.whiten(link.h, link.noise_var)
    row = result["p_inv"] @ np.conj(np.swapaxes(white, -1, -2))
    assert np.allclose(noise, sigma2 * (np.abs(row) ** 2).sum(axis=-1), rtol=1e-9)

    coupling = sigma2 * result["p_inv"] * (1.0 - np.eye(8))
    mu = result["mu"]
    assert np.allclose(noise, mu * (1.0 - mu) - (np.abs(coupling) ** 2).sum(axis=-1), rtol=1e-6)

    # the row norm of G itself counts antenna r with w_r^2 and misses the spread
    folded = sigma2 * (np.abs(result["g"]) ** 2).sum(axis=-1)
    assert np.all(folded < noise * 0.99)


def test_error_sinr_follows_theory():
    link = channels.make_link("theory error sinr", 4, 4, 2, 1, 20000, 15.0)
    estimates, sinr = theory.unbiased_estimates(link.h, link.y, link.noise_var)
    measured = theory.error_sinr(estimates[:, 0], link.x[:, 0])
    assert np.allclose(10 * np.log10(measured), 10 * np.log10(sinr[0]), atol=0.2)


def test_whitening_keeps_the_quietest_antenna():
    h = channels.channel_matrices(channels.generator("whiten"), 1, 4, 2)[0]
    white, weights, sigma2 = theory.whiten(h, np.array([4.0, 1.0, 2.0, 8.0]))
    assert sigma2 == 1.0
    assert np.allclose(weights, [0.5, 1.0, np.sqrt(0.5), np.sqrt(0.125)])
    assert np.allclose(white, h * weights[:, None])


def test_correlated_channel_statistics():
    h = channels.channel_matrices(channels.generator("kronecker"), 40000, 4, 4, rho=0.7)
    columns = h[:, :, 0]
    receive = np.einsum("ni,nj->ij", columns, columns.conj()) / h.shape[0]
    assert np.allclose(receive, channels.exp_correlation(4, 0.7), atol=0.03)
    rows = h[:, 0, :]
    transmit = np.einsum("ni,nj->ij", rows, rows.conj()) / h.shape[0]
    assert np.allclose(transmit.T, channels.exp_correlation(4, 0.7), atol=0.03)


def test_port_quantization_fits_full_scale():
    link = channels.make_link("ports", 8, 8, 5, 32, 8, 35.0, peak=0.9)
    assert np.abs(link.h_port).max() <= 32767 and np.abs(link.y_port).max() <= 32767
    largest = max(np.abs(link.h_port).max(), np.abs(link.y_port).max())
    assert abs(largest - 0.9 * 32768) <= 1
    assert np.allclose(link.noise_quantized(), link.noise_var * link.scale**2, rtol=1e-3)


def test_seeds_are_stable():
    assert channels.seed_of("8x8 rayleigh 20 dB") == channels.seed_of("8x8 rayleigh 20 dB")
    first = channels.make_link("stable", 2, 2, 1, 2, 2, 10.0)
    second = channels.make_link("stable", 2, 2, 1, 2, 2, 10.0)
    assert np.array_equal(first.y_port, second.y_port)
