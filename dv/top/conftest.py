# ============================================================================
# conftest.py : Markers of the two-end tests
# ============================================================================


def pytest_configure(config):
    config.addinivalue_line("markers", "long: runs outside CI, started by make long")
