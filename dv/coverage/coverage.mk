# COVERAGE
# Merges and checks what make test left in $(TEST_BUILD), and fails when that data is missing or stale.
.PHONY: coverage

coverage:
	python3 dv/coverage/check.py --data $(TEST_BUILD) --build $(BUILD)/coverage --no-run
