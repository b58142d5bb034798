import os
from pathlib import Path

import pytest

# Wall seconds of the slowest items in a coverage run at 4 workers on a shared machine, and of the
# chain, prior, prior framing, ill count and pair tests in a run without coverage at 2 workers. The
# parallel workers take items longest first, so that no long item starts near the end of a run.
SLOW_ITEMS = {
    "dv/top/test_drsd.py::test_drsd_large[drsd_accuracy]": 399,
    "dv/top/test_drsd.py::test_drsd_small[drsd_accuracy]": 245,
    "dv/top/test_prior.py::test_prior_large[prior_accuracy]": 228,
    "dv/top/test_prior.py::test_prior_small[prior_accuracy]": 188,
    "dv/top/test_prior.py::test_prior_large[prior_throughput]": 149,
    "dv/unit/pre_chain/test_pre_chain.py::test_pre_chain[large-modes_back_to_back]": 203,
    "dv/unit/pre_chain/test_pre_chain.py::test_pre_chain[small-modes_back_to_back]": 147,
    "dv/unit/soft_sym/test_soft_symbols.py::test_soft_sym[8]": 115,
    "dv/unit/soft_sym/test_soft_symbols.py::test_soft_sym[4]": 102,
    "dv/unit/soft_sym/test_soft_symbols.py::test_soft_sym[2]": 45,
    "dv/top/test_top.py::test_top_large[accuracy]": 119,
    "dv/unit/inverter/test_inverter.py::test_inverter[4x4]": 112,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_throughput]": 111,
    "dv/unit/inverter/test_inverter.py::test_inverter[2x2]": 106,
    "dv/unit/inverter/test_inverter.py::test_inverter[8x8]": 91,
    "dv/top/test_drsd.py::test_drsd_large[drsd_throughput]": 86,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_accuracy]": 86,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_kinds_accuracy]": 159,
    "dv/top/test_prior.py::test_prior_small[mmse_prior_kinds_accuracy]": 101,
    "dv/top/test_top.py::test_top_large[throughput]": 83,
    "dv/top/test_top.py::test_top_small[accuracy]": 82,
    "dv/unit/perm_chol/test_perm_chol.py::test_perm_chol[4]": 78,
    "dv/unit/cand_gen/test_cand_gen.py::test_cand_gen": 73,
    "dv/top/test_prior.py::test_prior_small[mmse_prior_accuracy]": 68,
    "dv/unit/perm_chol/test_perm_chol.py::test_perm_chol[8]": 66,
    "dv/unit/ldl_core/test_ldl_core.py::test_ldl_core": 58,
    "dv/unit/drsd_front/test_drsd_front.py::test_drsd_front[4]": 53,
    "dv/unit/det_seq/test_det_seq.py::test_det_seq[8]": 49,
    "dv/unit/drsd_front/test_drsd_front.py::test_drsd_front[8]": 46,
    "dv/unit/demapper/test_demapper.py::test_demapper[8]": 45,
    "dv/unit/demapper/test_demapper.py::test_demapper[4]": 43,
    "dv/top/test_idd.py::test_idd_large[idd_drsd]": 103,
    "dv/top/test_idd.py::test_idd_small[idd_drsd]": 89,
    "dv/top/test_idd.py::test_idd_small[idd_mmse]": 40,
    "dv/top/test_idd.py::test_idd_large[idd_pair]": 617,
    "dv/top/test_idd.py::test_idd_small[idd_pair]": 338,
    "dv/top/test_drsd.py::test_drsd_large[pair_ber_against_drsd_16qam_20db]": 87,
    "dv/top/test_drsd.py::test_drsd_large[pair_ber_against_drsd_64qam_20db]": 87,
    "dv/top/test_drsd.py::test_drsd_large[pair_ber_against_drsd_64qam_25db]": 84,
    "dv/top/test_drsd.py::test_drsd_small[pair_ber_against_drsd_64qam_25db]": 60,
    "dv/top/test_drsd.py::test_drsd_small[pair_ber_against_drsd_64qam_20db]": 52,
    "dv/top/test_drsd.py::test_drsd_small[pair_ber_against_drsd_16qam_20db]": 51,
    "dv/top/test_idd.py::test_idd_large[idd_mmse]": 36,
    "dv/top/test_prior.py::test_prior_small[prior_throughput]": 34,
    "dv/top/test_prior.py::test_prior_small[mmse_prior_throughput]": 19,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_bit_exact]": 13,
    "dv/top/test_chain.py::test_chain_large[push_against_repass_leaving_full_queue]": 152,
    "dv/top/test_chain.py::test_chain_small[push_against_repass_leaving_full_queue]": 80,
    "dv/top/test_chain.py::test_chain_large[push_after_pop_frees_repass]": 10,
    "dv/top/test_chain.py::test_chain_large[release_with_repass_queued]": 7,
    "dv/top/test_chain.py::test_chain_large[long_chain]": 6,
    "dv/top/test_chain.py::test_chain_large[release_during_pass_then_abort]": 6,
    "dv/top/test_chain.py::test_chain_large[abort_det_repass_while_other_bank_fills]": 5,
    "dv/top/test_chain.py::test_chain_small[release_with_repass_queued]": 5,
    "dv/top/test_chain.py::test_chain_large[two_chains_open]": 5,
    "dv/top/test_chain.py::test_chain_large[abort_det_of_queued_repass]": 5,
    "dv/top/test_chain.py::test_chain_large[drsd_repass_three_streams]": 4,
    "dv/top/test_chain.py::test_chain_large[chain_refusals]": 4,
    "dv/top/test_chain.py::test_chain_large[prior_record_dropped_and_added]": 4,
    "dv/top/test_chain.py::test_chain_small[long_chain]": 4,
    "dv/top/test_chain.py::test_chain_small[abort_det_of_queued_repass]": 4,
    "dv/top/test_chain.py::test_chain_large[mmse_repass]": 4,
    "dv/top/test_chain.py::test_chain_small[release_during_pass_then_abort]": 4,
    "dv/top/test_chain.py::test_chain_small[abort_det_repass_while_other_bank_fills]": 4,
    "dv/top/test_chain.py::test_chain_small[prior_tlast_one_beat_early]": 4,
    "dv/top/test_chain.py::test_chain_large[prior_tlast_one_beat_early]": 3,
    "dv/top/test_chain.py::test_chain_large[abort_pre_with_repass_queued]": 3,
    "dv/top/test_chain.py::test_chain_large[release_while_first_pass_fills]": 3,
    "dv/top/test_chain.py::test_chain_small[abort_pre_with_repass_queued]": 3,
    "dv/top/test_chain.py::test_chain_small[release_while_first_pass_fills]": 3,
    "dv/top/test_chain.py::test_chain_large[reset_mid_repass]": 3,
    "dv/top/test_chain.py::test_chain_small[prior_record_dropped_and_added]": 3,
    "dv/top/test_chain.py::test_chain_small[drsd_repass_three_streams]": 3,
    "dv/top/test_chain.py::test_chain_small[two_chains_open]": 3,
    "dv/top/test_chain.py::test_chain_small[reset_mid_repass]": 3,
    "dv/top/test_chain.py::test_chain_small[chain_refusals]": 2,
    "dv/top/test_chain.py::test_chain_small[mmse_repass]": 2,
    "dv/top/test_ill_count.py::test_ill_count_large[ill_count_aborted_first_pass]": 22,
    "dv/top/test_ill_count.py::test_ill_count_large[ill_count_drained_first_pass]": 15,
    "dv/top/test_ill_count.py::test_ill_count_small[ill_count_aborted_first_pass]": 13,
    "dv/top/test_ill_count.py::test_ill_count_small[ill_count_drained_first_pass]": 11,
    "dv/top/test_prior_frame.py::test_prior_frame_large[mmse_prior_tlast_on_first_beat]": 10,
    "dv/top/test_prior_frame.py::test_prior_frame_large[mmse_prior_record_lost]": 6,
    "dv/top/test_prior_frame.py::test_prior_frame_large[mmse_prior_tlast_one_beat_early]": 6,
    "dv/top/test_prior_frame.py::test_prior_frame_large[mmse_prior_record_added]": 5,
    # Skipped in the small build
    "dv/top/test_prior_frame.py::test_prior_frame_small[mmse_prior_record_lost]": 0,
    "dv/top/test_prior_frame.py::test_prior_frame_small[mmse_prior_record_added]": 0,
    "dv/top/test_prior_frame.py::test_prior_frame_small[mmse_prior_tlast_one_beat_early]": 0,
    "dv/top/test_prior_frame.py::test_prior_frame_small[mmse_prior_tlast_on_first_beat]": 0,
    "dv/top/test_chain.py::test_chain_small[reset_with_chain_retained]": 2,
    "dv/top/test_chain.py::test_chain_small[push_after_pop_frees_repass]": 3,
    "dv/top/test_chain.py::test_chain_large[reset_with_chain_retained]": 1,
    "dv/top/test_top.py::test_top_large[reset_when_idle]": 2,
    "dv/top/test_top.py::test_top_small[reset_when_idle]": 2,
    # The same simulation as reset_when_idle, at another seed
    "dv/top/test_seed.py::test_other_seed_large[2]": 2,
    "dv/top/test_seed.py::test_other_seed_large[5]": 2,
    "dv/top/test_seed.py::test_other_seed_large[10]": 2,
    "dv/top/test_seed.py::test_other_seed_small[2]": 2,
    "dv/top/test_seed.py::test_other_seed_small[5]": 2,
    "dv/top/test_seed.py::test_other_seed_small[10]": 2,
    "dv/top/test_pair.py::test_pair_large[pair_throughput]": 271,
    "dv/top/test_pair.py::test_pair_large[pair_bit_exact]": 119,
    "dv/top/test_pair.py::test_pair_large[pair_mode_orders]": 92,
    "dv/top/test_pair.py::test_pair_large[pair_abort_pre_mid_packet]": 56,
    "dv/top/test_pair.py::test_pair_large[pair_abort_det_mid_packet]": 32,
    "dv/top/test_pair.py::test_pair_large[pair_release_with_repass_queued]": 29,
    "dv/top/test_pair.py::test_pair_large[pair_repass_takes_chain_form]": 24,
    "dv/top/test_pair.py::test_pair_large[pair_abort_det_of_queued_repass]": 21,
    "dv/top/test_pair.py::test_pair_large[pair_descriptor_rules]": 19,
    "dv/top/test_pair.py::test_pair_small[pair_throughput]": 65,
    "dv/top/test_pair.py::test_pair_small[pair_bit_exact]": 63,
    "dv/top/test_pair.py::test_pair_small[pair_mode_orders]": 60,
    "dv/top/test_pair.py::test_pair_small[pair_abort_pre_mid_packet]": 28,
    "dv/top/test_pair.py::test_pair_small[pair_release_with_repass_queued]": 18,
    "dv/top/test_pair.py::test_pair_small[pair_abort_det_mid_packet]": 17,
    "dv/top/test_pair.py::test_pair_small[pair_abort_det_of_queued_repass]": 13,
    "dv/top/test_pair.py::test_pair_small[pair_repass_takes_chain_form]": 10,
    "dv/top/test_pair.py::test_pair_small[pair_descriptor_rules]": 8,
    # Pair soak items of the large build, without coverage at a load average of about 10
    "dv/top/test_pair_soak.py::test_pair_soak_large[pair_far_outside]": 131,
    "dv/top/test_pair_soak.py::test_pair_soak_large[pair_soak]": 78,
    # Zero-gain items, without coverage at 2 workers
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_large[zero_column_prior]": 51,
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_large[zero_column]": 50,
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_large[zero_column_cut_set]": 27,
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_large[zero_column_empty_partition]": 22,
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_small[zero_column_prior]": 27,
    "dv/top/test_zero_gain_drsd.py::test_zero_gain_drsd_small[zero_column]": 20,
    "dv/top/test_zero_gain.py::test_zero_gain_large[zero_gain_prior_sweep]": 29,
    "dv/top/test_zero_gain.py::test_zero_gain_large[zero_gain_sweep]": 23,
    # Weak-stream items, without coverage at 2 workers and a load average of about 8
    "dv/top/test_weak_stream.py::test_weak_stream_large[weak_stream_prior_sweep]": 65,
    "dv/top/test_weak_stream.py::test_weak_stream_large[weak_stream_estimate_step]": 50,
    "dv/top/test_weak_stream.py::test_weak_stream_large[weak_stream_sweep]": 50,
    "dv/top/test_weak_stream.py::test_weak_stream_small[weak_stream_prior_sweep]": 25,
    "dv/top/test_weak_stream.py::test_weak_stream_small[weak_stream_sweep]": 22,
    "dv/top/test_weak_stream.py::test_weak_stream_large[reported_case]": 20,
    "dv/top/test_weak_stream.py::test_weak_stream_small[weak_stream_estimate_step]": 15,
    "dv/top/test_weak_stream.py::test_weak_stream_large[weak_stream_below_blocks]": 15,
    "dv/top/test_weak_stream.py::test_weak_stream_small[weak_stream_below_blocks]": 9,
    "dv/top/test_weak_stream.py::test_weak_stream_small[reported_case]": 5,
}

