# Wall seconds of the slowest items in a coverage run at 4 workers on a shared machine, and of the
# chain and prior tests in a run without coverage at 2 workers. The parallel workers take items longest
# first, so that no long item starts near the end of a run.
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
    "dv/unit/inverter/test_inverter.py::test_inverter[4-4-None]": 112,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_throughput]": 111,
    "dv/unit/inverter/test_inverter.py::test_inverter[2-2-cases2]": 106,
    "dv/unit/inverter/test_inverter.py::test_inverter[8-8-None]": 91,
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
    "dv/top/test_idd.py::test_idd_large[idd_mmse]": 36,
    "dv/top/test_prior.py::test_prior_small[prior_throughput]": 34,
    "dv/top/test_prior.py::test_prior_small[mmse_prior_throughput]": 19,
    "dv/top/test_prior.py::test_prior_large[mmse_prior_bit_exact]": 13,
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
