def pytest_configure(config):
    config.addinivalue_line("markers", "top: top-level tests of kal_top")
