from itertools import zip_longest


def pytest_collection_modifyitems(items):
    """Top-level simulations first, large and small builds in turn.

    Parallel workers then start on different models instead of waiting on one build's lock.
    """
    large = [item for item in items if "/top/" in item.nodeid and "_large[" in item.nodeid]
    small = [item for item in items if "/top/" in item.nodeid and "_small[" in item.nodeid]
    chosen = {id(item) for item in large + small}
    paired = [item for pair in zip_longest(large, small) for item in pair if item is not None]
    items[:] = paired + [item for item in items if id(item) not in chosen]
