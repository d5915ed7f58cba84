`verilator_config
// Coverage counts the RTL and the bound checkers (rtl/, sva/): the testbenches carry no
// coverage instrumentation, which keeps the test builds close to their size without coverage.
coverage_off -file "tests/*"
