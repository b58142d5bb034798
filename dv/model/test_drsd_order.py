import numpy as np
import pytest

from gmd_model import channels, drsd, packet
from gmd_model import drsd_order as order
from gmd_model import drsd_study as study
from gmd_model.descriptor import SMALL


def reduced_errors(h_n, lam, known):
    """Diagonal of the inverse of P with the known streams removed, by index."""
    rest = [k for k in range(h_n.shape[1]) if k not in known]
    h_rest = h_n[:, rest]
    inverse = np.linalg.inv(np.conj(h_rest.T) @ h_rest + lam * np.eye(len(rest)))
    return dict(zip(rest, np.real(np.diagonal(inverse))))


@pytest.mark.parametrize("streams", [2, 3, 4])
def test_keys_are_the_errors_of_the_reduced_problem(streams):
    rng = channels.generator(f"drsd order keys {streams}")
    for h in channels.channel_matrices(rng, 20, 4, streams, 0.7):
        lam = 0.05
        q = order.float_inverse(h, lam)
        for rot in range(streams):
            errors = reduced_errors(h, lam, [rot])
            for k in errors:
                key = order.determinant(q, [rot, k]) / order.determinant(q, [rot])
                assert key == pytest.approx(errors[k], rel=1e-9)

            # every step of the sequential order takes the smallest error given the streams before it
            known = [rot]
            for k in order.hard_order(q, rot, streams, "sequential"):
                errors = reduced_errors(h, lam, known)
                assert errors[k] == pytest.approx(min(errors.values()), rel=1e-9)
                known.append(k)
            one_step = order.hard_order(q, rot, streams, "reduced")
            assert sorted(one_step) == [k for k in range(streams) if k != rot]
            first = reduced_errors(h, lam, [rot])
            assert [first[k] for k in one_step] == sorted(first.values())


def test_integer_full_rule_is_the_inverter_order():
    link, desc = study.make_packet("drsd order inverter", 4, 2, 32, 1, 20, 0.7)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    for sc in range(32):
        q = order.integer_inverse(pre, sc)
        for rot in range(4):
            assert order.hard_order(q, rot, 4, "full") == [int(k) for k in pre.post["order"][sc] if k != rot]


def test_full_rule_state_words_are_the_shipped_words():
    link, desc = study.make_packet("drsd order words", 3, 3, 12, 1, 25, 0.7)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    assert order.state_words(desc, pre, SMALL, "full") == pre.words


def test_float_rotation_orders_default_to_the_single_order():
    link, desc = study.make_packet("drsd order float", 4, 2, 4, 6, 20, 0.7)
    pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
    for sc in range(4):
        h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
        single = drsd.float_order(h_n, lam)
        same = order.rotation_orders(order.float_inverse(h_n, lam), 4, "full")
        assert np.array_equal(drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, single),
                              drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, single, rotation_orders=same))


def test_sic_of_the_shipped_order_alone_is_float_detect():
    for code in (1, 2, 3):
        link, desc = study.make_packet(f"drsd order every {code}", 4, code, 6, 4, 20, 0.7)
        pre = packet.preprocess(desc, link.noise_port, link.h_port, SMALL)
        for sc in range(6):
            h_n, y_n, lam, lam_d = study.float_inputs(link, pre, sc)
            single = order.every_order_llrs(h_n, y_n, lam_d, desc.qam, lam, every=False)
            shipped = drsd.float_detect(h_n, y_n, lam_d, desc.qam, 1, drsd.float_order(h_n, lam))
            assert np.allclose(single, shipped, rtol=1e-12, atol=0)
