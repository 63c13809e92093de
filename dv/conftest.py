# ============================================================================
# conftest.py : test order for parallel runs
# ============================================================================

# Long runs start first, so that no worker is left with one at the end
LONG_FIRST = ("throughput", "-default-", "random", "tb_age", "age_wrap", "test_units.py")


def rank(item):
    # A seed regression keeps its own order, so that a stopped run has covered whole seeds
    if "regress.py" in item.nodeid:
        return len(LONG_FIRST)
    for position, word in enumerate(LONG_FIRST):
        if word in item.nodeid:
            return position
    return len(LONG_FIRST)


def pytest_collection_modifyitems(items):
    items.sort(key=rank)
