"""Simulated-time watchdog for unit tests: a hung handshake fails the test instead of the wall clock."""

# The longest unit test runs for about 12 us of simulated time.
WATCHDOG = {"timeout_time": 200, "timeout_unit": "us"}
