# Line and branch coverage of the RTL over the test list, simulated with Verilator

COV_DIR ?= $(BUILD)/cov
COV_LIST ?= dv/tests/tests.list
COV_THRESHOLD := 90

.PHONY: coverage

coverage:
	COV_TB_TOP=$(TB_TOP) COV_TB_LIST=$(TB_LIST) COV_THRESHOLD=$(COV_THRESHOLD) \
	  bash dv/coverage/coverage.sh $(COV_LIST) $(COV_DIR)
