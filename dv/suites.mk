# Test suites run by make test; each runs one cocotb module through
# tools/simrun.py and fails on any failure or when no test ran.
TEST_SUITES :=