# A top-level simulation that is not in the table yet starts among the long ones.
TOP_SECONDS = 30


def expected_seconds(item):
    if item.nodeid in SLOW_ITEMS:
        return SLOW_ITEMS[item.nodeid]
    if "dv/top/" in item.nodeid and item.name.split("[")[0].endswith(("_large", "_small")):
        return TOP_SECONDS
    return 0


def pytest_collection_modifyitems(config, items):
    items.sort(key=expected_seconds, reverse=True)

    # Each parallel worker is first sent two neighbouring items, so the longest ones are paired
    # with the shortest of the first ones instead of with each other.
    workers = getattr(config, "workerinput", {}).get("workercount", 0)
    head = items[:2 * workers]
    if workers and len(head) == 2 * workers:
        items[:2 * workers] = [item for pair in zip(head[:workers], reversed(head[workers:]))
                               for item in pair]


# IDLE WORKERS
# make ci starts the proofs and mutants in the tail of the test run. For that the controller writes
# the number of workers left without an item, and the number of workers, to GMD_IDLE_FILE each time
# an item ends.
IDLE_FILE = os.environ.get("GMD_IDLE_FILE")
progress = {"workers": 0, "items": 0, "ended": 0}


@pytest.hookimpl(optionalhook=True)
def pytest_xdist_node_collection_finished(node, ids):
    progress["workers"] += 1
    progress["items"] = len(ids)


def pytest_runtest_logreport(report):
    if not IDLE_FILE or not progress["workers"] or report.when != "teardown":
        return
    progress["ended"] += 1
    idle = progress["workers"] - (progress["items"] - progress["ended"])
    if idle > 0:
        path = Path(IDLE_FILE)
        path.with_suffix(".tmp").write_text(f"{idle} {progress['workers']}\n")
        path.with_suffix(".tmp").replace(path)
