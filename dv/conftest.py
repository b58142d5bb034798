# Wall seconds of the slowest items in a coverage run at 4 workers on a shared machine. The
# parallel workers take items longest first, so that no long item starts near the end of a run.
SLOW_ITEMS = {
    "dv/top/test_drsd.py::test_drsd_large[drsd_accuracy]": 680,
    "dv/top/test_drsd.py::test_drsd_small[drsd_accuracy]": 362,
    "dv/top/test_top.py::test_top_large[accuracy]": 221,
    "dv/top/test_drsd.py::test_drsd_large[drsd_throughput]": 198,
    "dv/top/test_top.py::test_top_large[throughput]": 179,
    "dv/top/test_top.py::test_top_small[accuracy]": 169,
    "dv/unit/inverter/test_inverter.py::test_inverter[8-8-None]": 166,
    "dv/unit/cand_gen/test_cand_gen.py::test_cand_gen": 142,
    "dv/unit/pre_chain/test_pre_chain.py::test_pre_chain[large-modes_back_to_back]": 140,
    "dv/unit/pre_chain/test_pre_chain.py::test_pre_chain[small-modes_back_to_back]": 130,
    "dv/unit/inverter/test_inverter.py::test_inverter[2-2-cases2]": 113,
    "dv/unit/inverter/test_inverter.py::test_inverter[4-4-None]": 98,
    "dv/unit/perm_chol/test_perm_chol.py::test_perm_chol[8]": 97,
    "dv/unit/perm_chol/test_perm_chol.py::test_perm_chol[4]": 92,
    "dv/unit/demapper/test_demapper.py::test_demapper[8]": 91,
    "dv/unit/drsd_front/test_drsd_front.py::test_drsd_front[4]": 82,
    "dv/unit/det_seq/test_det_seq.py::test_det_seq[8]": 80,
    "dv/unit/det_seq/test_det_seq.py::test_det_seq[2]": 69,
    "dv/unit/demapper/test_demapper.py::test_demapper[4]": 69,
    "dv/unit/det_seq/test_det_seq.py::test_det_seq[4]": 68,
    "dv/top/test_drsd.py::test_drsd_small[drsd_throughput]": 67,
}

# A top-level simulation that is not in the table yet starts among the long ones.
TOP_SECONDS = 60


def expected_seconds(item):
    if item.nodeid in SLOW_ITEMS:
        return SLOW_ITEMS[item.nodeid]
    if "dv/top/" in item.nodeid and ("_large[" in item.nodeid or "_small[" in item.nodeid):
        return TOP_SECONDS
    return 0


def pytest_collection_modifyitems(items):
    items.sort(key=expected_seconds, reverse=True)
